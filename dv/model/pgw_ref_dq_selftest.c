/* Self-test of the DQ training reference model */

#include "pgw_ref_dq.h"

#include <stdio.h>
#include <stdlib.h>

#include "pgw_ref.h"
#include "pgw_ref_eye.h"

#define CHECK_EYE_ID 60

#define LANES PGW_REF_DQ_LANES
#define TRIAL_CFG 0x00403888
#define MAP_START_ONE 0x100
#define HYST ((TRIAL_CFG >> 12) & 0x7)

static int failures;
static int checks;

static void check(const char *what, int seen, int expected)
{
    checks++;
    if (seen != expected) {
        printf("FAIL %s: seen %d, expected %d\n", what, seen, expected);
        failures++;
    }
}

/* Diamond eyes in delay and VREF, no noise: a lane passes within its half width */
struct eyes {
    int centre[LANES];
    int width[LANES];
    int vref_centre;
    int half_height;
    int wide_lane;
    int closed_lane;
};

static int half_width(const struct eyes *e, int lane, int vref)
{
    int d = abs(vref - e->vref_centre);

    if (lane == e->closed_lane || d >= e->half_height)
        return -1;
    return (e->width[lane] / 2) * (e->half_height - d) / e->half_height;
}

static int lane_pass(const struct eyes *e, int lane, int code, int vref)
{
    int half;

    if (lane == e->wide_lane)
        return 1;
    half = half_width(e, lane, vref);
    return half >= 0 && abs(code - e->centre[lane]) <= half;
}

static int trial_mask(const struct eyes *e, const int *codes, int vref)
{
    int mask = 0;
    int lane;

    for (lane = 0; lane < LANES; lane++)
        mask |= lane_pass(e, lane, codes[lane], vref) << lane;
    return mask;
}

/* Draw skewed eyes around code 64 from a fixed seed */
static void draw(struct eyes *e, unsigned int seed)
{
    int lane;

    srand(seed);
    for (lane = 0; lane < LANES; lane++) {
        e->centre[lane] = 49 + rand() % 31;
        e->width[lane] = 36 + rand() % 21;
    }
    e->vref_centre = 32;
    e->half_height = 24;
    e->wide_lane = -1;
    e->closed_lane = -1;
}

/* Feed the model's own codes through the eyes until the run waits or ends */
static int run(int id, const struct eyes *e, int vref_override)
{
    int codes[LANES];
    int lane;
    int vref;
    int guard = 0;
    int phase;

    for (;;) {
        phase = pgw_ref_dq_expect(id, PGW_REF_DQ_EXP_PHASE);
        if (phase != PGW_REF_DQ_PHASE_DESKEW && phase != PGW_REF_DQ_PHASE_SWEEP &&
            phase != PGW_REF_DQ_PHASE_RECENTER)
            return phase;
        if (++guard > 200000) {
            printf("FAIL run %d did not end\n", id);
            failures++;
            return -1;
        }
        for (lane = 0; lane < LANES; lane++) {
            codes[lane] = pgw_ref_dq_expect(id, lane);
            pgw_ref_dq_code(id, lane, codes[lane]);
        }
        vref = vref_override >= 0 ? vref_override : pgw_ref_dq_expect(id, PGW_REF_DQ_EXP_VREF);
        if (pgw_ref_dq_trial(id, vref, trial_mask(e, codes, vref)) & 0xFF) {
            printf("FAIL run %d: trial with the model's own codes mismatched\n", id);
            failures++;
        }
    }
}

static void configure(int id, int kind, int vref, const int *start)
{
    int lane;

    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_TRIAL, TRIAL_CFG);
    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_MAP, MAP_START_ONE);
    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_VREF_CFG, 0x00403F00);
    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_KIND, kind);
    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_VREF, vref);
    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_EYE_REG + 0, 0x10181004);
    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_EYE_REG + 1, 0x00000004);
    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_EYE_REG + 2, 0x10181004);
    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_EYE_REG + 3, 0x00000004);
    pgw_ref_dq_config(id, PGW_REF_DQ_CFG_EYE_REG + 4, 0x00040401);
    for (lane = 0; lane < LANES; lane++)
        pgw_ref_dq_config(id, PGW_REF_DQ_CFG_START + lane, start ? start[lane] : 64);
}

/* Deskew at one VREF: every centre is the middle of the lane's passing codes */
static void deskew_case(unsigned int seed, int kind)
{
    struct eyes e;
    int id = (int)(seed % PGW_REF_DQ_INSTANCES);
    int vref = 32;
    int lane;
    int half;
    char what[96];

    draw(&e, seed);
    configure(id, kind, vref, NULL);
    pgw_ref_dq_start(id, PGW_REF_DQ_RUN_DESKEW);
    check("deskew ends done", run(id, &e, -1), PGW_REF_DQ_PHASE_DONE);
    for (lane = 0; lane < LANES; lane++) {
        half = half_width(&e, lane, vref);
        snprintf(what, sizeof(what), "seed %u lane %d left", seed, lane);
        check(what, pgw_ref_dq_result(id, PGW_REF_DQ_RES_LEFT, lane), e.centre[lane] - half);
        snprintf(what, sizeof(what), "seed %u lane %d right", seed, lane);
        check(what, pgw_ref_dq_result(id, PGW_REF_DQ_RES_RIGHT, lane), e.centre[lane] + half);
        snprintf(what, sizeof(what), "seed %u lane %d centre", seed, lane);
        check(what, pgw_ref_dq_result(id, PGW_REF_DQ_RES_DESKEW, lane), e.centre[lane]);
        snprintf(what, sizeof(what), "seed %u lane %d slot", seed, lane);
        check(what,
              pgw_ref_dq_slot(id, (kind ? PGW_REF_DQ_SLOT_WDQ : PGW_REF_DQ_SLOT_RDQ) + lane),
              e.centre[lane]);
    }
    check("deskew VREF slot", pgw_ref_dq_slot(id, kind ? PGW_REF_DQ_SLOT_VREF_DQ : PGW_REF_DQ_SLOT_HVREF),
          vref);
    check("deskew mismatches", pgw_ref_dq_expect(id, PGW_REF_DQ_EXP_MISMATCHES), 0);
    check("trial after the end", pgw_ref_dq_trial(id, vref, 0), PGW_REF_DQ_MISS_EXTRA);
}

/*
 * Sweep from a perfect deskew: every row entry is the range of common offsets in
 * which all lanes pass, counted by brute force, then the eye job and the
 * re-centering
 */
static void sweep_case(unsigned int seed, int kind)
{
    struct eyes e;
    int id = (int)(seed % PGW_REF_DQ_INSTANCES);
    int codes[LANES];
    int row;
    int col;
    int lane;
    int entry;
    int left;
    int right;
    int best_row = -1;
    int best_width = -1;
    int chosen;
    char what[96];

    /* Make a DBI lane the narrowest, so the composite must include it */
    draw(&e, seed);
    e.width[16 + kind] = 30;
    configure(id, kind, -1, e.centre);
    pgw_ref_dq_start(id, PGW_REF_DQ_RUN_SWEEP);
    check("sweep waits for the eye job", run(id, &e, -1), PGW_REF_DQ_PHASE_EYE);
    for (row = 0; row < PGW_REF_DQ_ROWS; row++) {
        left = -1;
        right = -1;
        for (col = 0; col < 128; col++) {
            for (lane = 0; lane < LANES; lane++) {
                codes[lane] = e.centre[lane] + col - 64;
                codes[lane] = codes[lane] < 0 ? 0 : codes[lane] > 127 ? 127 : codes[lane];
            }
            if (trial_mask(&e, codes, row) == (1 << LANES) - 1) {
                if (left < 0)
                    left = col;
                right = col;
            }
        }
        /* An opening narrower than the hysteresis never gives k passes in a row */
        if (left >= 0 && right - left + 1 < HYST)
            left = -1;
        entry = pgw_ref_dq_result(id, PGW_REF_DQ_RES_ROW_ENTRY, row);
        snprintf(what, sizeof(what), "seed %u row %d empty", seed, row);
        check(what, (entry >> 15) & 1, left < 0);
        if (left >= 0) {
            snprintf(what, sizeof(what), "seed %u row %d left", seed, row);
            check(what, entry & 0x7F, left);
            snprintf(what, sizeof(what), "seed %u row %d right", seed, row);
            check(what, (entry >> 7) & 0x7F, right);
            if (right - left > best_width) {
                best_width = right - left;
                best_row = row;
            }
        }
    }
    chosen = pgw_ref_dq_eye_run(id);

    /* The map of the model's job is the eye model's map of the same rows */
    {
        int rows[PGW_REF_DQ_ROWS];
        int regs[5] = {0x10181004, 0x00000004, 0x10181004, 0x00000004, 0x00040401};
        int i;

        for (row = 0; row < PGW_REF_DQ_ROWS; row++)
            rows[row] = pgw_ref_dq_result(id, PGW_REF_DQ_RES_ROW_ENTRY, row);
        pgw_ref_eye_reset(CHECK_EYE_ID);
        pgw_ref_eye_job(CHECK_EYE_ID, rows, TRIAL_CFG & 0xF, regs);
        for (i = 0; i < 4 * PGW_REF_DQ_ROWS * 4; i++)
            if (pgw_ref_dq_eye_window(id, i) != pgw_ref_eye_window(CHECK_EYE_ID, i))
                break;
        snprintf(what, sizeof(what), "seed %u map windows equal up to", seed);
        check(what, i, 4 * PGW_REF_DQ_ROWS * 4);
        check("map cell", pgw_ref_dq_eye_cell(id, chosen, 64), pgw_ref_eye_cell(CHECK_EYE_ID, chosen, 64));
    }
    snprintf(what, sizeof(what), "seed %u chosen row within one of %d (chose %d)", seed, best_row,
             chosen);
    check(what, abs(chosen - best_row) <= 1, 1);
    check("sweep re-centres done", run(id, &e, -1), PGW_REF_DQ_PHASE_DONE);
    for (lane = 0; lane < LANES; lane++) {
        snprintf(what, sizeof(what), "seed %u lane %d final", seed, lane);
        check(what, pgw_ref_dq_slot(id, (kind ? PGW_REF_DQ_SLOT_WDQ : PGW_REF_DQ_SLOT_RDQ) + lane),
              e.centre[lane]);
    }
    check("sweep VREF slot", pgw_ref_dq_slot(id, kind ? PGW_REF_DQ_SLOT_VREF_DQ : PGW_REF_DQ_SLOT_HVREF),
          pgw_ref_dq_row_code(MAP_START_ONE, chosen));
    check("sweep mismatches", pgw_ref_dq_expect(id, PGW_REF_DQ_EXP_MISMATCHES), 0);
}

/* Corner cases: no pass, wider than the range, wrong codes, every row empty, re-centering */
static void corner_cases(void)
{
    struct eyes e;
    int lane;
    int start[LANES];
    int result;

    /* A lane with no passing code fails the deskew with the no pass code */
    draw(&e, 11);
    e.closed_lane = 5;
    configure(0, 0, 32, NULL);
    pgw_ref_dq_start(0, PGW_REF_DQ_RUN_DESKEW);
    check("closed lane fails", run(0, &e, -1), PGW_REF_DQ_PHASE_FAILED);
    check("closed lane error", pgw_ref_dq_expect(0, PGW_REF_DQ_EXP_ERROR), PGW_REF_DQ_ERR_NO_PASS);
    check("failed run has no slot", pgw_ref_dq_slot(0, PGW_REF_DQ_SLOT_RDQ), -1);

    /* An eye wider than the range clips both edges and centres at 63 */
    draw(&e, 12);
    e.wide_lane = 3;
    configure(1, 0, 32, NULL);
    pgw_ref_dq_start(1, PGW_REF_DQ_RUN_DESKEW);
    check("wide lane done", run(1, &e, -1), PGW_REF_DQ_PHASE_DONE);
    check("wide lane flags", pgw_ref_dq_result(1, PGW_REF_DQ_RES_STATUS, 3),
          PGW_REF_EST_CLIP_LO | PGW_REF_EST_CLIP_HI);
    check("wide lane centre", pgw_ref_dq_result(1, PGW_REF_DQ_RES_DESKEW, 3), 63);

    /* A trial with another code or VREF is reported and the model keeps its own */
    draw(&e, 13);
    configure(2, 1, 32, NULL);
    pgw_ref_dq_start(2, PGW_REF_DQ_RUN_DESKEW);
    for (lane = 0; lane < LANES; lane++)
        pgw_ref_dq_code(2, lane, pgw_ref_dq_expect(2, lane));
    pgw_ref_dq_code(2, 7, pgw_ref_dq_expect(2, 7) + 1);
    result = pgw_ref_dq_trial(2, 33, (1 << LANES) - 1);
    check("wrong code and VREF", result & 0xFF, PGW_REF_DQ_MISS_CODE | PGW_REF_DQ_MISS_VREF);
    check("mismatch counted", pgw_ref_dq_expect(2, PGW_REF_DQ_EXP_MISMATCHES), 1);
    check("model keeps its code", pgw_ref_dq_expect(2, 7), 64);

    /* Every row empty fails the sweep with no pass and asks for no eye job */
    draw(&e, 14);
    e.vref_centre = 100;
    configure(3, 0, -1, e.centre);
    pgw_ref_dq_start(3, PGW_REF_DQ_RUN_SWEEP);
    check("empty sweep fails", run(3, &e, -1), PGW_REF_DQ_PHASE_FAILED);
    check("empty sweep error", pgw_ref_dq_expect(3, PGW_REF_DQ_EXP_ERROR), PGW_REF_DQ_ERR_NO_PASS);
    check("no eye job", pgw_ref_dq_eye_run(3), -1);

    /* A no-eye result fails the sweep with the no eye code */
    draw(&e, 15);
    configure(4, 1, -1, e.centre);
    pgw_ref_dq_start(4, PGW_REF_DQ_RUN_SWEEP);
    run(4, &e, -1);
    pgw_ref_dq_eye(4, 0, 0, 0, 1);
    check("no eye error", pgw_ref_dq_expect(4, PGW_REF_DQ_EXP_ERROR), PGW_REF_DQ_ERR_NO_EYE);

    /* A re-centering seeded at start + C - 64 finds the centres at its VREF */
    draw(&e, 16);
    for (lane = 0; lane < LANES; lane++)
        start[lane] = e.centre[lane] - 4;
    configure(5, 0, 30, start);
    pgw_ref_dq_config(5, PGW_REF_DQ_CFG_COL, 68);
    pgw_ref_dq_start(5, PGW_REF_DQ_RUN_RECENTER);
    check("re-centre seed", pgw_ref_dq_expect(5, 0), e.centre[0]);
    check("re-centre done", run(5, &e, -1), PGW_REF_DQ_PHASE_DONE);
    for (lane = 0; lane < LANES; lane++)
        check("re-centre final", pgw_ref_dq_result(5, PGW_REF_DQ_RES_FINAL, lane), e.centre[lane]);
    check("re-centre VREF slot", pgw_ref_dq_slot(5, PGW_REF_DQ_SLOT_HVREF), 30);

    /* A bound of zero ends every lane at once with the bound code */
    configure(6, 0, 32, NULL);
    pgw_ref_dq_config(6, PGW_REF_DQ_CFG_TRIAL, TRIAL_CFG & 0xFF00FFFF);
    pgw_ref_dq_start(6, PGW_REF_DQ_RUN_DESKEW);
    check("bound zero fails", pgw_ref_dq_expect(6, PGW_REF_DQ_EXP_ERROR), PGW_REF_DQ_ERR_BOUND);

    check("id out of range", pgw_ref_dq_start(PGW_REF_DQ_INSTANCES, 0), -1);
}

int main(void)
{
    unsigned int seed;

    printf("pgw_ref_dq_selftest: deskew of 18 lanes, 8 seeds per kind\n");
    for (seed = 1; seed <= 8; seed++) {
        deskew_case(seed, 0);
        deskew_case(seed + 100, 1);
    }
    printf("pgw_ref_dq_selftest: sweep, eye job and re-centering, 8 seeds per kind\n");
    for (seed = 21; seed <= 28; seed++) {
        sweep_case(seed, 0);
        sweep_case(seed + 100, 1);
    }
    printf("pgw_ref_dq_selftest: corner cases\n");
    corner_cases();
    if (failures) {
        printf("pgw_ref_dq_selftest: %d of %d checks FAILED\n", failures, checks);
        return 1;
    }
    printf("pgw_ref_dq_selftest: %d checks passed\n", checks);
    return 0;
}
