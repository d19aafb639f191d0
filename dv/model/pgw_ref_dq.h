/* Pungwe-CBT DQ training reference model */

#ifndef PGW_REF_DQ_H
#define PGW_REF_DQ_H

#ifdef __cplusplus
extern "C" {
#endif

/* One instance per channel and rank, id = channel * 2 + rank */
#define PGW_REF_DQ_INSTANCES 16
#define PGW_REF_DQ_LANES 18
#define PGW_REF_DQ_ROWS 64

/*
 * Configuration items: register values as written over APB. ROW_FIRST, ROW_LAST
 * and SEED can also be given together as RVREF_CFG or WVREF_CFG with VREF_CFG.
 * VREF is the VREF code that the run starts at, -1 when it is not checked, and
 * START + lane the codes at the run start, which a sweep or re-centering takes as
 * the deskewed codes.
 */
#define PGW_REF_DQ_CFG_TRIAL 0
#define PGW_REF_DQ_CFG_MAP 1
#define PGW_REF_DQ_CFG_ROW_FIRST 2
#define PGW_REF_DQ_CFG_ROW_LAST 3
#define PGW_REF_DQ_CFG_SEED 4
#define PGW_REF_DQ_CFG_COL 5
#define PGW_REF_DQ_CFG_EYE_REG 6
#define PGW_REF_DQ_CFG_KIND 11
#define PGW_REF_DQ_CFG_VREF 12
#define PGW_REF_DQ_CFG_VREF_CFG 13
#define PGW_REF_DQ_CFG_START 32
#define PGW_REF_DQ_CFG_ITEMS 50

/* Kinds */
#define PGW_REF_DQ_KIND_READ 0
#define PGW_REF_DQ_KIND_WRITE 1

/* Runs */
#define PGW_REF_DQ_RUN_DESKEW 0
#define PGW_REF_DQ_RUN_SWEEP 1
#define PGW_REF_DQ_RUN_RECENTER 2

/* Phases */
#define PGW_REF_DQ_PHASE_DESKEW 0
#define PGW_REF_DQ_PHASE_SWEEP 1
#define PGW_REF_DQ_PHASE_EYE 2
#define PGW_REF_DQ_PHASE_RECENTER 3
#define PGW_REF_DQ_PHASE_DONE 4
#define PGW_REF_DQ_PHASE_FAILED 5

/* Failure codes, as CH_STATE.ERR */
#define PGW_REF_DQ_ERR_NO_PASS 2
#define PGW_REF_DQ_ERR_NO_EYE 3
#define PGW_REF_DQ_ERR_BOUND 6

/* Expectations; items 0 to 17 are the codes of the next trial */
#define PGW_REF_DQ_EXP_VREF 18
#define PGW_REF_DQ_EXP_PHASE 19
#define PGW_REF_DQ_EXP_ROW 20
#define PGW_REF_DQ_EXP_PROBE 21
#define PGW_REF_DQ_EXP_TRIAL 22
#define PGW_REF_DQ_EXP_ERROR 23
#define PGW_REF_DQ_EXP_TRIALS_FED 24
#define PGW_REF_DQ_EXP_MISMATCHES 25
#define PGW_REF_DQ_EXP_MASK 26

/* Answer of a trial: mismatch bits and events */
#define PGW_REF_DQ_MISS_CODE 0x1
#define PGW_REF_DQ_MISS_VREF 0x8
#define PGW_REF_DQ_MISS_EXTRA 0x10
#define PGW_REF_DQ_EVENT_PROBE 0x100
#define PGW_REF_DQ_EVENT_PHASE 0x200

/* Results */
#define PGW_REF_DQ_RES_DESKEW 0
#define PGW_REF_DQ_RES_LEFT 1
#define PGW_REF_DQ_RES_RIGHT 2
#define PGW_REF_DQ_RES_STATUS 3
#define PGW_REF_DQ_RES_ROW_ENTRY 4
#define PGW_REF_DQ_RES_EYE_ROW 5
#define PGW_REF_DQ_RES_EYE_COL 6
#define PGW_REF_DQ_RES_EYE_MAX 7
#define PGW_REF_DQ_RES_NO_EYE 8
#define PGW_REF_DQ_RES_VREF_CODE 9
#define PGW_REF_DQ_RES_FINAL 10
#define PGW_REF_DQ_RES_NONEMPTY 11
#define PGW_REF_DQ_RES_ROWS_DONE 12

/* Results store slots */
#define PGW_REF_DQ_SLOT_RDQ 15
#define PGW_REF_DQ_SLOT_WDQ 33
#define PGW_REF_DQ_SLOT_VREF_DQ 52
#define PGW_REF_DQ_SLOT_HVREF 53

/*
 * Set the configuration items, start a run, then feed every trial of the run in
 * order: the codes of the trial's 18 lanes with pgw_ref_dq_code, then
 * pgw_ref_dq_trial with the VREF code in effect (-1 when unknown) and the
 * 18-bit mask of the lanes that passed the trial. A trial is one read DQ
 * calibration burst, or one write-FIFO burst read back. A sweep waits in the
 * eye phase after its last row until the caller hands over the eye job's result
 * with pgw_ref_dq_eye, or runs the job on the model's row store with
 * pgw_ref_dq_eye_run, and then re-centres. A trial answers its mismatch bits and
 * events, and the model always goes on with its own codes. Every call returns -1
 * for an id out of range or an instance never started, and a slot is -1 before
 * the run has ended successfully.
 */
int pgw_ref_dq_config(int id, int item, int value);
int pgw_ref_dq_start(int id, int run);
int pgw_ref_dq_expect(int id, int what);
int pgw_ref_dq_code(int id, int lane, int code);
int pgw_ref_dq_trial(int id, int vref, int pass_mask);
int pgw_ref_dq_eye(int id, int row, int col, int max, int no_eye);
int pgw_ref_dq_eye_run(int id);
int pgw_ref_dq_eye_result(int id, int what);

/* One filtered map cell, or the 32-bit map debug window i, of the model's last eye job */
int pgw_ref_dq_eye_cell(int id, int row, int col);
int pgw_ref_dq_eye_window(int id, int index);
int pgw_ref_dq_result(int id, int what, int index);
int pgw_ref_dq_slot(int id, int slot);

/* Row code of a VREF map register value */
int pgw_ref_dq_row_code(int map, int row);

#ifdef __cplusplus
}
#endif

#endif
