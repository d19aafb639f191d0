/* Pungwe-CBT write leveling and read gate reference model */

#include "pgw_ref_wl.h"

#include "pgw_ref.h"

#include <string.h>

#define EDGE_ID_BASE 896
#define TAP_MAX 127
#define COARSE_MAX 15
#define SCAN_LAST 63

struct wl_rank {
    int used;
    int step;
    int trials;
    int thresh;
    int coarse;
    int hyst;
    int bound;
    int period;
    int quarter;
    int offset;
    int state;
    int phase;
    int error;
    int mismatches;
    int round;
    int searching;

    /* Coarse scan of the gate step */
    int scan_j;
    int scan_burst;
    int scanning[PGW_REF_WL_BYTES];
    int scan_highs[PGW_REF_WL_BYTES];
    int scan_stop[PGW_REF_WL_BYTES];
    int scan_position[PGW_REF_WL_BYTES];

    /* Results */
    int coarse_field[PGW_REF_WL_BYTES];
    int edge[PGW_REF_WL_BYTES];
    int left[PGW_REF_WL_BYTES];
    int status[PGW_REF_WL_BYTES];
    int wdqs[PGW_REF_WL_BYTES];
    int gate[PGW_REF_WL_BYTES];
    int gate_coarse[PGW_REF_WL_BYTES];
    int sampler[PGW_REF_WL_BYTES];
};

static struct wl_rank ranks[PGW_REF_WL_INSTANCES];

static int edge_id(int id, int byte) { return EDGE_ID_BASE + id * PGW_REF_WL_BYTES + byte; }

static struct wl_rank *get_rank(int id)
{
    if (id < 0 || id >= PGW_REF_WL_INSTANCES || !ranks[id].used)
        return 0;
    return &ranks[id];
}

static int valid_byte(int byte) { return byte >= 0 && byte < PGW_REF_WL_BYTES; }

int pgw_ref_wl_place(int edge, int taps_per_ck, int offset, int what)
{
    int g = edge - offset;
    int coarse;
    int fine;
    int sampler;

    if (taps_per_ck <= 0)
        return -1;

    /* Split the gate position into whole CK and taps */
    if (g < 0) {
        coarse = 0;
        fine = 0;
    } else if (g < (COARSE_MAX + 1) * taps_per_ck) {
        coarse = g / taps_per_ck;
        fine = g % taps_per_ck;
    } else {
        coarse = COARSE_MAX;
        fine = g - COARSE_MAX * taps_per_ck;
    }

    /* Put the sampler at the edge on the gate's coarse field */
    sampler = edge - coarse * taps_per_ck;
    if (sampler > TAP_MAX)
        sampler = TAP_MAX;
    if (sampler < 0)
        sampler = 0;
    switch (what) {
    case PGW_REF_WL_RES_GATE:
        return fine;
    case PGW_REF_WL_RES_COARSE:
        return coarse;
    case PGW_REF_WL_RES_SAMPLER:
        return sampler;
    default:
        return -1;
    }
}

int pgw_ref_wl_expected_code(int w, int taps_per_ck)
{
    int m;

    if (taps_per_ck <= 0)
        return -1;
    m = (w - 1) % taps_per_ck;
    if (m < 0)
        m += taps_per_ck;
    return m + 1;
}

/* Start a search of the bytes in a mask with their seeds, the count being the high samples */
static void start_search(struct wl_rank *rank, int id, int mask, const int *seeds)
{
    int y;

    rank->round++;
    rank->searching = mask;
    for (y = 0; y < PGW_REF_WL_BYTES; y++)
        if (mask & (1 << y))
            pgw_ref_edge_init(edge_id(id, y), seeds[y], rank->coarse, rank->hyst, rank->thresh,
                              rank->bound, rank->trials);
}

static int lane_searching(const struct wl_rank *rank, int y) { return (rank->searching >> y) & 1; }

static int lane_ended(int id, int y)
{
    return pgw_ref_edge_result(edge_id(id, y), PGW_REF_EDGE_STATUS) >= 0;
}

static int search_ended(const struct wl_rank *rank, int id)
{
    int y;

    for (y = 0; y < PGW_REF_WL_BYTES; y++)
        if (lane_searching(rank, y) && !lane_ended(id, y))
            return 0;
    return 1;
}

static void fail_step(struct wl_rank *rank, int error)
{
    rank->phase = PGW_REF_WL_PHASE_END;
    rank->state = PGW_REF_WL_FAILED;
    rank->error = error;
}

static void pass_step(struct wl_rank *rank)
{
    int y;

    rank->phase = PGW_REF_WL_PHASE_END;
    rank->state = PGW_REF_WL_PASSED;
    for (y = 0; y < PGW_REF_WL_BYTES; y++) {
        if (rank->step == PGW_REF_WL_STEP_WRLEV) {
            rank->wdqs[y] = rank->edge[y];
            continue;
        }
        rank->gate[y] =
            pgw_ref_wl_place(rank->edge[y], rank->period, rank->offset, PGW_REF_WL_RES_GATE);
        rank->gate_coarse[y] =
            pgw_ref_wl_place(rank->edge[y], rank->period, rank->offset, PGW_REF_WL_RES_COARSE);
        rank->sampler[y] =
            pgw_ref_wl_place(rank->edge[y], rank->period, rank->offset, PGW_REF_WL_RES_SAMPLER);
    }
}

/*
 * Judge an ended search. A lane without the no pass, clipped low and bound
 * flags has its rising edge at its left edge. A bound fails the step, and so
 * does a clipped low or no pass lane, except after the first write leveling
 * search, which searches such lanes again above their high run. No pass wins
 * over bound.
 */
static void end_search(struct wl_rank *rank, int id)
{
    int y;
    int no_pass = 0;
    int bound = 0;
    int again = 0;
    int seeds[PGW_REF_WL_BYTES] = {0, 0};
    int half = rank->period / 2;
    int step_over = (rank->period - half) + half / 2;

    for (y = 0; y < PGW_REF_WL_BYTES; y++) {
        int status;
        int left;
        int right;

        if (!lane_searching(rank, y))
            continue;
        status = pgw_ref_edge_result(edge_id(id, y), PGW_REF_EDGE_STATUS);
        left = pgw_ref_edge_result(edge_id(id, y), PGW_REF_EDGE_LEFT);
        right = pgw_ref_edge_result(edge_id(id, y), PGW_REF_EDGE_RIGHT);
        rank->status[y] = status;
        rank->left[y] = left;
        if (status & PGW_REF_EST_BOUND) {
            bound = 1;
        } else if (status & (PGW_REF_EST_NO_PASS | PGW_REF_EST_CLIP_LO)) {
            if (rank->step == PGW_REF_WL_STEP_WRLEV && rank->round == 1) {
                again |= 1 << y;
                seeds[y] = (status & PGW_REF_EST_NO_PASS) ? step_over : right + 1 + step_over;
                if (seeds[y] > TAP_MAX)
                    seeds[y] = TAP_MAX;
            } else {
                no_pass = 1;
            }
        } else {
            rank->edge[y] = rank->coarse_field[y] * rank->period + left;
        }
    }
    if (no_pass) {
        fail_step(rank, PGW_REF_WL_ERR_NO_PASS);
    } else if (bound) {
        fail_step(rank, PGW_REF_WL_ERR_BOUND);
    } else if (again) {
        start_search(rank, id, again, seeds);
        if (search_ended(rank, id))
            end_search(rank, id);
    } else {
        pass_step(rank);
    }
}

/* Start the first search of both bytes, seeded at 0 */
static void first_search(struct wl_rank *rank, int id)
{
    int seeds[PGW_REF_WL_BYTES] = {0, 0};

    start_search(rank, id, (1 << PGW_REF_WL_BYTES) - 1, seeds);
    if (search_ended(rank, id))
        end_search(rank, id);
}

static int scan_position(const struct wl_rank *rank, int j)
{
    return (j >> 2) * rank->period + (j & 3) * rank->quarter;
}

int pgw_ref_wl_start(int id, int step, int trials, int coarse, int hyst, int bound, int taps_per_ck,
                     int offset)
{
    struct wl_rank *rank;
    int y;

    if (id < 0 || id >= PGW_REF_WL_INSTANCES || taps_per_ck <= 0)
        return -1;
    if (step != PGW_REF_WL_STEP_WRLEV && step != PGW_REF_WL_STEP_GATE)
        return -1;
    rank = &ranks[id];
    memset(rank, 0, sizeof(*rank));
    rank->used = 1;
    rank->step = step;
    rank->trials = (trials & 0xF) == 0 ? 1 : (trials & 0xF);
    rank->thresh = (rank->trials + 1) / 2;
    rank->coarse = coarse & 0xF;
    rank->hyst = hyst & 0x7;
    rank->bound = bound & 0xFF;
    rank->period = taps_per_ck;
    rank->quarter = taps_per_ck / 4;
    rank->offset = offset & TAP_MAX;
    rank->state = PGW_REF_WL_RUNNING;
    for (y = 0; y < PGW_REF_WL_BYTES; y++) {
        rank->scanning[y] = 1;
        rank->scan_stop[y] = -1;
        rank->coarse_field[y] = 0;
    }
    if (step == PGW_REF_WL_STEP_WRLEV) {
        rank->phase = PGW_REF_WL_PHASE_FINE;
        first_search(rank, id);
    } else {
        rank->phase = PGW_REF_WL_PHASE_SCAN;
    }
    return 0;
}

int pgw_ref_wl_expect(int id, int byte)
{
    struct wl_rank *rank = get_rank(id);
    int code;

    if (!rank || !valid_byte(byte) || rank->state != PGW_REF_WL_RUNNING)
        return -1;
    if (rank->phase == PGW_REF_WL_PHASE_SCAN)
        return rank->scanning[byte] ? scan_position(rank, rank->scan_j) : -1;
    if (!lane_searching(rank, byte))
        return -1;
    code = pgw_ref_edge_expected(edge_id(id, byte));
    if (code < 0)
        return -1;
    return rank->coarse_field[byte] * rank->period + code;
}

int pgw_ref_wl_sample(int id, int byte, int code, int level)
{
    struct wl_rank *rank = get_rank(id);
    int answer;

    if (!rank || !valid_byte(byte) || rank->step != PGW_REF_WL_STEP_WRLEV)
        return -1;
    if (rank->state != PGW_REF_WL_RUNNING) {
        rank->mismatches++;
        return -1;
    }
    if (!lane_searching(rank, byte) || lane_ended(id, byte)) {
        rank->mismatches++;
        return -1;
    }
    answer = pgw_ref_edge_trial(edge_id(id, byte), code, level != 0);
    if (answer < 0)
        rank->mismatches++;
    if (search_ended(rank, id)) {
        end_search(rank, id);
        return answer < 0 ? -1 : rank->phase == PGW_REF_WL_PHASE_END;
    }
    return answer < 0 ? -1 : 0;
}

/* Take one burst of the coarse scan */
static int scan_burst(struct wl_rank *rank, int id, const int *position, const int *level)
{
    int y;
    int mismatch = 0;
    int expected = scan_position(rank, rank->scan_j);

    for (y = 0; y < PGW_REF_WL_BYTES; y++) {
        if (!rank->scanning[y])
            continue;
        if (position[y] != expected)
            mismatch = 1;
        rank->scan_highs[y] += level[y] ? 1 : 0;
    }
    if (mismatch)
        rank->mismatches++;
    rank->scan_burst++;
    if (rank->scan_burst < rank->trials)
        return mismatch ? -1 : 0;

    /* Close the probe: a byte with T high samples stops */
    for (y = 0; y < PGW_REF_WL_BYTES; y++) {
        if (rank->scanning[y] && rank->scan_highs[y] >= rank->thresh) {
            rank->scanning[y] = 0;
            rank->scan_stop[y] = rank->scan_j;
        }
        rank->scan_highs[y] = 0;
    }
    rank->scan_burst = 0;
    for (y = 0; y < PGW_REF_WL_BYTES; y++) {
        if (rank->scan_stop[y] == 0) {
            rank->state = PGW_REF_WL_FAILED;
            rank->error = PGW_REF_WL_ERR_NO_PASS;
            rank->phase = PGW_REF_WL_PHASE_END;
            return mismatch ? -1 : 1;
        }
    }
    if (rank->scanning[0] || rank->scanning[1]) {
        if (rank->scan_j == SCAN_LAST) {
            rank->state = PGW_REF_WL_FAILED;
            rank->error = PGW_REF_WL_ERR_NO_PASS;
            rank->phase = PGW_REF_WL_PHASE_END;
            return mismatch ? -1 : 1;
        }
        rank->scan_j++;
        return mismatch ? -1 : 0;
    }

    /* Hold each byte's coarse field two quarters below its stop */
    for (y = 0; y < PGW_REF_WL_BYTES; y++)
        rank->coarse_field[y] = rank->scan_stop[y] == 1 ? 0 : (rank->scan_stop[y] - 2) >> 2;
    rank->phase = PGW_REF_WL_PHASE_FINE;
    first_search(rank, id);
    return mismatch ? -1 : rank->phase == PGW_REF_WL_PHASE_END;
}

int pgw_ref_wl_burst(int id, int position0, int level0, int position1, int level1)
{
    struct wl_rank *rank = get_rank(id);
    int position[PGW_REF_WL_BYTES];
    int level[PGW_REF_WL_BYTES];
    int y;
    int mismatch = 0;

    if (!rank || rank->step != PGW_REF_WL_STEP_GATE)
        return -1;
    if (rank->state != PGW_REF_WL_RUNNING) {
        rank->mismatches++;
        return -1;
    }
    position[0] = position0;
    position[1] = position1;
    level[0] = level0;
    level[1] = level1;
    if (rank->phase == PGW_REF_WL_PHASE_SCAN)
        return scan_burst(rank, id, position, level);

    /* Fine search of the bytes whose lane has not ended, the count being the low samples */
    for (y = 0; y < PGW_REF_WL_BYTES; y++) {
        int eid = edge_id(id, y);
        int fine = position[y] - rank->coarse_field[y] * rank->period;

        if (!lane_searching(rank, y) || lane_ended(id, y))
            continue;
        if (pgw_ref_edge_trial(eid, fine, level[y] != 0) < 0)
            mismatch = 1;
    }
    if (mismatch)
        rank->mismatches++;
    if (search_ended(rank, id)) {
        end_search(rank, id);
        return mismatch ? -1 : rank->phase == PGW_REF_WL_PHASE_END;
    }
    return mismatch ? -1 : 0;
}

int pgw_ref_wl_state(int id)
{
    struct wl_rank *rank = get_rank(id);

    return rank ? rank->state : -1;
}

int pgw_ref_wl_phase(int id)
{
    struct wl_rank *rank = get_rank(id);

    return rank ? rank->phase : -1;
}

int pgw_ref_wl_error(int id)
{
    struct wl_rank *rank = get_rank(id);

    return rank ? rank->error : -1;
}

int pgw_ref_wl_mismatches(int id)
{
    struct wl_rank *rank = get_rank(id);

    return rank ? rank->mismatches : -1;
}

int pgw_ref_wl_result(int id, int what, int byte)
{
    struct wl_rank *rank = get_rank(id);

    if (!rank || !valid_byte(byte))
        return -1;
    switch (what) {
    case PGW_REF_WL_RES_SCAN:
        return rank->scan_stop[byte];
    case PGW_REF_WL_RES_PROBES:
        return pgw_ref_edge_result(edge_id(id, byte), PGW_REF_EDGE_PROBES);
    default:
        break;
    }
    if (rank->phase != PGW_REF_WL_PHASE_END)
        return -1;
    switch (what) {
    case PGW_REF_WL_RES_EDGE:
        return rank->edge[byte];
    case PGW_REF_WL_RES_LEFT:
        return rank->left[byte];
    case PGW_REF_WL_RES_STATUS:
        return rank->status[byte];
    default:
        break;
    }
    if (rank->state != PGW_REF_WL_PASSED)
        return -1;
    switch (what) {
    case PGW_REF_WL_RES_WDQS:
        return rank->step == PGW_REF_WL_STEP_WRLEV ? rank->wdqs[byte] : -1;
    case PGW_REF_WL_RES_GATE:
        return rank->step == PGW_REF_WL_STEP_GATE ? rank->gate[byte] : -1;
    case PGW_REF_WL_RES_COARSE:
        return rank->step == PGW_REF_WL_STEP_GATE ? rank->gate_coarse[byte] : -1;
    case PGW_REF_WL_RES_SAMPLER:
        return rank->step == PGW_REF_WL_STEP_GATE ? rank->sampler[byte] : -1;
    default:
        return -1;
    }
}
