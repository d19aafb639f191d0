/* Pungwe-CBT reference model */

#ifndef PGW_REF_H
#define PGW_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/* Instances per unit */
#define PGW_REF_INSTANCES 1024

/* Codes and lanes */
#define PGW_REF_TAP_MAX 127
#define PGW_REF_LANES 18
#define PGW_REF_BEAT_STRIDE 18

/* Edge search status flags */
#define PGW_REF_EST_NO_PASS 0x1
#define PGW_REF_EST_CLIP_LO 0x2
#define PGW_REF_EST_CLIP_HI 0x4
#define PGW_REF_EST_BOUND 0x8

/* Edge search result fields */
#define PGW_REF_EDGE_LEFT 0
#define PGW_REF_EDGE_RIGHT 1
#define PGW_REF_EDGE_CENTRE 2
#define PGW_REF_EDGE_STATUS 3
#define PGW_REF_EDGE_PROBES 4
#define PGW_REF_EDGE_MISMATCHES 5

/* Pattern modes */
#define PGW_REF_PAT_PRBS7 0
#define PGW_REF_PAT_PRBS15 1
#define PGW_REF_PAT_PRBS23 2
#define PGW_REF_PAT_WALK1 3

/*
 * Edge search of one lane. Every call returns -1 for an instance id outside
 * 0 to PGW_REF_INSTANCES - 1.
 *
 * pgw_ref_edge_trial and pgw_ref_edge_probe return 0 while the search goes on,
 * 1 when it ended with this call, and -1 when the code differs from the
 * expected one or the search had already ended. After a mismatch the model
 * goes on with its own code and counts the mismatch once per probe.
 */
int pgw_ref_edge_init(int id, int seed, int coarse, int hyst, int thresh, int bound, int trials);
int pgw_ref_edge_trial(int id, int code, int pass);
int pgw_ref_edge_probe(int id, int code, int count);
int pgw_ref_edge_expected(int id);
int pgw_ref_edge_result(int id, int what);

/*
 * Pattern generator and compare of one unit. The generator side gives the
 * patterns to send. The compare side regenerates the same stream in compare
 * order, which is what the expected-data FIFO holds.
 */
int pgw_ref_pat_init(int id, int mode, int seed, int lanes, int beats);
int pgw_ref_pat_next_ca(int id);
int pgw_ref_pat_next_bit(int id, int lane);
int pgw_ref_pat_set_enable(int id, int mask);
int pgw_ref_pat_compare_ca(int id, int returned);
int pgw_ref_pat_compare_bit(int id, int lane, int returned);
int pgw_ref_pat_end_trial(int id);
int pgw_ref_pat_count(int id, int lane);

#ifdef __cplusplus
}
#endif

#endif
