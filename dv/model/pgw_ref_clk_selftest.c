/* Set-point clock reference model self-test */

#include "pgw_ref_clk.h"

#include <stdio.h>

static int failures;
static int checks;

static void expect(const char *what, int seen, int expected)
{
    checks++;
    if (seen != expected) {
        printf("FAIL %s: seen 0x%x, expected 0x%x\n", what, seen, expected);
        failures++;
    }
}

static int switches(int plan)
{
    return (plan >> PGW_REF_CLK_SWITCH_SHIFT) & PGW_REF_CLK_SWITCH_MASK;
}

/* Check the refusals that complete without a command */
static void test_refusals(void)
{
    int plan;
    plan = pgw_ref_clk_plan(0, 0, 1, 1, 0, 0, 1, 2);
    expect("warm start naming untrained 1, error", plan & PGW_REF_CLK_ERR_MASK,
           PGW_REF_CLK_ERR_UNTRAINED);
    expect("warm start naming untrained 1, no command", plan & PGW_REF_CLK_NO_COMMAND,
           PGW_REF_CLK_NO_COMMAND);
    expect("warm start naming untrained 1, stays at 0", plan & PGW_REF_CLK_FINAL_SP, 0);
    expect("warm start naming untrained 1, no switch", switches(plan), 0);
    plan = pgw_ref_clk_plan(0, 0, 1, 1, 0, 1, 1, 2);
    expect("retrain mark does not lift the refusal", plan & PGW_REF_CLK_ERR_MASK,
           PGW_REF_CLK_ERR_UNTRAINED);
}

/* Check the starts that need no switch */
static void test_own_clock(void)
{
    int plan;
    plan = pgw_ref_clk_plan(1, 0, 0, 0, 0, 0, 1, 2);
    expect("cold start at 0", plan, PGW_REF_CLK_DEVICE_INIT | PGW_REF_CLK_TRAIN_SP0);
    plan = pgw_ref_clk_plan(1, 0, 0, 1, 0, 0, 1, 2);
    expect("cold start at trained 0 restores", plan, PGW_REF_CLK_DEVICE_INIT);
    plan = pgw_ref_clk_plan(0, 1, 1, 1, 1, 1, 1, 2);
    expect("warm retrain at 1", plan, PGW_REF_CLK_TRAIN_SP1 | PGW_REF_CLK_FINAL_SP);
    plan = pgw_ref_clk_plan(0, 1, 1, 1, 1, 0, 1, 1);
    expect("restore at 1", plan, PGW_REF_CLK_FINAL_SP);
}

/* Check the changes and their switch counts */
static void test_changes(void)
{
    int plan;
    plan = pgw_ref_clk_plan(1, 0, 1, 0, 0, 0, 1, 2);
    expect("cold start naming 1 trains both",
           plan & (PGW_REF_CLK_TRAIN_SP0 | PGW_REF_CLK_TRAIN_SP1 | PGW_REF_CLK_BORROWED),
           PGW_REF_CLK_TRAIN_SP0 | PGW_REF_CLK_TRAIN_SP1 | PGW_REF_CLK_BORROWED);
    expect("cold start naming 1, two ranks, switches", switches(plan), 5);
    expect("cold start naming 1 ends at 1", plan & PGW_REF_CLK_FINAL_SP, PGW_REF_CLK_FINAL_SP);
    plan = pgw_ref_clk_plan(1, 0, 1, 0, 0, 0, 1, 1);
    expect("cold start naming 1, one rank, switches", switches(plan), 3);
    plan = pgw_ref_clk_plan(1, 0, 1, 1, 0, 0, 1, 2);
    expect("cold start naming 1 with 0 trained", plan & PGW_REF_CLK_TRAIN_SP0, 0);
    plan = pgw_ref_clk_plan(1, 0, 1, 1, 1, 0, 1, 2);
    expect("cold start naming trained 1 restores",
           plan & (PGW_REF_CLK_TRAIN_SP1 | PGW_REF_CLK_BORROWED), 0);
    expect("cold start naming trained 1, switches", switches(plan), 1);
    plan = pgw_ref_clk_plan(1, 0, 1, 1, 1, 1, 1, 2);
    expect("cold start naming 1 with retrain borrows", plan & PGW_REF_CLK_BORROWED,
           PGW_REF_CLK_BORROWED);
    plan = pgw_ref_clk_plan(1, 0, 1, 0, 0, 0, 0, 2);
    expect("cold start naming untrained 1 without CBT", plan,
           PGW_REF_CLK_CHANGE | PGW_REF_CLK_FINAL_SP | PGW_REF_CLK_DEVICE_INIT |
               PGW_REF_CLK_TRAIN_SP0 | PGW_REF_CLK_TRAIN_SP1 | (1 << PGW_REF_CLK_SWITCH_SHIFT));
    plan = pgw_ref_clk_plan(1, 1, 1, 1, 1, 0, 1, 2);
    expect("cold start naming trained 1 at the 1 clock", plan,
           PGW_REF_CLK_CHANGE | PGW_REF_CLK_FINAL_SP | PGW_REF_CLK_DEVICE_INIT |
               (2 << PGW_REF_CLK_SWITCH_SHIFT));
    plan = pgw_ref_clk_plan(1, 1, 1, 1, 1, 1, 1, 2);
    expect("cold start naming 1 at the 1 clock with retrain", plan,
           PGW_REF_CLK_CHANGE | PGW_REF_CLK_FINAL_SP | PGW_REF_CLK_DEVICE_INIT |
               PGW_REF_CLK_TRAIN_SP1 | PGW_REF_CLK_BORROWED | (6 << PGW_REF_CLK_SWITCH_SHIFT));
    plan = pgw_ref_clk_plan(1, 1, 1, 1, 1, 1, 1, 1);
    expect("cold start naming 1 at the 1 clock with retrain, one rank, switches", switches(plan),
           4);
    plan = pgw_ref_clk_plan(0, 0, 1, 1, 1, 0, 1, 2);
    expect("change 0 to 1", plan,
           PGW_REF_CLK_CHANGE | PGW_REF_CLK_FINAL_SP | (1 << PGW_REF_CLK_SWITCH_SHIFT));
    plan = pgw_ref_clk_plan(0, 1, 0, 1, 1, 0, 1, 2);
    expect("change 1 to 0", plan, PGW_REF_CLK_CHANGE | (1 << PGW_REF_CLK_SWITCH_SHIFT));
    plan = pgw_ref_clk_plan(1, 1, 0, 1, 1, 0, 1, 2);
    expect("cold start to 0 from the 1 clock", plan,
           PGW_REF_CLK_CHANGE | PGW_REF_CLK_DEVICE_INIT | (1 << PGW_REF_CLK_SWITCH_SHIFT));
    expect("argument out of range", pgw_ref_clk_plan(2, 0, 0, 0, 0, 0, 1, 2), -1);
    expect("ranks out of range", pgw_ref_clk_plan(0, 0, 0, 0, 0, 0, 1, 3), -1);
}

/* Check the fallback, gather and switch limits */
static void test_limits(void)
{
    expect("fallback at 0", pgw_ref_clk_fallback(0, 0), 1);
    expect("fallback at 1", pgw_ref_clk_fallback(1, 0), 0);
    expect("fallback in a change", pgw_ref_clk_fallback(0, 1), 0);
    expect("gather at the limit", pgw_ref_clk_gather_fails(1024 + 256 + 64, 1024, 256, 64), 0);
    expect("gather past the limit", pgw_ref_clk_gather_fails(1024 + 256 + 65, 1024, 256, 64), 1);
    expect("two rounds and the operating switch", pgw_ref_clk_switches(0, 1, 2, 2), 5);
    expect("last round stays at 1", pgw_ref_clk_switches(0, 1, 2, 1), 3);
    expect("only round stays at 1", pgw_ref_clk_switches(0, 1, 1, 0), 1);
    expect("change to 0", pgw_ref_clk_switches(1, 0, 0, 0), 1);
    expect("restore at the clock", pgw_ref_clk_switches(1, 1, 0, 0), 0);
    expect("an earlier round stays at 1", pgw_ref_clk_switches(0, 1, 2, 0), -1);
    expect("rounds in a change to 0", pgw_ref_clk_switches(1, 0, 1, 1), -1);
    expect("switch at the bound", pgw_ref_clk_switch_late(2000, 2000), 0);
    expect("switch past the bound", pgw_ref_clk_switch_late(2001, 2000), 1);
}

int main(void)
{
    printf("pgw_ref_clk_selftest: refusals\n");
    test_refusals();
    printf("pgw_ref_clk_selftest: starts at the clock's set point\n");
    test_own_clock();
    printf("pgw_ref_clk_selftest: set-point changes\n");
    test_changes();
    printf("pgw_ref_clk_selftest: switch counts, fallback, gather and switch limits\n");
    test_limits();
    printf("pgw_ref_clk_selftest: %d checks, %d failures\n", checks, failures);
    if (failures != 0) {
        printf("FAILED\n");
        return 1;
    }
    printf("PASSED\n");
    return 0;
}
