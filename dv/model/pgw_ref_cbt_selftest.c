/* CBT reference model self-test */

#include "pgw_ref.h"
#include "pgw_ref_eye.h"

#include <stdio.h>

#define CA_BITS 6
#define LANE_CS 6

static int failures;
static int checks;
static int recenter_pulses;
static int pulse_phase;
static int locked_pulses;

static void expect(const char *what, int seen, int expected)
{
    checks++;
    if (seen != expected) {
        printf("FAIL %s: seen %d, expected %d\n", what, seen, expected);
        failures++;
    }
}

static void expect_near(const char *what, int seen, int expected, int taps)
{
    checks++;
    if (seen < expected - taps || seen > expected + taps) {
        printf("FAIL %s: seen %d, expected %d within %d\n", what, seen, expected, taps);
        failures++;
    }
}

/* A device with a CS window and one CA window that holds at every VREF(CA) row between two codes */
struct device {
    int cs_lo;
    int cs_hi;
    int ca_lo;
    int ca_hi;
    int vref_lo;
    int vref_hi;
    int lanes;
    int flip;
    int flips;
    int clear_on_entry;
};

static int device_pulse(struct device *dev, long long codes, int pattern, int vref)
{
    int cs = (int)((codes >> (7 * LANE_CS)) & 0x7F);
    int value = 0;
    int bit;

    /* A missed pulse leaves the lanes at their last value */
    if (cs < dev->cs_lo || cs > dev->cs_hi)
        return dev->lanes;
    for (bit = 0; bit < CA_BITS; bit++) {
        int code = (int)((codes >> (7 * bit)) & 0x7F);
        int open = code >= dev->ca_lo && code <= dev->ca_hi && vref >= dev->vref_lo &&
                   vref <= dev->vref_hi;
        int sent = (pattern >> bit) & 1;

        value |= (open ? sent : !sent) << bit;
    }

    /* Flip the listed CA bits in every other capture of a CS search, as a bit at the edge of its
       eye can */
    if (dev->flip && (pulse_phase == PGW_REF_CBT_PHASE_CS || pulse_phase == PGW_REF_CBT_PHASE_CS_RECENTER) &&
        (dev->flips++ & 1))
        value ^= dev->flip;
    dev->lanes = value;
    return value;
}

static long long model_codes(int id)
{
    long long codes = 0;
    int lane;

    for (lane = 0; lane <= LANE_CS; lane++)
        codes |= (long long)pgw_ref_cbt_expect(id, lane) << (7 * lane);
    return codes;
}

/* Run one rank to its end, with a way back before the probe that follows each listed pulse */
static int run_rank(int id, struct device *dev, const int *leave_after, int leaves, int *unscored)
{
    int pulses = 0;
    int next_leave = 0;
    int rows[64];
    int regs[5] = {0x10181004, 0x4, 0x10181004, 0x4, 0x40401};
    int guard;

    *unscored = 0;
    recenter_pulses = 0;
    locked_pulses = 0;
    pgw_ref_cbt_lanes(id, dev->lanes);
    for (guard = 0; guard < 200000; guard++) {
        int phase = pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_PHASE);
        int vref = pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_VREF);
        int pattern;
        int feedback;
        long long codes;

        if (phase == PGW_REF_CBT_PHASE_DONE || phase == PGW_REF_CBT_PHASE_FAILED)
            return phase;
        if (phase == PGW_REF_CBT_PHASE_EYE) {
            int r;

            for (r = 0; r < 64; r++)
                rows[r] = pgw_ref_cbt_result(id, PGW_REF_CBT_RES_ROW_ENTRY, r);
            pgw_ref_eye_job(id, rows, 8, regs);
            pgw_ref_cbt_eye(id, pgw_ref_eye_result(id, 0), pgw_ref_eye_result(id, 1),
                            pgw_ref_eye_result(id, 2), pgw_ref_eye_result(id, 3));
            continue;
        }

        /* Leave at a probe boundary, then send the unscored pulse first */
        if (next_leave < leaves && pulses >= leave_after[next_leave] &&
            pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_TRIAL) == 0 && phase != PGW_REF_CBT_PHASE_PRIME &&
            !(phase == PGW_REF_CBT_PHASE_CS_RECENTER && recenter_pulses == 0)) {
            int probes = pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_PROBE);

            next_leave++;
            expect("way back accepted", pgw_ref_cbt_way_back(id), 0);
            if (dev->clear_on_entry)
                dev->lanes = 0;
            pgw_ref_cbt_lanes(id, dev->lanes);
            codes = model_codes(id);
            pattern = pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_PATTERN);
            if (pattern == dev->lanes)
                locked_pulses++;
            feedback = device_pulse(dev, codes, pattern, vref);
            expect("unscored pulse matches", pgw_ref_cbt_pulse(id, codes, pattern, vref, feedback) & 0xFF,
                   0);
            expect("unscored pulse closes no probe", pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_PROBE),
                   probes);
            (*unscored)++;
            continue;
        }
        if (phase == PGW_REF_CBT_PHASE_CS_RECENTER)
            recenter_pulses++;
        pulse_phase = phase;
        codes = model_codes(id);
        pattern = pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_PATTERN);
        expect("model holds the device's lanes", pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_LANES),
               dev->lanes);
        if ((phase == PGW_REF_CBT_PHASE_PRIME || phase == PGW_REF_CBT_PHASE_CS ||
             phase == PGW_REF_CBT_PHASE_CS_RECENTER) &&
            pattern == dev->lanes)
            locked_pulses++;
        feedback = device_pulse(dev, codes, pattern, vref);
        if (pgw_ref_cbt_pulse(id, codes, pattern, vref, feedback) & 0xFF) {
            printf("FAIL pulse %d differs from the model's own expectation\n", pulses);
            failures++;
            return -1;
        }
        pulses++;
    }
    return -1;
}

static void expect_unlocked(const char *what)
{
    checks++;
    if (locked_pulses) {
        printf("FAIL %s: %d CS pulses carry the value of the feedback lanes\n", what,
               locked_pulses);
        failures++;
    }
}

static void configure(int id, int cs_pattern)
{
    int lane;

    pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_TRIAL, 8 | (8 << 4) | (8 << 8) | (3 << 12) | (64 << 16));
    pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_PAT, 2 | (0x5A << 8));
    pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_CBT, 0 | (15 << 8) | (64 << 16) | (cs_pattern << 24));
    pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_VREF_MAP, 60 | (1 << 8));
    for (lane = 0; lane < CA_BITS; lane++)
        pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_START_CA0 + lane, 64);
    pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_START_CS, 64);
    pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_ENTRY_VREF, 68);
}

/* CS is centred again at the chosen row, and leaves give the same result. The priming pulse is
   captured here: with CS_PATTERN 0x00 a missed priming pulse leaves the lanes at the pattern that
   the scored pulses then carry, and no pulse can pass. */
static void test_flow(int cs_pattern)
{
    struct device dev = {70, 110, 40, 90, 64, 72, 0, 0, 0, 0};
    int leaves[4] = {5, 40, 600, 1400};
    int phase;
    int unscored;
    int final_cs;
    int final_ca[CA_BITS];
    int lane;
    char what[96];

    configure(0, cs_pattern);
    pgw_ref_cbt_config(0, PGW_REF_CBT_CFG_START_CS, 80);
    pgw_ref_cbt_start(0);
    phase = run_rank(0, &dev, leaves, 0, &unscored);
    expect("flow ends done", phase, PGW_REF_CBT_PHASE_DONE);
    if (recenter_pulses < 9) {
        printf("FAIL %d pulses of CS re-centering, fewer than a priming pulse and a probe\n",
               recenter_pulses);
        failures++;
    }
    final_cs = pgw_ref_cbt_result(0, PGW_REF_CBT_RES_FINAL, LANE_CS);
    expect_near("CS centred in its window", final_cs, 90, 2);
    expect("CS slot is the re-centred code", pgw_ref_cbt_slot(0, PGW_REF_CBT_SLOT_CS), final_cs);
    for (lane = 0; lane < CA_BITS; lane++) {
        final_ca[lane] = pgw_ref_cbt_result(0, PGW_REF_CBT_RES_FINAL, lane);
        expect_near("CA centred in its window", final_ca[lane], 65, 2);
    }
    expect_near("row inside the open rows", pgw_ref_cbt_result(0, PGW_REF_CBT_RES_EYE_ROW, 0), 8, 1);

    /* The same rank with four leaves ends with the same codes */
    dev.lanes = 0;
    configure(1, cs_pattern);
    pgw_ref_cbt_config(1, PGW_REF_CBT_CFG_START_CS, 80);
    pgw_ref_cbt_start(1);
    phase = run_rank(1, &dev, leaves, 4, &unscored);
    expect("flow with leaves ends done", phase, PGW_REF_CBT_PHASE_DONE);
    expect("unscored pulses sent", unscored, 4);
    snprintf(what, sizeof(what), "CS with leaves, pattern 0x%02x", cs_pattern);
    expect(what, pgw_ref_cbt_result(1, PGW_REF_CBT_RES_FINAL, LANE_CS), final_cs);
    for (lane = 0; lane < CA_BITS; lane++)
        expect("CA with leaves", pgw_ref_cbt_result(1, PGW_REF_CBT_RES_FINAL, lane), final_ca[lane]);
}

/* A CS window that the seed misses still centres, because a missed pulse repeats the lanes */
static void test_missed_pulses(void)
{
    struct device dev = {10, 40, 40, 90, 64, 72, 0, 0, 0, 0};
    int phase;
    int unscored;

    configure(2, 0x15);
    pgw_ref_cbt_config(2, PGW_REF_CBT_CFG_START_CS, 25);
    pgw_ref_cbt_start(2);
    phase = run_rank(2, &dev, NULL, 0, &unscored);
    expect("low CS window ends done", phase, PGW_REF_CBT_PHASE_DONE);
    expect_near("low CS window centred", pgw_ref_cbt_result(2, PGW_REF_CBT_RES_FINAL, LANE_CS), 25,
                2);
}

/* A missed priming pulse leaves the lanes at the value that CS_PATTERN itself would bring, so the
   scored pulses must carry its inverse */
static void test_missed_priming(int id, int cs_pattern)
{
    struct device dev = {20, 50, 40, 90, 64, 72, 0, 0, 0, 0};
    int phase;
    int unscored;
    char what[96];

    dev.lanes = cs_pattern;
    configure(id, cs_pattern);
    pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_START_CS, 90);
    pgw_ref_cbt_start(id);
    phase = run_rank(id, &dev, NULL, 0, &unscored);
    snprintf(what, sizeof(what), "missed priming pulse, pattern 0x%02x, ends done", cs_pattern);
    expect(what, phase, PGW_REF_CBT_PHASE_DONE);
    snprintf(what, sizeof(what), "missed priming pulse, pattern 0x%02x, CS centred", cs_pattern);
    expect_near(what, pgw_ref_cbt_result(id, PGW_REF_CBT_RES_FINAL, LANE_CS), 35, 2);
}

/* A CA bit that flips on its own does not fail a captured CS pulse */
static void test_noisy_ca(void)
{
    struct device dev = {70, 110, 40, 90, 64, 72, 0, 0x04, 0, 0};
    int phase;
    int unscored;

    configure(5, 0x2A);
    pgw_ref_cbt_config(5, PGW_REF_CBT_CFG_START_CS, 80);
    pgw_ref_cbt_start(5);
    phase = run_rank(5, &dev, NULL, 0, &unscored);
    expect("flipping CA bit ends done", phase, PGW_REF_CBT_PHASE_DONE);
    expect_near("CS centred with a flipping CA bit",
                pgw_ref_cbt_result(5, PGW_REF_CBT_RES_FINAL, LANE_CS), 90, 2);
}

/* With every CA bit outside its window at the step-start codes, the device captures each pulse
   inverted, and CS still centres */
static void test_inverted_ca(void)
{
    struct device dev = {70, 110, 40, 90, 64, 72, 0, 0, 0, 0};
    int phase;
    int unscored;
    int lane;

    configure(6, 0x15);
    for (lane = 0; lane < CA_BITS; lane++)
        pgw_ref_cbt_config(6, PGW_REF_CBT_CFG_START_CA0 + lane, 20);
    pgw_ref_cbt_config(6, PGW_REF_CBT_CFG_START_CS, 80);
    pgw_ref_cbt_start(6);
    phase = run_rank(6, &dev, NULL, 0, &unscored);
    expect("inverted CA bits end done", phase, PGW_REF_CBT_PHASE_DONE);
    expect_near("CS centred with inverted CA bits",
                pgw_ref_cbt_result(6, PGW_REF_CBT_RES_FINAL, LANE_CS), 90, 2);
}

/* Feed one CS search by hand with every CA bit captured inverted, so that every scored pulse would
   carry the lanes' value, and check each pattern and mask against the rule worked out here */
static void test_mask_sequence(int id, int trials, const int *patterns, const int *masks,
                               int count, int unscored_pattern, int unscored_mask)
{
    int k;
    int rc;
    int feedback;
    int lanes = 0;
    char what[96];

    configure(id, 0x3F);
    pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_TRIAL,
                       trials | (trials << 4) | (8 << 8) | (3 << 12) | (64 << 16));
    pgw_ref_cbt_start(id);
    pgw_ref_cbt_lanes(id, lanes);
    for (k = 0; k < count; k++) {
        snprintf(what, sizeof(what), "%d-trial sequence, pulse %d kind", trials, k);
        expect(what, pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_KIND),
               k ? PGW_REF_CBT_KIND_SCORED : PGW_REF_CBT_KIND_PRIMING);
        snprintf(what, sizeof(what), "%d-trial sequence, pulse %d mask", trials, k);
        expect(what, pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_MASK), masks[k]);
        snprintf(what, sizeof(what), "%d-trial sequence, pulse %d pattern", trials, k);
        expect(what, pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_PATTERN), patterns[k]);
        feedback = ~patterns[k] & 0x3F;
        rc = pgw_ref_cbt_pulse(id, model_codes(id), patterns[k], 68, feedback);
        snprintf(what, sizeof(what), "%d-trial sequence, pulse %d matches", trials, k);
        expect(what, rc & 0xFF, 0);
        if (patterns[k] == lanes) {
            printf("FAIL %d-trial sequence, pulse %d: the worked pattern 0x%02x is the lanes' value\n",
                   trials, k, patterns[k]);
            failures++;
        }
        lanes = feedback;
    }
    expect("sequence ends at a probe boundary", pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_TRIAL), 0);

    /* Come back with cleared lanes and send the unscored pulse */
    expect("way back after the sequence", pgw_ref_cbt_way_back(id), 0);
    pgw_ref_cbt_lanes(id, 0);
    expect("unscored pulse kind", pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_KIND),
           PGW_REF_CBT_KIND_UNSCORED);
    snprintf(what, sizeof(what), "%d-trial sequence, unscored pulse mask", trials);
    expect(what, pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_MASK), unscored_mask);
    rc = pgw_ref_cbt_pulse(id, model_codes(id), unscored_pattern, 68, ~unscored_pattern & 0x3F);
    snprintf(what, sizeof(what), "%d-trial sequence, unscored pulse matches", trials);
    expect(what, rc & 0xFF, 0);

    /* The captured pattern is the unscored pulse's own, and the masks start again at 0x15 */
    snprintf(what, sizeof(what), "%d-trial sequence, first pulse after the way back", trials);
    expect(what, pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_PATTERN),
           (~unscored_pattern & 0x3F) ^ 0x15);
    expect(what, pgw_ref_cbt_expect(id, PGW_REF_CBT_EXP_MASK), 0x15);
}

static void test_masks(void)
{
    printf("pgw_ref_cbt_selftest: mask sequences with every CA bit inverted\n");
    /* Priming, then 8 scored pulses: an even count leaves the next mask at 0x15 */
    static const int even_patterns[9] = {0x15, 0x3F, 0x2A, 0x00, 0x15, 0x3F, 0x2A, 0x00, 0x15};
    static const int even_masks[9] = {0x15, 0x15, 0x2A, 0x15, 0x2A, 0x15, 0x2A, 0x15, 0x2A};
    /* Priming, then 7 scored pulses: the unscored pulse still takes 0x15, though 0x2A is next */
    static const int odd_patterns[8] = {0x15, 0x3F, 0x2A, 0x00, 0x15, 0x3F, 0x2A, 0x00};
    static const int odd_masks[8] = {0x15, 0x15, 0x2A, 0x15, 0x2A, 0x15, 0x2A, 0x15};

    test_mask_sequence(7, 8, even_patterns, even_masks, 9, 0x15, 0x15);
    expect("masks of 0x15 counted", pgw_ref_cbt_expect(7, PGW_REF_CBT_EXP_MASKS_FIRST), 6);
    expect("masks of 0x2A counted", pgw_ref_cbt_expect(7, PGW_REF_CBT_EXP_MASKS_SECOND), 4);
    test_mask_sequence(8, 7, odd_patterns, odd_masks, 8, 0x15, 0x15);
}

/* With the lanes at zero, CS_PATTERN 0x3F gives a priming pulse that needs the mask, and with
   CS_PATTERN 0x00 the scored pulses after a missed priming pulse do */
static void test_masked_priming(void)
{
    int rc;

    printf("pgw_ref_cbt_selftest: masked priming and scored pulses on zero lanes\n");
    configure(9, 0x3F);
    pgw_ref_cbt_start(9);
    pgw_ref_cbt_lanes(9, 0);
    expect("priming pulse on zero lanes, CS_PATTERN 0x3F", pgw_ref_cbt_expect(9, PGW_REF_CBT_EXP_PATTERN),
           0x15);
    rc = pgw_ref_cbt_pulse(9, model_codes(9), 0x00, 68, 0);
    expect("unmasked priming pulse differs in its pattern", rc & PGW_REF_CBT_MISS_PATTERN,
           PGW_REF_CBT_MISS_PATTERN);
    expect("missed priming pulse leaves the lanes", pgw_ref_cbt_expect(9, PGW_REF_CBT_EXP_LANES), 0);
    expect("scored pulse after the model's own priming pattern",
           pgw_ref_cbt_expect(9, PGW_REF_CBT_EXP_PATTERN), 0x2A);

    configure(10, 0x00);
    pgw_ref_cbt_start(10);
    pgw_ref_cbt_lanes(10, 0);
    expect("priming pulse on zero lanes, CS_PATTERN 0x00",
           pgw_ref_cbt_expect(10, PGW_REF_CBT_EXP_PATTERN), 0x3F);
    pgw_ref_cbt_pulse(10, model_codes(10), 0x3F, 68, 0);
    expect("scored pulse after a missed priming pulse",
           pgw_ref_cbt_expect(10, PGW_REF_CBT_EXP_PATTERN), 0x15);
    pgw_ref_cbt_pulse(10, model_codes(10), 0x15, 68, 0);
    expect("second scored pulse after two misses", pgw_ref_cbt_expect(10, PGW_REF_CBT_EXP_PATTERN),
           0x2A);
}

/* Full runs with a missed priming pulse, some CA bits captured inverted at the step-start codes,
   lanes cleared at every entry and four leaves: every run centres CS, and no CS pulse carries
   the lanes' value */
static void test_inverted_flows(void)
{
    static const int cs_patterns[5] = {0x00, 0x3F, 0x15, 0x2A, 0x0C};
    static const int inverted[4] = {0x3F, 0x15, 0x2A, 0x09};
    int leaves[4] = {5, 40, 600, 1400};
    int p;
    int m;
    int lane;
    int id = 11;
    char what[96];

    printf("pgw_ref_cbt_selftest: runs with inverted CA bits, a missed priming pulse and leaves\n");
    for (p = 0; p < 5; p++) {
        for (m = 0; m < 4; m++) {
            struct device dev = {70, 110, 40, 90, 64, 72, 0, 0, 0, 1};
            int phase;
            int unscored;

            configure(id, cs_patterns[p]);
            for (lane = 0; lane < CA_BITS; lane++)
                pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_START_CA0 + lane,
                                   ((inverted[m] >> lane) & 1) ? 20 : 64);
            pgw_ref_cbt_config(id, PGW_REF_CBT_CFG_START_CS, 40);
            pgw_ref_cbt_start(id);
            phase = run_rank(id, &dev, leaves, 4, &unscored);
            snprintf(what, sizeof(what), "CS_PATTERN 0x%02x, CA 0x%02x inverted, ends done",
                     cs_patterns[p], inverted[m]);
            expect(what, phase, PGW_REF_CBT_PHASE_DONE);
            snprintf(what, sizeof(what), "CS_PATTERN 0x%02x, CA 0x%02x inverted, CS centred",
                     cs_patterns[p], inverted[m]);
            expect_near(what, pgw_ref_cbt_result(id, PGW_REF_CBT_RES_FINAL, LANE_CS), 90, 2);
            snprintf(what, sizeof(what), "CS_PATTERN 0x%02x, CA 0x%02x inverted",
                     cs_patterns[p], inverted[m]);
            expect_unlocked(what);
            expect("unscored pulses sent", unscored, 4);
        }
    }
}

int main(void)
{
    test_flow(0x2A);
    test_flow(0x00);
    test_flow(0x3F);
    test_missed_pulses();
    test_missed_priming(3, 0x00);
    test_missed_priming(4, 0x3F);
    test_noisy_ca();
    test_inverted_ca();
    test_masks();
    test_masked_priming();
    test_inverted_flows();
    printf("pgw_ref_cbt_selftest: %d checks, %d failures\n", checks, failures);
    if (failures) {
        printf("FAILED\n");
        return 1;
    }
    printf("PASSED\n");
    return 0;
}
