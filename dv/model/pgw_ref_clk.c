/* Pungwe-CBT set-point clock reference model */

#include "pgw_ref_clk.h"

static int is_bit(int value)
{
    return value == 0 || value == 1;
}

/* Work of a set point reached without a switch, or after the operating switch */
static int work_at(int sp, int trained0, int trained1, int retrain)
{
    int trained;
    trained = sp ? trained1 : trained0;
    if (!trained || retrain) {
        return sp ? PGW_REF_CLK_TRAIN_SP1 : PGW_REF_CLK_TRAIN_SP0;
    }
    return 0;
}

int pgw_ref_clk_plan(int cold, int clock_sp, int target, int trained0, int trained1, int retrain,
                     int cbt_en, int num_rank)
{
    int plan;
    int cbt_ranks;
    int home_switch;

    if (!is_bit(cold) || !is_bit(clock_sp) || !is_bit(target) || !is_bit(trained0) ||
        !is_bit(trained1) || !is_bit(retrain) || !is_bit(cbt_en) || num_rank < 1 ||
        num_rank > 2) {
        return -1;
    }

    /* Refuse an untrained set point above 0 outside a cold start */
    if (!cold && target == 1 && !trained1) {
        return PGW_REF_CLK_ERR_UNTRAINED | (clock_sp ? PGW_REF_CLK_FINAL_SP : 0) |
               PGW_REF_CLK_NO_COMMAND;
    }

    /* Run alone at the clock's own set point, except a cold start naming 1 */
    if (target == clock_sp && !(cold && target == 1)) {
        plan = work_at(target, trained0, trained1, retrain);
        if (cold) {
            plan |= PGW_REF_CLK_DEVICE_INIT;
        }
        return plan | (target ? PGW_REF_CLK_FINAL_SP : 0);
    }

    /* Change to set point 0, then work there */
    plan = PGW_REF_CLK_CHANGE;
    if (target == 0) {
        plan |= work_at(0, trained0, trained1, retrain);
        if (cold) {
            plan |= PGW_REF_CLK_DEVICE_INIT;
        }
        return plan | (1 << PGW_REF_CLK_SWITCH_SHIFT);
    }

    /* Change to set point 1 with a restore or a retrain at the new clock */
    plan |= PGW_REF_CLK_FINAL_SP;
    if (!cold) {
        plan |= work_at(1, trained0, trained1, retrain);
        return plan | (1 << PGW_REF_CLK_SWITCH_SHIFT);
    }

    /* Cold start to set point 1: set point 0 first when untrained, then CBT at a borrowed clock.
       From the set point 1 clock the devices are held in reset and the clock first switches to
       set point 0. */
    plan |= PGW_REF_CLK_DEVICE_INIT;
    home_switch = clock_sp == 1 ? 1 : 0;
    if (!trained0) {
        plan |= PGW_REF_CLK_TRAIN_SP0;
    }
    cbt_ranks = 0;
    if (!trained1 || retrain) {
        plan |= PGW_REF_CLK_TRAIN_SP1;

        /* Without CBT the codes at hand count as set point 1's, so nothing is borrowed */
        if (cbt_en) {
            plan |= PGW_REF_CLK_BORROWED;
            cbt_ranks = num_rank;
        }
    }
    return plan | ((home_switch + 2 * cbt_ranks + 1) << PGW_REF_CLK_SWITCH_SHIFT);
}

int pgw_ref_clk_switches(int clock_sp, int target, int rounds, int rounds_back)
{
    int end_sp;
    if (!is_bit(clock_sp) || !is_bit(target) || rounds < 0 || rounds_back > rounds ||
        rounds_back < rounds - 1) {
        return -1;
    }
    if (rounds > 0 && (clock_sp != 0 || target != 1)) {
        return -1;
    }
    end_sp = (rounds > rounds_back) ? 1 : clock_sp;
    return rounds + rounds_back + (end_sp != target);
}

int pgw_ref_clk_fallback(int clock_sp, int change_running)
{
    if (!is_bit(clock_sp) || !is_bit(change_running)) {
        return -1;
    }
    return clock_sp == 0 && !change_running;
}

int pgw_ref_clk_gather_fails(int gather_clocks, int t_skew, int t_phyupd_resp, int blackout_limit)
{
    if (gather_clocks < 0 || t_skew < 0 || t_phyupd_resp < 0 || blackout_limit < 0) {
        return -1;
    }
    return gather_clocks > t_skew + t_phyupd_resp + blackout_limit;
}

int pgw_ref_clk_switch_late(int switch_clocks, int t_sw_max)
{
    if (switch_clocks < 0 || t_sw_max < 0) {
        return -1;
    }
    return switch_clocks > t_sw_max;
}
