/* Tracking reference model self-test */

#include "pgw_ref_trk.h"

#include <stdio.h>

static int failures;

static void expect(const char *what, int seen, int expected)
{
    if (seen != expected) {
        printf("FAIL %s: seen %d, expected %d\n", what, seen, expected);
        failures++;
    }
}

/* Check the rounding of the offset, halves up */
static void test_offset(void)
{
    expect("offset of -8 counts at gain -1/16", pgw_ref_trk_offset(992, 1000, -16), 1);
    expect("offset of +8 counts at gain -1/16", pgw_ref_trk_offset(1008, 1000, -16), 0);
    expect("offset of -24 counts at gain -1/16", pgw_ref_trk_offset(976, 1000, -16), 2);
    expect("offset of +24 counts at gain -1/16", pgw_ref_trk_offset(1024, 1000, -16), -1);
    expect("offset of +25 counts at gain -1/16", pgw_ref_trk_offset(1025, 1000, -16), -2);
    expect("offset of +3 counts at gain 1/4", pgw_ref_trk_offset(1003, 1000, 64), 1);
    expect("offset of -3 counts at gain 1/4", pgw_ref_trk_offset(997, 1000, 64), -1);
    expect("offset of -2 counts at gain 1/4", pgw_ref_trk_offset(998, 1000, 64), 0);
}

/* Check carry, borrow and saturation of the combined position */
static void test_moves(void)
{
    pgw_ref_trk_config(0, 1, 2, 0xFFF0, 1, 32, 1, 5);
    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_GATE, 0, 127);
    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_SAMPLER, 0, 120);
    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_COARSE, 0, 0);
    expect("carry returns no saturation", pgw_ref_trk_move(0, 0, 0, 1), 0);
    expect("carry coarse", pgw_ref_trk_code(0, 0, PGW_REF_TRK_COARSE, 0), 1);
    expect("carry gate", pgw_ref_trk_code(0, 0, PGW_REF_TRK_GATE, 0), 96);
    expect("carry sampler", pgw_ref_trk_code(0, 0, PGW_REF_TRK_SAMPLER, 0), 89);

    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_GATE, 1, 0);
    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_SAMPLER, 1, 5);
    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_COARSE, 1, 2);
    expect("borrow returns no saturation", pgw_ref_trk_move(0, 0, 1, -1), 0);
    expect("borrow coarse", pgw_ref_trk_code(0, 0, PGW_REF_TRK_COARSE, 1), 1);
    expect("borrow gate", pgw_ref_trk_code(0, 0, PGW_REF_TRK_GATE, 1), 31);
    expect("borrow sampler", pgw_ref_trk_code(0, 0, PGW_REF_TRK_SAMPLER, 1), 36);

    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_GATE, 1, 0);
    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_SAMPLER, 1, 3);
    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_COARSE, 1, 0);
    expect("move below the range saturates", pgw_ref_trk_move(0, 0, 1, -1), 1);
    expect("saturated gate holds", pgw_ref_trk_code(0, 0, PGW_REF_TRK_GATE, 1), 0);

    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_GATE, 1, 127);
    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_SAMPLER, 1, 127);
    pgw_ref_trk_set_code(0, 0, PGW_REF_TRK_COARSE, 1, 15);
    expect("move above the range saturates", pgw_ref_trk_move(0, 0, 1, 1), 1);
    expect("saturated coarse holds", pgw_ref_trk_code(0, 0, PGW_REF_TRK_COARSE, 1), 15);
}

/* Run one full window and a remainder window with a step limit of 1 */
static void test_window(void)
{
    int l;
    pgw_ref_trk_fields(0, 8, 0, 8, 0, 3);
    pgw_ref_trk_config(1, 2, 2, 0xFFF0, 1, 32, 1, 5);
    for (l = 0; l < PGW_REF_TRK_LANES; l++) {
        pgw_ref_trk_set_code(1, 0, PGW_REF_TRK_WDQ, l, 64);
        pgw_ref_trk_set_code(1, 0, PGW_REF_TRK_TRAINED, l, 64);
        pgw_ref_trk_set_code(1, 1, PGW_REF_TRK_WDQ, l, 64);
        pgw_ref_trk_set_code(1, 1, PGW_REF_TRK_TRAINED, l, 64);
    }
    pgw_ref_trk_set_code(1, 0, PGW_REF_TRK_GATE, 0, 64);
    pgw_ref_trk_set_code(1, 0, PGW_REF_TRK_SAMPLER, 0, 64);
    pgw_ref_trk_set_code(1, 0, PGW_REF_TRK_GATE, 1, 64);
    pgw_ref_trk_set_code(1, 0, PGW_REF_TRK_SAMPLER, 1, 64);
    pgw_ref_trk_set_baseline(1, 0, 2000);
    pgw_ref_trk_set_baseline(1, 1, 2000);

    /* Rank 0 three taps slower, rank 1 unchanged, MR4 above the high threshold */
    pgw_ref_trk_count_read(1, 0, 0, (2000 - 48) & 0xFF);
    pgw_ref_trk_count_read(1, 0, 1, (2000 - 48) >> 8);
    pgw_ref_trk_count_read(1, 1, 0, 2000 & 0xFF);
    pgw_ref_trk_count_read(1, 1, 1, 2000 >> 8);
    pgw_ref_trk_temp_read(1, 6);
    pgw_ref_trk_sample(1, 0, 1);
    pgw_ref_trk_sample(1, 0, 1);
    pgw_ref_trk_sample(1, 1, 2);
    pgw_ref_trk_sample(1, 1, 0);
    expect("full window missing reads", pgw_ref_trk_window(1, 1), 0);
    expect("rank 0 offset", pgw_ref_trk_result(1, 0, PGW_REF_TRK_OFFSET, 0), 3);
    expect("rank 0 write code after one limited step", pgw_ref_trk_code(1, 0, PGW_REF_TRK_WDQ, 5), 65);
    expect("rank 0 write target", pgw_ref_trk_code(1, 0, PGW_REF_TRK_WDQ_SHADOW, 5), 67);
    expect("rank 0 byte 0 moves earlier", pgw_ref_trk_code(1, 0, PGW_REF_TRK_SAMPLER, 0), 63);
    expect("rank 0 byte 1 moves later", pgw_ref_trk_code(1, 0, PGW_REF_TRK_SAMPLER, 1), 65);
    expect("rank 0 gate follows", pgw_ref_trk_code(1, 0, PGW_REF_TRK_GATE, 0), 63);
    expect("rank 1 byte 1 holds on mixed samples", pgw_ref_trk_result(1, 1, PGW_REF_TRK_MOVE, 1), 0);
    expect("remainder due", pgw_ref_trk_result(1, 0, PGW_REF_TRK_REM_DUE, 0), 1);
    expect("retrain on MR4 above the high threshold", pgw_ref_trk_result(1, 0, PGW_REF_TRK_RETRAIN, 0), 1);
    pgw_ref_trk_window(1, 0);
    pgw_ref_trk_window(1, 0);
    expect("write code after two remainder windows", pgw_ref_trk_code(1, 0, PGW_REF_TRK_WDQ, 17), 67);
    expect("no remainder due", pgw_ref_trk_result(1, 0, PGW_REF_TRK_REM_DUE, 0), 0);
}

int main(void)
{
    test_offset();
    test_moves();
    test_window();
    if (failures) {
        printf("tracking reference model self-test: %d failures\n", failures);
        return 1;
    }
    printf("tracking reference model self-test passed\n");
    return 0;
}
