/* Pungwe-CBT write leveling and read gate reference model */

#ifndef PGW_REF_WL_H
#define PGW_REF_WL_H

#ifdef __cplusplus
extern "C" {
#endif

/* One instance per channel and rank, id = channel * 2 + rank */
#define PGW_REF_WL_INSTANCES 16
#define PGW_REF_WL_BYTES 2

/* Steps */
#define PGW_REF_WL_STEP_WRLEV 2
#define PGW_REF_WL_STEP_GATE 3

/* States */
#define PGW_REF_WL_RUNNING 0
#define PGW_REF_WL_PASSED 1
#define PGW_REF_WL_FAILED 2

/* Phases of read gate training */
#define PGW_REF_WL_PHASE_SCAN 0
#define PGW_REF_WL_PHASE_FINE 1
#define PGW_REF_WL_PHASE_END 2

/* Error codes, as CH_STATE.ERR */
#define PGW_REF_WL_ERR_NO_PASS 2
#define PGW_REF_WL_ERR_BOUND 6

/* Results per byte */
#define PGW_REF_WL_RES_WDQS 0
#define PGW_REF_WL_RES_EDGE 1
#define PGW_REF_WL_RES_SCAN 2
#define PGW_REF_WL_RES_GATE 3
#define PGW_REF_WL_RES_COARSE 4
#define PGW_REF_WL_RES_SAMPLER 5
#define PGW_REF_WL_RES_STATUS 6
#define PGW_REF_WL_RES_PROBES 7
#define PGW_REF_WL_RES_LEFT 8

/*
 * A step of one rank, written from the unit specification. Start it with the
 * TRIAL_CFG fields other than THRESH, T_TAPS_PER_CK of the step's set point and GATE_OFFSET,
 * then feed its samples in order: every write leveling sample of a byte with
 * the write DQS code it was taken at, or every read burst of the gate step
 * with the combined gate position and level of both bytes. A sample returns
 * 0 while the step goes on, 1 when the step ended with it and -1 when its
 * position differs from the expected one or the byte takes no sample. Every
 * probe passes when at least half of its samples read high, floor((N+1)/2). After a
 * mismatch the model goes on with its own positions and counts the mismatch.
 * Every call returns -1 for an id out of range or an instance never started.
 */
int pgw_ref_wl_start(int id, int step, int trials, int coarse, int hyst, int bound, int taps_per_ck,
                     int offset);
int pgw_ref_wl_expect(int id, int byte);
int pgw_ref_wl_sample(int id, int byte, int code, int level);
int pgw_ref_wl_burst(int id, int position0, int level0, int position1, int level1);
int pgw_ref_wl_state(int id);
int pgw_ref_wl_phase(int id);
int pgw_ref_wl_error(int id);
int pgw_ref_wl_result(int id, int what, int byte);
int pgw_ref_wl_mismatches(int id);

/*
 * Gate placement of one byte from its edge, the one rule of step 3 step 5:
 * what is PGW_REF_WL_RES_GATE, PGW_REF_WL_RES_COARSE or PGW_REF_WL_RES_SAMPLER
 */
int pgw_ref_wl_place(int edge, int taps_per_ck, int offset, int what);

/* Write leveling code that a device whose DQS meets a CK rising edge at code w expects */
int pgw_ref_wl_expected_code(int w, int taps_per_ck);

#ifdef __cplusplus
}
#endif

#endif
