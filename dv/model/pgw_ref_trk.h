/* Pungwe-CBT tracking reference model */

#ifndef PGW_REF_TRK_H
#define PGW_REF_TRK_H

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes */
#define PGW_REF_TRK_CHANNELS 4
#define PGW_REF_TRK_RANKS 2
#define PGW_REF_TRK_BYTES 2
#define PGW_REF_TRK_LANES 18
#define PGW_REF_TRK_SAMPLES 16
#define PGW_REF_TRK_COARSE_MAX 15

/* Code kinds of pgw_ref_trk_set_code and pgw_ref_trk_code */
#define PGW_REF_TRK_WDQ 0
#define PGW_REF_TRK_GATE 1
#define PGW_REF_TRK_COARSE 2
#define PGW_REF_TRK_SAMPLER 3
#define PGW_REF_TRK_TRAINED 4
#define PGW_REF_TRK_WDQ_SHADOW 5

/* Results of pgw_ref_trk_result */
#define PGW_REF_TRK_OFFSET 0
#define PGW_REF_TRK_SAT 1
#define PGW_REF_TRK_REM_DUE 2
#define PGW_REF_TRK_MR4 3
#define PGW_REF_TRK_RETRAIN 4
#define PGW_REF_TRK_COUNT 5
#define PGW_REF_TRK_MOVE 6

/*
 * Tracking of one channel, written from the unit specification. Every call
 * returns -1 for a channel, rank, byte or lane out of range.
 *
 * A window is fed as its stream of reads (the count registers of each rank,
 * the temperature field and the sampler levels of each calibration burst) and
 * then closed with pgw_ref_trk_window. The model then holds the active and
 * shadow codes that the PHY must show.
 */
int pgw_ref_trk_config(int ch, int ranks, int bursts, int gain, int step_limit, int taps_per_ck,
                       int mr4_low, int mr4_high);
int pgw_ref_trk_fields(int lsb_low, int width_low, int lsb_high, int width_high, int lsb_temp,
                       int width_temp);
int pgw_ref_trk_set_code(int ch, int rank, int kind, int index, int value);
int pgw_ref_trk_code(int ch, int rank, int kind, int index);
int pgw_ref_trk_set_baseline(int ch, int rank, int count);
int pgw_ref_trk_baseline(int ch, int rank);
int pgw_ref_trk_count_read(int ch, int rank, int high, int data);
int pgw_ref_trk_temp_read(int ch, int data);
int pgw_ref_trk_sample(int ch, int rank, int levels);
int pgw_ref_trk_window(int ch, int full);
int pgw_ref_trk_result(int ch, int rank, int what, int index);
int pgw_ref_trk_offset(int count, int baseline, int gain);
int pgw_ref_trk_move(int ch, int rank, int byte, int move);

#ifdef __cplusplus
}
#endif

#endif
