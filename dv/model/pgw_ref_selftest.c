/* Reference model self-test */

#include "pgw_ref.h"
#include "pgw_ref_eye.h"

#include <stdio.h>

static int errors;
static int checks;
static int island = -1;

static void expect(const char *what, int seen, int expected)
{
    checks++;
    if (seen != expected) {
        printf("ERROR %s: seen %d, expected %d\n", what, seen, expected);
        errors++;
    }
}

/* Search an ideal eye and check every probed code */
static void search_ideal(const char *name, int low, int high, int seed, int coarse, int hyst,
                         int bound, const int *codes, int n_codes, int probes, int left, int right, int centre,
                         int status)
{
    char what[128];
    int code;
    int step = 0;
    int id = 7;

    code = pgw_ref_edge_init(id, seed, coarse, hyst, 4, bound, 4);
    while (code >= 0 && step < 400) {
        int count = (code >= low && code <= high) || code == island ? 4 : 0;

        if (step < n_codes) {
            snprintf(what, sizeof(what), "%s: probe %d code", name, step);
            expect(what, code, codes[step]);
        }
        pgw_ref_edge_probe(id, code, count);
        code = pgw_ref_edge_expected(id);
        step++;
    }
    snprintf(what, sizeof(what), "%s: probes", name);
    expect(what, step, probes);
    expect(what, pgw_ref_edge_result(id, 4), probes);
    snprintf(what, sizeof(what), "%s: left", name);
    expect(what, pgw_ref_edge_result(id, 0), left);
    snprintf(what, sizeof(what), "%s: right", name);
    expect(what, pgw_ref_edge_result(id, 1), right);
    snprintf(what, sizeof(what), "%s: centre", name);
    expect(what, pgw_ref_edge_result(id, 2), centre);
    snprintf(what, sizeof(what), "%s: status", name);
    expect(what, pgw_ref_edge_result(id, 3), status);
    snprintf(what, sizeof(what), "%s: mismatches", name);
    expect(what, pgw_ref_edge_result(id, 5), 0);
}

/* Check the edge search on hand-worked ideal eyes */
static void test_edge(void)
{
    static const int codes_a[] = {64, 72, 80, 88, 96, 92, 90, 91, 90, 89,
                                  56, 48, 40, 32, 36, 38, 39, 40, 41};
    static const int codes_b[] = {20, 0, 15, 30, 45, 60, 75, 90, 105, 120, 127};
    static const int codes_b2[] = {20,  0,   15,  30,  45,  60, 75, 90,  105, 120, 127,
                                   123, 125, 126, 125, 90,  97, 101, 99, 100, 100};
    static const int codes_c[] = {64, 79, 94, 109, 124, 127, 49, 34, 19, 4, 0};
    static const int codes_f[] = {50, 54, 52, 51, 50, 46, 48, 49, 50};
    static const int codes_s0[] = {4, 5, 6, 5, 3, 2, 3};
    static const int codes_i[] = {125, 127, 121, 117, 119, 120, 121,
                                  122, 123, 124, 125, 126, 127};
    static const int codes_z[] = {0, 4, 8, 12, 10, 11, 10};
    static const int codes_t0[] = {64, 72, 80, 88, 96, 104, 112, 120, 127,
                                   56, 48, 40, 32, 24, 16,  8,   0};
    int codes_f2[55];
    int id = 9;
    int code;
    int step;

    /* Build the descent of the one-code eye with k 2 */
    codes_f2[0] = 50;
    codes_f2[1] = 54;
    codes_f2[2] = 52;
    codes_f2[3] = 51;
    for (step = 0; step < 51; step++)
        codes_f2[4 + step] = 50 - step;

    printf("selftest: edge search on ideal eyes\n");
    search_ideal("eye 40..90 seed 64 S 8 k 2", 40, 90, 64, 8, 2, 255, codes_a, 19, 19, 40, 90, 65,
                 0);
    search_ideal("eye 91..104 missed by the scan", 91, 104, 20, 15, 1, 255, codes_b, 11, 11, 20,
                 20, 20, 0x1);
    search_ideal("eye 100..125 found by the scan", 100, 125, 20, 15, 1, 255, codes_b2, 21, 21, 100,
                 125, 112, 0);
    search_ideal("eye wider than the range", -10, 140, 64, 15, 1, 255, codes_c, 11, 11, 0, 127, 63,
                 0x6);
    search_ideal("bound 5 before an edge", 40, 90, 64, 8, 2, 5, codes_a, 5, 5, 64, 64, 64, 0x8);
    search_ideal("bound 6 after the clip high", -10, 140, 64, 15, 1, 6, codes_c, 6, 6, 64, 127, 95,
                 0xC);
    search_ideal("bound 0", 40, 90, 64, 8, 2, 0, codes_a, 0, 0, 64, 64, 64, 0x8);
    search_ideal("one-code eye k 1", 50, 50, 50, 4, 1, 255, codes_f, 9, 9, 50, 50, 50, 0);
    search_ideal("one-code eye k 2 finds no run", 50, 50, 50, 4, 2, 255, codes_f2, 55, 55, 50, 50,
                 50, 0x1);
    search_ideal("S 0 and k 0 act as 1", 3, 5, 4, 0, 0, 255, codes_s0, 7, 7, 3, 5, 4, 0);
    island = 121;
    search_ideal("clipped high, island, left run too short", 125, 140, 125, 4, 4, 255, codes_i,
                 13, 13, 125, 125, 125, 0x5);
    island = -1;
    search_ideal("seed 0 clips low at once", 0, 10, 0, 4, 1, 255, codes_z, 7, 7, 0, 10, 5, 0x2);

    /* Feed trials one by one with threshold 3 of 4 */
    printf("selftest: trial feeding, threshold 3 of 4\n");
    code = pgw_ref_edge_init(id, 64, 8, 2, 3, 255, 4);
    step = 0;
    while (code >= 0 && step < 400) {
        int inside = code >= 40 && code <= 90;
        int trial;

        expect("trial feeding code", code, codes_a[step < 19 ? step : 18]);
        for (trial = 0; trial < 4; trial++) {
            int pass = inside ? trial != 1 : trial >= 2;
            int rc = pgw_ref_edge_trial(id, code, pass);

            if (trial < 3)
                expect("trial feeding mid-probe return", rc, 0);
        }
        code = pgw_ref_edge_expected(id);
        step++;
    }
    expect("trial feeding probes", step, 19);
    expect("trial feeding left", pgw_ref_edge_result(id, 0), 40);
    expect("trial feeding right", pgw_ref_edge_result(id, 1), 90);
    expect("trial feeding centre", pgw_ref_edge_result(id, 2), 65);

    /* Pass everything with threshold 0 */
    printf("selftest: threshold 0\n");
    code = pgw_ref_edge_init(id, 64, 8, 1, 0, 255, 4);
    step = 0;
    while (code >= 0 && step < 400) {
        expect("threshold 0 code", code, codes_t0[step < 17 ? step : 16]);
        pgw_ref_edge_probe(id, code, 0);
        code = pgw_ref_edge_expected(id);
        step++;
    }
    expect("threshold 0 probes", step, 17);
    expect("threshold 0 status", pgw_ref_edge_result(id, 3), 0x6);
    expect("threshold 0 centre", pgw_ref_edge_result(id, 2), 63);

    /* Flag a wrong code and go on with the model's own */
    printf("selftest: code mismatch\n");
    pgw_ref_edge_init(id, 64, 8, 2, 4, 255, 4);
    expect("mismatch return", pgw_ref_edge_probe(id, 65, 4), -1);
    expect("mismatch count", pgw_ref_edge_result(id, 5), 1);
    expect("mismatch next code", pgw_ref_edge_expected(id), 72);
    expect("match return", pgw_ref_edge_probe(id, 72, 4), 0);
    expect("mismatch count kept", pgw_ref_edge_result(id, 5), 1);

    /* Probe after the end */
    pgw_ref_edge_init(id, 127, 8, 1, 1, 1, 1);
    expect("bound 1 ends on the first probe", pgw_ref_edge_probe(id, 127, 0), 1);
    expect("bound 1 status", pgw_ref_edge_result(id, 3), 0x8);
    expect("probe after the end", pgw_ref_edge_probe(id, 127, 0), -1);
    expect("expected after the end", pgw_ref_edge_expected(id), -1);
}

/* Emit n bits of a recurrence b[j] = b[j-n] ^ b[j-t] from a state */
static void lfsr_reference(unsigned int state, int n, int t, int count, unsigned char *bits)
{
    int j;
    unsigned char history[64];

    /* history[i] holds the bit emitted i + 1 beats ago, state bit i */
    for (j = 0; j < n; j++)
        history[j] = (unsigned char)((state >> j) & 1u);
    for (j = 0; j < count; j++) {
        int i;
        unsigned char bit = history[n - 1] ^ history[t - 1];

        for (i = n - 1; i > 0; i--)
            history[i] = history[i - 1];
        history[0] = bit;
        bits[j] = bit;
    }
}

/* Return the beats until the last n bits of lane 0 repeat, 0 past the limit */
static long lane_period(int mode, int n, long limit)
{
    unsigned long mask = (1ul << n) - 1ul;
    unsigned long window = 0;
    unsigned long first;
    long j;
    int id = 11;

    pgw_ref_pat_init(id, mode, 0x5A, 1, 1);
    for (j = 0; j < n; j++)
        window = ((window << 1) | (unsigned long)pgw_ref_pat_next_bit(id, 0)) & mask;
    first = window;
    for (j = 1; j <= limit; j++) {
        window = ((window << 1) | (unsigned long)pgw_ref_pat_next_bit(id, 0)) & mask;
        if (window == first)
            return j;
    }
    return 0;
}

/* Check the patterns against the polynomials and hand-worked values */
static void test_pattern(void)
{
    static const int lane0_prbs7[] = {1, 1, 0, 1, 1, 0, 0, 0};
    static const int lane1_prbs7[] = {0, 0, 0, 0, 1, 0};
    static const int zero_seed_prbs7[] = {0, 0, 0, 0, 0, 1, 1};
    static const int lane0_prbs15[] = {0, 0, 0, 0, 0, 0, 0, 1};
    static const int widths[] = {7, 15, 23};
    static const int taps[] = {6, 14, 18};
    static unsigned char bits[4096];
    int id = 3;
    int i;
    int mode;
    int lane;

    printf("selftest: PRBS7 first beats, seed 0x5A\n");
    pgw_ref_pat_init(id, 0, 0x5A, 18, 8);
    for (i = 0; i < 8; i++)
        expect("PRBS7 lane 0", pgw_ref_pat_next_bit(id, 0), lane0_prbs7[i]);
    for (i = 0; i < 6; i++)
        expect("PRBS7 lane 1", pgw_ref_pat_next_bit(id, 1), lane1_prbs7[i]);

    printf("selftest: CA trials, PRBS7 seed 0x5A\n");
    pgw_ref_pat_init(id, 0, 0x5A, 6, 1);
    expect("CA trial 0", pgw_ref_pat_next_ca(id), 0x19);
    expect("CA trial 1", pgw_ref_pat_next_ca(id), 0x2D);

    printf("selftest: zero lane seed replaced by 1\n");
    pgw_ref_pat_init(id, 0, 0x01, 1, 1);
    for (i = 0; i < 7; i++)
        expect("PRBS7 zero seed", pgw_ref_pat_next_bit(id, 0), zero_seed_prbs7[i]);

    printf("selftest: PRBS15 first beats, seed 0x5A\n");
    pgw_ref_pat_init(id, 1, 0x5A, 1, 1);
    for (i = 0; i < 8; i++)
        expect("PRBS15 lane 0", pgw_ref_pat_next_bit(id, 0), lane0_prbs15[i]);

    printf("selftest: lane and beat clamps\n");
    pgw_ref_pat_init(id, 3, 0x5A, 0, 0);
    for (i = 0; i < 3; i++)
        expect("walking one on L 0", pgw_ref_pat_next_ca(id), 1);
    expect("lane above L carries zero", pgw_ref_pat_next_bit(id, 4), 0);
    expect("lane above L never counts", pgw_ref_pat_count(id, 4), 0);
    pgw_ref_pat_init(id, 3, 0x5A, 40, 20);
    for (i = 0; i < 20; i++)
        expect("walking one on L 40", pgw_ref_pat_next_bit(id, 17), i % 18 == 17);

    printf("selftest: walking one over 6 lanes\n");
    pgw_ref_pat_init(id, 3, 0x5A, 6, 1);
    for (i = 0; i < 14; i++)
        expect("walking one", pgw_ref_pat_next_ca(id), 1 << (i % 6));

    /* Compare every lane against the recurrence of its polynomial */
    printf("selftest: recurrences of PRBS7, PRBS15 and PRBS23 on 18 lanes\n");
    for (mode = 0; mode < 3; mode++) {
        unsigned int mask = (1u << widths[mode]) - 1u;
        unsigned int seed = 0x2F5A3Cu;

        pgw_ref_pat_init(id, mode, (int)seed, 18, 8);
        for (lane = 0; lane < 18; lane++) {
            unsigned int state = (seed & mask) ^ ((37u * (unsigned int)lane + 1u) & mask);

            if (state == 0)
                state = 1;
            lfsr_reference(state, widths[mode], taps[mode], 4096, bits);
            for (i = 0; i < 4096; i++) {
                int seen = pgw_ref_pat_next_bit(id, lane);

                if (seen != bits[i]) {
                    expect("recurrence", seen, bits[i]);
                    break;
                }
            }
            checks++;
        }
    }

    printf("selftest: maximal periods\n");
    expect("PRBS7 period", (int)lane_period(0, 7, 200), 127);
    expect("PRBS15 period", (int)lane_period(1, 15, 40000), 32767);
    expect("PRBS23 period", (int)lane_period(2, 23, 9000000), 8388607);

    /* Compare a returned stream with one bad lane */
    printf("selftest: compare counts\n");
    pgw_ref_pat_init(id, 0, 0x5A, 6, 1);
    pgw_ref_pat_init(id + 1, 0, 0x5A, 6, 1);
    pgw_ref_pat_set_enable(id + 1, 0x3F);
    for (i = 0; i < 10; i++) {
        int word = pgw_ref_pat_next_ca(id);

        if (i % 3 == 0)
            word ^= 0x04;
        pgw_ref_pat_compare_ca(id + 1, word);
    }
    expect("lane 0 count", pgw_ref_pat_count(id + 1, 0), 10);
    expect("lane 2 count", pgw_ref_pat_count(id + 1, 2), 6);
    expect("composite count", pgw_ref_pat_count(id + 1, -1), 6);
    pgw_ref_pat_set_enable(id + 1, 0x3B);
    pgw_ref_pat_compare_ca(id + 1, 0x3F ^ pgw_ref_pat_next_ca(id));
    expect("composite after a failed trial", pgw_ref_pat_count(id + 1, -1), 6);
}

/* Eye taps of the hand-worked cases */
static const int taps_default[5] = {4, 16, 24, 16, 4};
static const int taps_identity[5] = {0, 0, 64, 0, 0};
static const int taps_outer[5] = {64, 0, 0, 0, 64};

static int eye_entry(int left, int right) { return left | (right << 7); }

static void eye_run(int id, int trials, const int *row_taps, const int *col_taps, int value_margin,
                    int run_margin, int min)
{
    pgw_ref_eye_run(id, trials, row_taps[0], row_taps[1], row_taps[2], row_taps[3], row_taps[4],
                    col_taps[0], col_taps[1], col_taps[2], col_taps[3], col_taps[4], value_margin,
                    run_margin, min);
}

/* Check the chosen point, the maximum and the status of the last job */
static void eye_expect(const char *name, int id, int row, int col, int max, int no_eye)
{
    char what[128];

    snprintf(what, sizeof(what), "%s: row", name);
    expect(what, pgw_ref_eye_result(id, PGW_REF_EYE_RES_ROW), row);
    snprintf(what, sizeof(what), "%s: column", name);
    expect(what, pgw_ref_eye_result(id, PGW_REF_EYE_RES_COL), col);
    snprintf(what, sizeof(what), "%s: max", name);
    expect(what, pgw_ref_eye_result(id, PGW_REF_EYE_RES_MAX), max);
    snprintf(what, sizeof(what), "%s: no eye", name);
    expect(what, pgw_ref_eye_result(id, PGW_REF_EYE_RES_NO_EYE), no_eye);
}

/* Check one row of the filtered map from a first column on */
static void eye_expect_cells(const char *name, int id, int row, int first, const int *cells, int count)
{
    char what[128];
    int col;

    for (col = 0; col < PGW_REF_EYE_COLS; col++) {
        int expected = col >= first && col < first + count ? cells[col - first] : 0;

        snprintf(what, sizeof(what), "%s: cell (%d, %d)", name, row, col);
        expect(what, pgw_ref_eye_cell(id, row, col), expected);
    }
}

/* Check the eye engine on hand-worked maps */
static void test_eye(void)
{
    static const int single_31[] = {1, 2, 1};
    static const int single_32[] = {2, 2, 2};
    static const int single_30[] = {0, 0, 0};
    static const int shifted[] = {4, 2, 2};
    static const int split[] = {5, 5, 5, 0, 5, 5, 5};
    const int id = 5;
    int row;

    printf("selftest: eye rounding and clamping\n");
    expect("round 31 / 64", pgw_ref_eye_round(31), 0);
    expect("round +0.5", pgw_ref_eye_round(32), 1);
    expect("round 95 / 64", pgw_ref_eye_round(95), 1);
    expect("round +1.5", pgw_ref_eye_round(96), 2);
    expect("round -0.5", pgw_ref_eye_round(-32), 0);
    expect("round -33 / 64", pgw_ref_eye_round(-33), 0);
    expect("round -9600 / 64", pgw_ref_eye_round(-9600), 0);
    expect("round 927 / 64", pgw_ref_eye_round(927), 14);
    expect("round +14.5", pgw_ref_eye_round(928), 15);
    expect("round 991 / 64", pgw_ref_eye_round(991), 15);
    expect("round +15.5", pgw_ref_eye_round(992), 15);
    expect("round 1000 / 64", pgw_ref_eye_round(1000), 15);
    expect("round 9525 / 64", pgw_ref_eye_round(9525), 15);

    printf("selftest: eye reset state and empty map\n");
    pgw_ref_eye_reset(id);
    expect("entry after reset", pgw_ref_eye_entry(id, 17), 0x8000);
    expect("map after reset", pgw_ref_eye_window(id, 1023), 0);
    eye_run(id, 15, taps_default, taps_default, 0, 0, 1);
    eye_expect("empty map", id, 0, 0, 0, 1);
    expect("empty map tie rows", pgw_ref_eye_result(id, PGW_REF_EYE_RES_TIE_ROWS), 0);

    /* A single cell of 15 under the default taps spreads to a 3 by 3 patch */
    printf("selftest: eye single cell under the default taps\n");
    pgw_ref_eye_row(id, 32, eye_entry(64, 64));
    eye_run(id, 15, taps_default, taps_default, 0, 0, 1);
    expect("single cell row pass 62", pgw_ref_eye_stage(id, PGW_REF_EYE_ROW_PASS, 32, 62), 1);
    expect("single cell row pass 63", pgw_ref_eye_stage(id, PGW_REF_EYE_ROW_PASS, 32, 63), 4);
    expect("single cell row pass 64", pgw_ref_eye_stage(id, PGW_REF_EYE_ROW_PASS, 32, 64), 6);
    expect("single cell row pass 66", pgw_ref_eye_stage(id, PGW_REF_EYE_ROW_PASS, 32, 66), 1);
    expect("single cell row pass 67", pgw_ref_eye_stage(id, PGW_REF_EYE_ROW_PASS, 32, 67), 0);
    eye_expect_cells("single cell", id, 30, 63, single_30, 3);
    eye_expect_cells("single cell", id, 31, 63, single_31, 3);
    eye_expect_cells("single cell", id, 32, 63, single_32, 3);
    eye_expect_cells("single cell", id, 33, 63, single_31, 3);
    eye_expect("single cell", id, 32, 64, 2, 0);
    expect("single cell best run", pgw_ref_eye_result(id, PGW_REF_EYE_RES_BEST_RUN), 3);
    expect("single cell candidates", pgw_ref_eye_result(id, PGW_REF_EYE_RES_CANDIDATES), 5);
    expect("single cell window", pgw_ref_eye_window(id, 32 * 16 + 7), 0x20000000);
    expect("single cell window", pgw_ref_eye_window(id, 32 * 16 + 8), 0x00000022);
    eye_run(id, 15, taps_default, taps_default, 0, 2, 1);
    expect("single cell tie rows", pgw_ref_eye_result(id, PGW_REF_EYE_RES_TIE_ROWS), 3);
    eye_expect("single cell with run margin", id, 32, 64, 2, 0);
    eye_run(id, 15, taps_default, taps_default, 0, 0, 3);
    eye_expect("single cell below the minimum", id, 0, 0, 2, 1);

    /* Clamp at 15 with a gain near two, and at 0 with a negative gain */
    printf("selftest: eye clamps\n");
    {
        static const int taps_double[5] = {0, 0, 127, 0, 0};
        static const int taps_negative[5] = {0, 0, -64, 0, 0};

        pgw_ref_eye_clear(id);
        pgw_ref_eye_row(id, 0, eye_entry(0, 127));
        eye_run(id, 15, taps_double, taps_identity, 0, 0, 1);
        expect("clamp at 15", pgw_ref_eye_cell(id, 0, 0), 15);
        expect("clamp at 15 window", pgw_ref_eye_window(id, 15), (int)0xFFFFFFFFu);
        eye_expect("whole row", id, 0, 63, 15, 0);
        eye_run(id, 15, taps_negative, taps_identity, 0, 0, 1);
        expect("clamp at 0", pgw_ref_eye_cell(id, 0, 64), 0);
        eye_expect("negative gain", id, 0, 0, 0, 1);
        eye_run(id, 9, taps_identity, taps_identity, 0, 0, 1);
        expect("tap register value 0xC0", pgw_ref_eye_cell(id, 0, 5), 9);
        pgw_ref_eye_run(id, 9, 0, 0, 0xC0, 0, 0, 0, 0, 64, 0, 0, 0, 0, 1);
        expect("tap register value 0xC0", pgw_ref_eye_cell(id, 0, 5), 0);
    }

    /* A negative, asymmetric tap: 64 M0(x) - 32 M0(x - 1) */
    printf("selftest: eye negative asymmetric taps\n");
    {
        static const int taps_step[5] = {0, -32, 64, 0, 0};

        pgw_ref_eye_clear(id);
        pgw_ref_eye_row(id, 10, eye_entry(10, 12));
        pgw_ref_eye_row(id, 11, eye_entry(12, 10));
        pgw_ref_eye_row(id, 12, eye_entry(10, 12) | PGW_REF_EYE_EMPTY);
        eye_run(id, 4, taps_step, taps_identity, 0, 0, 1);
        eye_expect_cells("step", id, 10, 10, shifted, 3);
        eye_expect_cells("left above right", id, 11, 0, shifted, 0);
        eye_expect_cells("empty flag", id, 12, 0, shifted, 0);
        eye_expect("step", id, 10, 10, 4, 0);
        eye_run(id, 4, taps_step, taps_identity, 2, 0, 1);
        eye_expect("step with value margin", id, 10, 11, 4, 0);
        expect("step threshold", pgw_ref_eye_result(id, PGW_REF_EYE_RES_THRESHOLD), 2);
        eye_run(id, 4, taps_step, taps_identity, 4, 0, 1);
        expect("margin at the maximum", pgw_ref_eye_result(id, PGW_REF_EYE_RES_THRESHOLD), 1);
        eye_run(id, 4, taps_step, taps_identity, 15, 0, 1);
        expect("margin above the maximum", pgw_ref_eye_result(id, PGW_REF_EYE_RES_THRESHOLD), 1);
    }

    /* Two runs of equal length in one row: the first counts */
    printf("selftest: eye ties within a row\n");
    pgw_ref_eye_clear(id);
    pgw_ref_eye_row(id, 40, eye_entry(20, 22));
    eye_run(id, 5, taps_outer, taps_identity, 0, 0, 1);
    eye_expect_cells("split row", id, 40, 18, split, 7);
    expect("split row run start", pgw_ref_eye_run_start(id, 40), 18);
    expect("split row run length", pgw_ref_eye_run_length(id, 40), 3);
    eye_expect("split row", id, 40, 19, 5, 0);

    /* Rows of equal runs split by the column taps; the middle row has none */
    printf("selftest: eye ties across rows\n");
    pgw_ref_eye_clear(id);
    pgw_ref_eye_row(id, 30, eye_entry(50, 53));
    eye_run(id, 6, taps_identity, taps_outer, 0, 0, 1);
    expect("split rows first", pgw_ref_eye_result(id, PGW_REF_EYE_RES_TIE_FIRST), 28);
    expect("split rows last", pgw_ref_eye_result(id, PGW_REF_EYE_RES_TIE_LAST), 32);
    eye_expect("split rows", id, 0, 0, 6, 1);

    /* The chosen row lies between tie rows but outside the tie set */
    printf("selftest: eye chosen row outside the tie set\n");
    pgw_ref_eye_clear(id);
    pgw_ref_eye_row(id, 20, eye_entry(10, 19));
    pgw_ref_eye_row(id, 22, eye_entry(10, 13));
    pgw_ref_eye_row(id, 24, eye_entry(10, 19));
    eye_run(id, 3, taps_identity, taps_identity, 0, 0, 1);
    expect("gap rows tie rows", pgw_ref_eye_result(id, PGW_REF_EYE_RES_TIE_ROWS), 2);
    eye_expect("gap rows", id, 22, 11, 3, 0);
    eye_run(id, 3, taps_identity, taps_identity, 0, 6, 1);
    expect("gap rows with run margin", pgw_ref_eye_result(id, PGW_REF_EYE_RES_TIE_ROWS), 3);
    eye_run(id, 3, taps_identity, taps_identity, 0, 5, 1);
    expect("gap rows below run margin", pgw_ref_eye_result(id, PGW_REF_EYE_RES_TIE_ROWS), 2);

    /* A flat top: rows 10 to 20, columns 30 to 60, under the default taps */
    printf("selftest: eye flat top\n");
    pgw_ref_eye_clear(id);
    for (row = 10; row <= 20; row++)
        pgw_ref_eye_row(id, row, eye_entry(30, 60));
    eye_run(id, 8, taps_default, taps_default, 0, 0, 1);
    expect("flat top row pass 28", pgw_ref_eye_stage(id, PGW_REF_EYE_ROW_PASS, 15, 28), 1);
    expect("flat top row pass 29", pgw_ref_eye_stage(id, PGW_REF_EYE_ROW_PASS, 15, 29), 3);
    expect("flat top row pass 30", pgw_ref_eye_stage(id, PGW_REF_EYE_ROW_PASS, 15, 30), 6);
    expect("flat top row pass 31", pgw_ref_eye_stage(id, PGW_REF_EYE_ROW_PASS, 15, 31), 8);
    expect("flat top row 10", pgw_ref_eye_cell(id, 10, 45), 6);
    expect("flat top row 11", pgw_ref_eye_cell(id, 11, 45), 8);
    expect("flat top run start", pgw_ref_eye_run_start(id, 11), 31);
    expect("flat top run length", pgw_ref_eye_run_length(id, 19), 29);
    expect("flat top run of row 20", pgw_ref_eye_run_length(id, 20), 0);
    expect("flat top tie rows", pgw_ref_eye_result(id, PGW_REF_EYE_RES_TIE_ROWS), 9);
    expect("flat top window", pgw_ref_eye_window(id, 15 * 16 + 5), (int)0x88888888u);
    eye_expect("flat top", id, 15, 45, 8, 0);

    /* The same flat top from register words at their reset values */
    printf("selftest: eye job from register words\n");
    {
        static const int regs[5] = {0x10181004, 0x00000004, 0x10181004, 0x00000004, 0x00040401};
        int rows[PGW_REF_EYE_ROWS];

        for (row = 0; row < PGW_REF_EYE_ROWS; row++)
            rows[row] = row >= 10 && row <= 20 ? eye_entry(30, 60) : PGW_REF_EYE_EMPTY;
        expect("job from registers", pgw_ref_eye_job(id + 1, rows, 8, regs), 0);
        eye_expect("flat top from registers", id + 1, 15, 45, 8, 0);
        expect("flat top with run margin 4", pgw_ref_eye_result(id + 1, PGW_REF_EYE_RES_TIE_ROWS), 9);
        expect("flat top value margin 1", pgw_ref_eye_result(id + 1, PGW_REF_EYE_RES_THRESHOLD), 7);
    }
}

int main(void)
{
    test_edge();
    test_pattern();
    test_eye();
    printf("selftest: %d checks, %d errors\n", checks, errors);
    if (errors) {
        printf("TEST FAILED\n");
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
