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
#define PGW_REF_EDGE_STATE 6

/* Search states that PGW_REF_EDGE_STATE returns */
#define PGW_REF_EDGE_STATE_SEED 0
#define PGW_REF_EDGE_STATE_SCAN 1
#define PGW_REF_EDGE_STATE_RIGHT_COARSE 2
#define PGW_REF_EDGE_STATE_RIGHT_BINARY 3
#define PGW_REF_EDGE_STATE_RIGHT_LINEAR 4
#define PGW_REF_EDGE_STATE_LEFT_COARSE 5
#define PGW_REF_EDGE_STATE_LEFT_BINARY 6
#define PGW_REF_EDGE_STATE_LEFT_LINEAR 7
#define PGW_REF_EDGE_STATE_ENDED 8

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

/* Two-dimensional command bus training of one rank */
#define PGW_REF_CBT_INSTANCES 16

/*
 * Configuration items: register values as written over APB, then the
 * step-start codes of CA0 to CA5 and CS and the saved VREF(CA) code
 */
#define PGW_REF_CBT_CFG_TRIAL 0
#define PGW_REF_CBT_CFG_PAT 1
#define PGW_REF_CBT_CFG_CBT 2
#define PGW_REF_CBT_CFG_VREF_MAP 3
#define PGW_REF_CBT_CFG_START_CA0 4
#define PGW_REF_CBT_CFG_START_CS 10
#define PGW_REF_CBT_CFG_ENTRY_VREF 11
#define PGW_REF_CBT_CFG_ITEMS 12

/* Phases */
#define PGW_REF_CBT_PHASE_PRIME 0
#define PGW_REF_CBT_PHASE_CS 1
#define PGW_REF_CBT_PHASE_DESKEW 2
#define PGW_REF_CBT_PHASE_SWEEP 3
#define PGW_REF_CBT_PHASE_EYE 4
#define PGW_REF_CBT_PHASE_RECENTER 5
#define PGW_REF_CBT_PHASE_DONE 6
#define PGW_REF_CBT_PHASE_FAILED 7
#define PGW_REF_CBT_PHASE_CS_RECENTER 8

/* Failure codes, as CH_STATE.ERR */
#define PGW_REF_CBT_ERR_NO_PASS 2
#define PGW_REF_CBT_ERR_NO_EYE 3
#define PGW_REF_CBT_ERR_BOUND 6

/* Expectations of the next pulse and progress; items 0 to 6 are the CA and CS codes */
#define PGW_REF_CBT_EXP_PATTERN 7
#define PGW_REF_CBT_EXP_VREF 8
#define PGW_REF_CBT_EXP_PHASE 9
#define PGW_REF_CBT_EXP_ROW 10
#define PGW_REF_CBT_EXP_PROBE 11
#define PGW_REF_CBT_EXP_TRIAL 12
#define PGW_REF_CBT_EXP_ERROR 13
#define PGW_REF_CBT_EXP_PULSES 14
#define PGW_REF_CBT_EXP_MISMATCHES 15
#define PGW_REF_CBT_EXP_LANES 16
#define PGW_REF_CBT_EXP_MASK 17
#define PGW_REF_CBT_EXP_MASKS_FIRST 18
#define PGW_REF_CBT_EXP_MASKS_SECOND 19
#define PGW_REF_CBT_EXP_KIND 20

/* Kinds of pulse, as EXP_KIND names the next one */
#define PGW_REF_CBT_KIND_SCORED 0
#define PGW_REF_CBT_KIND_PRIMING 1
#define PGW_REF_CBT_KIND_UNSCORED 2
#define PGW_REF_CBT_KIND_CA 3

/* Answer of a pulse: mismatch bits and events */
#define PGW_REF_CBT_MISS_CA 0x1
#define PGW_REF_CBT_MISS_CS 0x2
#define PGW_REF_CBT_MISS_PATTERN 0x4
#define PGW_REF_CBT_MISS_VREF 0x8
#define PGW_REF_CBT_MISS_EXTRA 0x10
#define PGW_REF_CBT_EVENT_PROBE 0x100
#define PGW_REF_CBT_EVENT_PHASE 0x200

/* Results */
#define PGW_REF_CBT_RES_DESKEW 0
#define PGW_REF_CBT_RES_ROW_ENTRY 1
#define PGW_REF_CBT_RES_EYE_ROW 2
#define PGW_REF_CBT_RES_EYE_COL 3
#define PGW_REF_CBT_RES_EYE_MAX 4
#define PGW_REF_CBT_RES_NO_EYE 5
#define PGW_REF_CBT_RES_VREF_CODE 6
#define PGW_REF_CBT_RES_FINAL 7
#define PGW_REF_CBT_RES_SLOT 8
#define PGW_REF_CBT_RES_CH_EDGE 9
#define PGW_REF_CBT_RES_NONEMPTY 10
#define PGW_REF_CBT_RES_REACHED 11
#define PGW_REF_CBT_RES_ROWS_DONE 12

/* Results store slots */
#define PGW_REF_CBT_SLOT_CS 6
#define PGW_REF_CBT_SLOT_VREF_CA 51
#define PGW_REF_CBT_SLOT_POINT 54
#define PGW_REF_CBT_SLOT_EYE 55
#define PGW_REF_CBT_SLOT_EDGES 56
#define PGW_REF_CBT_SLOT_CS_EDGES 62

/*
 * Set the configuration items, then start a run at every CBT entry and feed
 * every CBT pulse of the rank in order. When the sweep has ended the model
 * waits in the eye phase until the caller runs the eye job on the row store
 * and hands its result to pgw_ref_cbt_eye. codes holds CA bit i at [7i +: 7] and
 * CS at [42 +: 7], feedback CA bit i at bit i, and vref is the VREF(CA) code
 * in effect at the device or -1 when unknown. A pulse returns its mismatch
 * bits and events, and the model always goes on with its own codes. The slot
 * answer is -1 before the run has ended successfully. Call pgw_ref_cbt_way_back
 * when the rank comes back to CBT after a leave for refresh: the next pulse is
 * then the unscored one and the probe that was due is sent again from its
 * first trial.
 *
 * No CS pulse carries the value of the feedback lanes. The model takes that
 * value from the feedback of each pulse; call pgw_ref_cbt_lanes with the
 * lanes' value before a priming pulse that follows a start and before the
 * unscored pulse that follows a way back. EXP_LANES is the value the model
 * holds, EXP_MASK the mask of the next pulse (0 when it carries none),
 * EXP_KIND its kind, and EXP_MASKS_FIRST and EXP_MASKS_SECOND count the
 * masked pulses of the run.
 */
int pgw_ref_cbt_config(int id, int item, int value);
int pgw_ref_cbt_start(int id);
int pgw_ref_cbt_expect(int id, int what);
int pgw_ref_cbt_pulse(int id, long long codes, int pattern, int vref, int feedback);
int pgw_ref_cbt_eye(int id, int row, int col, int max, int no_eye);
int pgw_ref_cbt_way_back(int id);
int pgw_ref_cbt_lanes(int id, int value);
int pgw_ref_cbt_result(int id, int what, int index);
int pgw_ref_cbt_slot(int id, int slot);

#ifdef __cplusplus
}
#endif

#endif
