/* Reference model self-test */

#include "pgw_ref.h"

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

int main(void)
{
    test_edge();
    test_pattern();
    printf("selftest: %d checks, %d errors\n", checks, errors);
    if (errors) {
        printf("TEST FAILED\n");
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
