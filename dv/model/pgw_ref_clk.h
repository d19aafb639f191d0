/* Pungwe-CBT set-point clock reference model */

#ifndef PGW_REF_CLK_H
#define PGW_REF_CLK_H

#ifdef __cplusplus
extern "C" {
#endif

/* Error codes of CH_STATE.ERR */
#define PGW_REF_CLK_ERR_NONE 0
#define PGW_REF_CLK_ERR_CLOCK 7
#define PGW_REF_CLK_ERR_UNTRAINED 8
#define PGW_REF_CLK_ERR_RESET_HELD 9

/* Fields of the plan word */
#define PGW_REF_CLK_ERR_MASK 0xF
#define PGW_REF_CLK_FINAL_SP 0x10
#define PGW_REF_CLK_TRAIN_SP0 0x20
#define PGW_REF_CLK_TRAIN_SP1 0x40
#define PGW_REF_CLK_DEVICE_INIT 0x80
#define PGW_REF_CLK_SWITCH_SHIFT 8
#define PGW_REF_CLK_SWITCH_MASK 0xFF
#define PGW_REF_CLK_CHANGE 0x10000
#define PGW_REF_CLK_BORROWED 0x20000
#define PGW_REF_CLK_NO_COMMAND 0x40000

/*
 * Expected course of one channel's initialization, written from the
 * interface specification. cold is 1 for a cold start, clock_sp the set point
 * the clock runs at, target the set point that the initialization names,
 * trained0 and trained1 whether each set point has a complete result set,
 * retrain the channel's RETRAIN mark, cbt_en the CBT bit of STEP_EN and
 * num_rank the ranks per channel. Returns the plan word, or -1 for an
 * argument out of range. The switch count is that of a change that this
 * channel needs alone, because a change shares its switches among channels,
 * and it assumes that every borrowed round switches back to set point 0.
 */
int pgw_ref_clk_plan(int cold, int clock_sp, int target, int trained0, int trained1, int retrain,
                     int cbt_en, int num_rank);

/*
 * Whether the device-reset fallback after a cleanup timeout initializes the
 * devices (1) or leaves them in reset with the reset held code (0).
 */
int pgw_ref_clk_fallback(int clock_sp, int change_running);

/*
 * Whether a change is abandoned with the clock error: the gather took
 * gather_clocks from the start of the change.
 */
int pgw_ref_clk_gather_fails(int gather_clocks, int t_skew, int t_phyupd_resp, int blackout_limit);

/*
 * Switches of one change that starts at clock_sp and ends at target: rounds
 * borrowed rounds switched to set point 1, and rounds_back of them switched
 * back because at least one channel asked for set point 0. Only the last
 * round may stay at set point 1, and the operating switch is made only when
 * the clock is not already at the target. Returns -1 for counts that cannot
 * happen.
 */
int pgw_ref_clk_switches(int clock_sp, int target, int rounds, int rounds_back);

/* Whether a switch of switch_clocks running clocks sets the clock error */
int pgw_ref_clk_switch_late(int switch_clocks, int t_sw_max);

#ifdef __cplusplus
}
#endif

#endif
