/* Eye engine reference model */

#ifndef PGW_REF_EYE_H
#define PGW_REF_EYE_H

#ifdef __cplusplus
extern "C" {
#endif

/* Instances, one row store and one map each */
#define PGW_REF_EYE_INSTANCES 64

/* Map and row store sizes */
#define PGW_REF_EYE_ROWS 64
#define PGW_REF_EYE_COLS 128
#define PGW_REF_EYE_TAPS 5
#define PGW_REF_EYE_WINDOWS 1024

/* Row entry fields */
#define PGW_REF_EYE_LEFT_MASK 0x007F
#define PGW_REF_EYE_RIGHT_SHIFT 7
#define PGW_REF_EYE_CLIPPED 0x4000
#define PGW_REF_EYE_EMPTY 0x8000

/* Map stages */
#define PGW_REF_EYE_FILLED 0
#define PGW_REF_EYE_ROW_PASS 1
#define PGW_REF_EYE_COL_PASS 2

/* Job result fields */
#define PGW_REF_EYE_RES_ROW 0
#define PGW_REF_EYE_RES_COL 1
#define PGW_REF_EYE_RES_MAX 2
#define PGW_REF_EYE_RES_NO_EYE 3
#define PGW_REF_EYE_RES_BEST_RUN 4
#define PGW_REF_EYE_RES_TIE_FIRST 5
#define PGW_REF_EYE_RES_TIE_LAST 6
#define PGW_REF_EYE_RES_TIE_ROWS 7
#define PGW_REF_EYE_RES_CANDIDATES 8
#define PGW_REF_EYE_RES_THRESHOLD 9

/*
 * Every call returns -1 for an instance id outside 0 to
 * PGW_REF_EYE_INSTANCES - 1 or an argument out of range.
 *
 * pgw_ref_eye_reset returns an instance to its reset state, every row empty
 * and the map zero. pgw_ref_eye_clear marks all rows of the row store empty and
 * pgw_ref_eye_row stores one 16-bit entry. pgw_ref_eye_run runs a whole job
 * on the row store: fill with trials, the row pass with taps r0 to r4, the
 * column pass with taps k0 to k4, then the argmax. A tap is given as its 8-bit
 * register value or as a signed number; only its low 8 bits count. The map
 * and the results stay until the next run.
 */
int pgw_ref_eye_reset(int id);
int pgw_ref_eye_clear(int id);
int pgw_ref_eye_row(int id, int row, int entry);
int pgw_ref_eye_entry(int id, int row);
int pgw_ref_eye_run(int id, int trials, int r0, int r1, int r2, int r3, int r4, int k0, int k1,
                    int k2, int k3, int k4, int value_margin, int run_margin, int min);

/*
 * pgw_ref_eye_job loads all 64 entries of rows into the row store and runs a
 * job with the settings of the five register words regs, EYE_ROW_LO,
 * EYE_ROW_HI, EYE_COL_LO, EYE_COL_HI and EYE_CFG, as written over APB.
 */
int pgw_ref_eye_job(int id, const int *rows, int trials, const int *regs);

/* One cell of a stage, and the filtered map as the 32-bit debug window i */
int pgw_ref_eye_stage(int id, int stage, int row, int col);
int pgw_ref_eye_cell(int id, int row, int col);
int pgw_ref_eye_window(int id, int index);

/* Result fields, and the longest run of one row (length, start, middle) */
int pgw_ref_eye_result(int id, int what);
int pgw_ref_eye_run_length(int id, int row);
int pgw_ref_eye_run_start(int id, int row);
int pgw_ref_eye_run_middle(int id, int row);

/* The filter arithmetic of one output from its signed sum */
int pgw_ref_eye_round(int sum);

#ifdef __cplusplus
}
#endif

#endif
