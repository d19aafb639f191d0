/* Self-test of the write leveling and read gate reference model */

#include "pgw_ref_wl.h"

#include <math.h>
#include <stdio.h>

static int failures;

static void check(const char *what, int seen, int expected)
{
    if (seen != expected) {
        printf("FAIL %s: seen %d, expected %d\n", what, seen, expected);
        failures++;
    }
}

/* CK level at a write DQS code for a skew in taps, high for the first half period */
static int wl_level(int code, double skew, int period)
{
    double phase = fmod((double)code + skew, (double)period);

    return phase < (double)period / 2.0;
}

/* DQS level at a gate position, as the sideband rule gives it */
static int gate_level(int position, double edge, int period)
{
    double phase = (double)position - edge;
    int half = period / 2;

    if (phase < 0.0 || phase >= 8.0 * period)
        return 0;
    return fmod(phase, (double)period) < (double)half;
}

/* Run write leveling on two noise-free bytes: the edge is the first CK rising edge above code 0 */
static void wl_case(int period, double skew0, double skew1)
{
    double skew[2] = {skew0, skew1};
    int guard = 0;
    int y;
    char what[96];

    pgw_ref_wl_start(0, PGW_REF_WL_STEP_WRLEV, 8, 8, 3, 255, period, 0);
    while (pgw_ref_wl_state(0) == PGW_REF_WL_RUNNING && guard < 100000) {
        for (y = 0; y < 2; y++) {
            int code = pgw_ref_wl_expect(0, y);
            int t;

            if (code < 0)
                continue;
            for (t = 0; t < 8; t++)
                pgw_ref_wl_sample(0, y, code, wl_level(code, skew[y], period));
        }
        guard++;
    }
    for (y = 0; y < 2; y++) {
        double w = period * ceil(skew[y] / period) - skew[y];
        int expected = pgw_ref_wl_expected_code((int)ceil(w), period);

        snprintf(what, sizeof(what), "write leveling P %d skew %.1f byte %d", period, skew[y], y);
        check(what, pgw_ref_wl_result(0, PGW_REF_WL_RES_WDQS, y), expected);
    }
    check("write leveling mismatches", pgw_ref_wl_mismatches(0), 0);
}

/* Run read gate training on two noise-free bytes and compare with the closed form */
static void gate_case(int period, int offset, double edge0, double edge1)
{
    double edge[2] = {edge0, edge1};
    int guard = 0;
    int y;
    char what[96];

    pgw_ref_wl_start(1, PGW_REF_WL_STEP_GATE, 8, 8, 3, 255, period, offset);
    while (pgw_ref_wl_state(1) == PGW_REF_WL_RUNNING && guard < 100000) {
        int position[2];
        int t;

        for (y = 0; y < 2; y++) {
            position[y] = pgw_ref_wl_expect(1, y);
            if (position[y] < 0)
                position[y] = 0;
        }
        for (t = 0; t < 8; t++)
            pgw_ref_wl_burst(1, position[0], gate_level(position[0], edge[0], period), position[1],
                             gate_level(position[1], edge[1], period));
        guard++;
    }
    check("read gate state", pgw_ref_wl_state(1), PGW_REF_WL_PASSED);
    for (y = 0; y < 2; y++) {
        int e = (int)ceil(edge[y]);

        snprintf(what, sizeof(what), "read gate P %d edge %.1f byte %d", period, edge[y], y);
        check(what, pgw_ref_wl_result(1, PGW_REF_WL_RES_EDGE, y), e);
        check(what, pgw_ref_wl_result(1, PGW_REF_WL_RES_COARSE, y) * period +
                        pgw_ref_wl_result(1, PGW_REF_WL_RES_GATE, y),
              e - offset < 0 ? 0 : e - offset);
        check(what, pgw_ref_wl_result(1, PGW_REF_WL_RES_COARSE, y) * period +
                        pgw_ref_wl_result(1, PGW_REF_WL_RES_SAMPLER, y),
              e - offset < 0 ? e : e);
    }
    check("read gate mismatches", pgw_ref_wl_mismatches(1), 0);
}

int main(void)
{
    int periods[2] = {32, 85};
    int i;
    int s;

    for (i = 0; i < 2; i++) {
        for (s = 0; s < 128; s += 3) {
            wl_case(periods[i], s + 0.5, 127.5 - s);
            gate_case(periods[i], 16, 20.5 + s * 3, 400.5 - s * 2);
        }
    }

    /* No feedback: both searches of write leveling end with no pass */
    pgw_ref_wl_start(3, PGW_REF_WL_STEP_WRLEV, 4, 8, 3, 255, 32, 0);
    {
        int guard = 0;
        int y;

        while (pgw_ref_wl_state(3) == PGW_REF_WL_RUNNING && guard < 10000) {
            for (y = 0; y < 2; y++) {
                int code = pgw_ref_wl_expect(3, y);

                if (code >= 0)
                    pgw_ref_wl_sample(3, y, code, 0);
            }
            guard++;
        }
    }
    check("no feedback fails", pgw_ref_wl_state(3), PGW_REF_WL_FAILED);
    check("no feedback fails with no pass", pgw_ref_wl_error(3), PGW_REF_WL_ERR_NO_PASS);
    check("no feedback mismatches", pgw_ref_wl_mismatches(3), 0);

    /* A gate inside the burst at position 0 fails with no pass */
    pgw_ref_wl_start(2, PGW_REF_WL_STEP_GATE, 4, 8, 3, 255, 32, 16);
    pgw_ref_wl_burst(2, 0, 1, 0, 1);
    pgw_ref_wl_burst(2, 0, 1, 0, 1);
    pgw_ref_wl_burst(2, 0, 1, 0, 1);
    check("gate at position 0 ends", pgw_ref_wl_burst(2, 0, 1, 0, 1), 1);
    check("gate at position 0 fails", pgw_ref_wl_error(2), PGW_REF_WL_ERR_NO_PASS);

    /* Placement at both ends of the combined range */
    check("placement below zero", pgw_ref_wl_place(10, 32, 16, PGW_REF_WL_RES_GATE), 0);
    check("placement below zero sampler", pgw_ref_wl_place(10, 32, 16, PGW_REF_WL_RES_SAMPLER), 10);
    check("placement top coarse", pgw_ref_wl_place(16 * 32 + 40, 32, 16, PGW_REF_WL_RES_COARSE), 15);
    check("placement top fine", pgw_ref_wl_place(16 * 32 + 40, 32, 16, PGW_REF_WL_RES_GATE), 56);
    check("placement sampler held", pgw_ref_wl_place(16 * 32 + 140, 32, 16, PGW_REF_WL_RES_SAMPLER),
          127);
    if (failures) {
        printf("pgw_ref_wl_selftest: %d failures\n", failures);
        return 1;
    }
    printf("pgw_ref_wl_selftest: passed\n");
    return 0;
}
