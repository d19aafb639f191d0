/* Pungwe-CBT reference model, two-dimensional command bus training */

#include "pgw_ref.h"

#include <string.h>

#define CA_BITS 6
#define CODE_BITS 7
#define ROWS 64
#define MAX_TRIALS 16
#define COLUMN_ZERO 64

/* Edge search instances of one rank: lanes 0 to 5, then CS, then composite */
#define LANE_CS 6
#define LANE_COMPOSITE 7
#define LANES_PER_RANK 8
#define EDGE_ID_BASE 256
#define PAT_ID_BASE 256

/* Masks of a CS pulse whose pattern would equal the feedback lanes */
#define MASK_FIRST 0x15
#define MASK_SECOND 0x2A

struct cbt_rank {
    int used;
    int cfg[PGW_REF_CBT_CFG_ITEMS];

    /* Sampled configuration */
    int trials;
    int thresh;
    int coarse;
    int hyst;
    int bound;
    int pat_mode;
    int pat_seed;
    int row_first;
    int row_last;
    int seed;
    int cs_pattern;
    int vref_start;
    int vref_step;

    /* Progress */
    int phase;
    int reached;
    int error;
    int codes[CODE_BITS];
    int vref;
    int pulse_in_phase;
    int trial_in_probe;
    int probes;
    int active;
    int patterns[MAX_TRIALS];
    int reference;
    int seen;
    int pulses;
    int mismatches;
    int unscored;
    int captured;
    int written[CODE_BITS];
    int primed;
    int ways_back;
    int lanes;
    int mask_second;
    int masks_first;
    int masks_second;
    int probe_code[MAX_TRIALS][LANES_PER_RANK];
    int probe_pass[MAX_TRIALS][LANES_PER_RANK];

    /* Sweep */
    int row;
    int row_clipped;
    int seed_column;
    int nonempty_rows;
    int row_store[ROWS];

    /* Results */
    int cs_left;
    int cs_right;
    int cs_centre;
    int cs_status;
    int deskew[CA_BITS];
    int eye_row;
    int eye_col;
    int eye_max;
    int eye_no_eye;
    int final_codes[CA_BITS];
    int final_left[CA_BITS];
    int final_right[CA_BITS];
    int final_status[CA_BITS];
    int edge_left;
    int edge_right;
    int edge_centre;
    int edge_status;
};

static struct cbt_rank cbt_ranks[PGW_REF_CBT_INSTANCES];

static int cbt_valid(int id) { return id >= 0 && id < PGW_REF_CBT_INSTANCES; }

static int edge_id(int id, int lane) { return EDGE_ID_BASE + id * LANES_PER_RANK + lane; }

static int clip_code(int code, int *clipped)
{
    if (code < 0) {
        *clipped = 1;
        return 0;
    }
    if (code > PGW_REF_TAP_MAX) {
        *clipped = 1;
        return PGW_REF_TAP_MAX;
    }
    return code;
}

static int row_code(const struct cbt_rank *rank, int row)
{
    return (rank->vref_start + row * rank->vref_step) & 0x7F;
}

static int lane_ended(int id, int lane)
{
    return pgw_ref_edge_result(edge_id(id, lane), PGW_REF_EDGE_STATUS) >= 0;
}

/* Remember lane 0 of a search that ended, as CH_EDGE shows it */
static void note_edge(struct cbt_rank *rank, int id, int lane)
{
    int eid = edge_id(id, lane);

    rank->edge_left = pgw_ref_edge_result(eid, PGW_REF_EDGE_LEFT);
    rank->edge_right = pgw_ref_edge_result(eid, PGW_REF_EDGE_RIGHT);
    rank->edge_centre = pgw_ref_edge_result(eid, PGW_REF_EDGE_CENTRE);
    rank->edge_status = pgw_ref_edge_result(eid, PGW_REF_EDGE_STATUS);
}

/* Remember the furthest phase that a run reached */
static void note_reached(struct cbt_rank *rank)
{
    int phase = rank->phase;

    if (phase == PGW_REF_CBT_PHASE_CS_RECENTER)
        phase = PGW_REF_CBT_PHASE_RECENTER;
    if (phase < PGW_REF_CBT_PHASE_FAILED && phase > rank->reached)
        rank->reached = phase;
}

static void fail_run(struct cbt_rank *rank, int error)
{
    note_reached(rank);
    rank->error = error;
    rank->phase = PGW_REF_CBT_PHASE_FAILED;
}

/* Start the edge search of the lanes in a mask */
static void start_lanes(struct cbt_rank *rank, int id, int mask, const int *seeds)
{
    int lane;

    rank->active = 0;
    for (lane = 0; lane < LANES_PER_RANK; lane++) {
        if (!((mask >> lane) & 1))
            continue;
        pgw_ref_edge_init(edge_id(id, lane), seeds[lane], rank->coarse, rank->hyst, rank->thresh,
                          rank->bound, rank->trials);
        rank->active |= 1 << lane;
    }
    rank->probes = 0;
    rank->trial_in_probe = 0;
}

/* Drop the lanes that ended and report whether any is still searching */
static int refresh_active(struct cbt_rank *rank, int id)
{
    int lane;

    for (lane = 0; lane < LANES_PER_RANK; lane++)
        if (((rank->active >> lane) & 1) && lane_ended(id, lane))
            rank->active &= ~(1 << lane);
    return rank->active != 0;
}

/* Load the patterns of one probe from a fresh pattern run, every odd trial inverted */
static void load_patterns(struct cbt_rank *rank, int id)
{
    int t;
    int pid = PAT_ID_BASE + id;

    pgw_ref_pat_init(pid, rank->pat_mode, rank->pat_seed, CA_BITS, 1);
    for (t = 0; t < rank->trials; t++)
        rank->patterns[t] = (pgw_ref_pat_next_ca(pid) ^ ((t & 1) ? 0x3F : 0)) & 0x3F;
}

/* Set the codes of the next probe of the running phase */
static void open_probe(struct cbt_rank *rank, int id)
{
    int lane;
    int column;
    int clipped;

    rank->trial_in_probe = 0;
    switch (rank->phase) {
    case PGW_REF_CBT_PHASE_CS:
        rank->codes[LANE_CS] = pgw_ref_edge_expected(edge_id(id, 0));
        break;
    case PGW_REF_CBT_PHASE_CS_RECENTER:
        rank->codes[LANE_CS] = pgw_ref_edge_expected(edge_id(id, LANE_CS));
        break;
    case PGW_REF_CBT_PHASE_DESKEW:
    case PGW_REF_CBT_PHASE_RECENTER:
        for (lane = 0; lane < CA_BITS; lane++)
            if ((rank->active >> lane) & 1)
                rank->codes[lane] = pgw_ref_edge_expected(edge_id(id, lane));
        load_patterns(rank, id);
        break;
    case PGW_REF_CBT_PHASE_SWEEP:
        column = pgw_ref_edge_expected(edge_id(id, 0));
        clipped = 0;
        for (lane = 0; lane < CA_BITS; lane++)
            rank->codes[lane] = clip_code(rank->deskew[lane] + column - COLUMN_ZERO, &clipped);
        rank->row_clipped |= clipped;
        load_patterns(rank, id);
        break;
    default:
        break;
    }
}

/* Start one sweep row, or the eye job after the last */
static void start_row(struct cbt_rank *rank, int id);
static void advance(struct cbt_rank *rank, int id);

static void finish_sweep(struct cbt_rank *rank)
{
    if (rank->nonempty_rows == 0) {
        fail_run(rank, PGW_REF_CBT_ERR_NO_PASS);
        return;
    }

    /* Wait for the eye job, which the caller runs on the row store */
    rank->phase = PGW_REF_CBT_PHASE_EYE;
}

int pgw_ref_cbt_eye(int id, int row, int col, int max, int no_eye)
{
    struct cbt_rank *rank;
    int seeds[LANES_PER_RANK] = {0};
    int clipped = 0;
    int lane;

    if (!cbt_valid(id) || !cbt_ranks[id].used || cbt_ranks[id].phase != PGW_REF_CBT_PHASE_EYE)
        return -1;
    rank = &cbt_ranks[id];
    rank->eye_row = row & 0x3F;
    rank->eye_col = col & 0x7F;
    rank->eye_max = max & 0xF;
    rank->eye_no_eye = no_eye & 1;
    if (rank->eye_no_eye) {
        fail_run(rank, PGW_REF_CBT_ERR_NO_EYE);
        return 0;
    }

    /* Re-centre every CA bit at the chosen row */
    for (lane = 0; lane < CA_BITS; lane++)
        seeds[lane] = clip_code(rank->deskew[lane] + rank->eye_col - COLUMN_ZERO, &clipped);
    rank->phase = PGW_REF_CBT_PHASE_RECENTER;
    rank->vref = row_code(rank, rank->eye_row);
    rank->pulse_in_phase = 0;
    start_lanes(rank, id, (1 << CA_BITS) - 1, seeds);
    advance(rank, id);
    return 0;
}

static void close_row(struct cbt_rank *rank, int id)
{
    int eid = edge_id(id, 0);
    int status = pgw_ref_edge_result(eid, PGW_REF_EDGE_STATUS);
    int empty = (status & (PGW_REF_EST_NO_PASS | PGW_REF_EST_BOUND)) != 0;
    int clip = rank->row_clipped || (status & (PGW_REF_EST_CLIP_LO | PGW_REF_EST_CLIP_HI)) != 0;
    int entry;

    entry = (pgw_ref_edge_result(eid, PGW_REF_EDGE_LEFT) & 0x7F) |
            ((pgw_ref_edge_result(eid, PGW_REF_EDGE_RIGHT) & 0x7F) << 7) | (clip << 14) |
            (empty << 15);
    rank->row_store[rank->row] = entry;
    note_edge(rank, id, 0);
    if (!empty) {
        rank->nonempty_rows++;
        rank->seed_column = pgw_ref_edge_result(eid, PGW_REF_EDGE_CENTRE);
    }
    rank->row++;
    start_row(rank, id);
}

static void start_row(struct cbt_rank *rank, int id)
{
    int seeds[LANES_PER_RANK] = {0};

    if (rank->row > rank->row_last) {
        finish_sweep(rank);
        return;
    }
    rank->phase = PGW_REF_CBT_PHASE_SWEEP;
    rank->vref = row_code(rank, rank->row);
    rank->row_clipped = 0;
    rank->pulse_in_phase = 0;
    seeds[0] = rank->seed_column;
    start_lanes(rank, id, 1, seeds);
}

/* Collect a lockstep search of the six CA lanes, failing on no pass or bound */
static int collect_ca(struct cbt_rank *rank, int id, int *centres)
{
    int lane;
    int status;
    int any_no_pass = 0;
    int any_bound = 0;

    for (lane = 0; lane < CA_BITS; lane++) {
        status = pgw_ref_edge_result(edge_id(id, lane), PGW_REF_EDGE_STATUS);
        any_no_pass |= (status & PGW_REF_EST_NO_PASS) != 0;
        any_bound |= (status & PGW_REF_EST_BOUND) != 0;
        centres[lane] = pgw_ref_edge_result(edge_id(id, lane), PGW_REF_EDGE_CENTRE);
    }
    note_edge(rank, id, 0);
    if (any_no_pass) {
        fail_run(rank, PGW_REF_CBT_ERR_NO_PASS);
        return 0;
    }
    if (any_bound) {
        fail_run(rank, PGW_REF_CBT_ERR_BOUND);
        return 0;
    }
    return 1;
}

/* Move on while the running search has ended, then open the next probe */
static void advance(struct cbt_rank *rank, int id)
{
    int seeds[LANES_PER_RANK] = {0};
    int lane;

    for (;;) {
        note_reached(rank);
        if (rank->phase == PGW_REF_CBT_PHASE_DONE || rank->phase == PGW_REF_CBT_PHASE_FAILED)
            return;
        if (refresh_active(rank, id)) {
            open_probe(rank, id);
            return;
        }
        switch (rank->phase) {
        case PGW_REF_CBT_PHASE_CS:
            rank->cs_left = pgw_ref_edge_result(edge_id(id, 0), PGW_REF_EDGE_LEFT);
            rank->cs_right = pgw_ref_edge_result(edge_id(id, 0), PGW_REF_EDGE_RIGHT);
            rank->cs_centre = pgw_ref_edge_result(edge_id(id, 0), PGW_REF_EDGE_CENTRE);
            rank->cs_status = pgw_ref_edge_result(edge_id(id, 0), PGW_REF_EDGE_STATUS);
            note_edge(rank, id, 0);
            if (rank->cs_status & PGW_REF_EST_NO_PASS) {
                fail_run(rank, PGW_REF_CBT_ERR_NO_PASS);
                return;
            }
            if (rank->cs_status & PGW_REF_EST_BOUND) {
                fail_run(rank, PGW_REF_CBT_ERR_BOUND);
                return;
            }
            rank->codes[LANE_CS] = rank->cs_centre;
            rank->written[LANE_CS] = rank->cs_centre;
            rank->phase = PGW_REF_CBT_PHASE_DESKEW;
            rank->pulse_in_phase = 0;
            for (lane = 0; lane < CA_BITS; lane++)
                seeds[lane] = rank->seed;
            start_lanes(rank, id, (1 << CA_BITS) - 1, seeds);
            break;
        case PGW_REF_CBT_PHASE_DESKEW:
            if (!collect_ca(rank, id, rank->deskew))
                return;
            memset(rank->row_store, 0, sizeof(rank->row_store));
            for (lane = 0; lane < ROWS; lane++)
                rank->row_store[lane] = 0x8000;
            rank->row = rank->row_first;
            rank->seed_column = COLUMN_ZERO;
            rank->nonempty_rows = 0;
            start_row(rank, id);
            break;
        case PGW_REF_CBT_PHASE_SWEEP:
            close_row(rank, id);
            break;
        case PGW_REF_CBT_PHASE_RECENTER:
            if (!collect_ca(rank, id, rank->final_codes))
                return;
            for (lane = 0; lane < CA_BITS; lane++) {
                int eid = edge_id(id, lane);

                rank->final_left[lane] = pgw_ref_edge_result(eid, PGW_REF_EDGE_LEFT);
                rank->final_right[lane] = pgw_ref_edge_result(eid, PGW_REF_EDGE_RIGHT);
                rank->final_status[lane] = pgw_ref_edge_result(eid, PGW_REF_EDGE_STATUS);
                rank->codes[lane] = rank->final_codes[lane];
                rank->written[lane] = rank->final_codes[lane];
            }

            /* Centre CS again at the chosen row, after a priming pulse */
            rank->phase = PGW_REF_CBT_PHASE_CS_RECENTER;
            rank->primed = 0;
            rank->active = 0;
            rank->pulse_in_phase = 0;
            rank->trial_in_probe = 0;
            return;
        case PGW_REF_CBT_PHASE_CS_RECENTER:
            if (!rank->primed)
                return;
            rank->cs_left = pgw_ref_edge_result(edge_id(id, LANE_CS), PGW_REF_EDGE_LEFT);
            rank->cs_right = pgw_ref_edge_result(edge_id(id, LANE_CS), PGW_REF_EDGE_RIGHT);
            rank->cs_centre = pgw_ref_edge_result(edge_id(id, LANE_CS), PGW_REF_EDGE_CENTRE);
            rank->cs_status = pgw_ref_edge_result(edge_id(id, LANE_CS), PGW_REF_EDGE_STATUS);
            note_edge(rank, id, LANE_CS);
            if (rank->cs_status & PGW_REF_EST_NO_PASS) {
                fail_run(rank, PGW_REF_CBT_ERR_NO_PASS);
                return;
            }
            if (rank->cs_status & PGW_REF_EST_BOUND) {
                fail_run(rank, PGW_REF_CBT_ERR_BOUND);
                return;
            }
            rank->codes[LANE_CS] = rank->cs_centre;
            rank->written[LANE_CS] = rank->cs_centre;
            rank->phase = PGW_REF_CBT_PHASE_DONE;
            note_reached(rank);
            return;
        default:
            return;
        }
    }
}

int pgw_ref_cbt_config(int id, int item, int value)
{
    if (!cbt_valid(id) || item < 0 || item >= PGW_REF_CBT_CFG_ITEMS)
        return -1;
    cbt_ranks[id].cfg[item] = value;
    return 0;
}

int pgw_ref_cbt_start(int id)
{
    struct cbt_rank *rank;
    int cfg[PGW_REF_CBT_CFG_ITEMS];
    int lane;

    if (!cbt_valid(id))
        return -1;
    rank = &cbt_ranks[id];
    memcpy(cfg, rank->cfg, sizeof(cfg));
    memset(rank, 0, sizeof(*rank));
    memcpy(rank->cfg, cfg, sizeof(cfg));
    rank->used = 1;

    /* Sample the configuration as the step does */
    rank->trials = cfg[PGW_REF_CBT_CFG_TRIAL] & 0xF;
    rank->thresh = (cfg[PGW_REF_CBT_CFG_TRIAL] >> 4) & 0xF;
    rank->coarse = (cfg[PGW_REF_CBT_CFG_TRIAL] >> 8) & 0xF;
    rank->hyst = (cfg[PGW_REF_CBT_CFG_TRIAL] >> 12) & 0x7;
    rank->bound = (cfg[PGW_REF_CBT_CFG_TRIAL] >> 16) & 0xFF;
    rank->pat_mode = cfg[PGW_REF_CBT_CFG_PAT] & 0x3;
    rank->pat_seed = (cfg[PGW_REF_CBT_CFG_PAT] >> 8) & 0x7FFFFF;
    rank->row_first = cfg[PGW_REF_CBT_CFG_CBT] & 0x3F;
    rank->row_last = (cfg[PGW_REF_CBT_CFG_CBT] >> 8) & 0x3F;
    rank->seed = (cfg[PGW_REF_CBT_CFG_CBT] >> 16) & 0x7F;
    rank->cs_pattern = (cfg[PGW_REF_CBT_CFG_CBT] >> 24) & 0x3F;
    rank->vref_start = cfg[PGW_REF_CBT_CFG_VREF_MAP] & 0x7F;
    rank->vref_step = (cfg[PGW_REF_CBT_CFG_VREF_MAP] >> 8) & 0x3;
    if (rank->trials == 0)
        rank->trials = 1;

    /* Enter at the step-start codes and the saved VREF(CA) */
    for (lane = 0; lane < CA_BITS; lane++)
        rank->codes[lane] = cfg[PGW_REF_CBT_CFG_START_CA0 + lane] & 0x7F;
    rank->codes[LANE_CS] = cfg[PGW_REF_CBT_CFG_START_CS] & 0x7F;
    memcpy(rank->written, rank->codes, sizeof(rank->written));
    rank->vref = cfg[PGW_REF_CBT_CFG_ENTRY_VREF] & 0x7F;
    rank->phase = PGW_REF_CBT_PHASE_PRIME;
    return 0;
}

/* Set the lanes' value before the next pulse */
int pgw_ref_cbt_lanes(int id, int value)
{
    if (!cbt_valid(id) || !cbt_ranks[id].used)
        return -1;
    cbt_ranks[id].lanes = value & 0x3F;
    return 0;
}

/* Tell whether the next pulse is a priming or an unscored pulse */
static int resetting_pulse(const struct cbt_rank *rank)
{
    return rank->unscored || rank->phase == PGW_REF_CBT_PHASE_PRIME ||
           (rank->phase == PGW_REF_CBT_PHASE_CS_RECENTER && !rank->primed);
}

/* Pattern of the next pulse by the rules that come before the mask */
static int chosen_pattern(const struct cbt_rank *rank)
{
    if (resetting_pulse(rank))
        return ~rank->cs_pattern & 0x3F;
    switch (rank->phase) {
    case PGW_REF_CBT_PHASE_CS:
    case PGW_REF_CBT_PHASE_CS_RECENTER:
        return ~rank->captured & 0x3F;
    case PGW_REF_CBT_PHASE_DESKEW:
    case PGW_REF_CBT_PHASE_SWEEP:
    case PGW_REF_CBT_PHASE_RECENTER:
        return rank->patterns[rank->trial_in_probe];
    default:
        return -1;
    }
}

/* Tell whether the next pulse is a CS pulse, which never carries the lanes' value */
static int cs_pulse(const struct cbt_rank *rank)
{
    return resetting_pulse(rank) || rank->phase == PGW_REF_CBT_PHASE_CS ||
           rank->phase == PGW_REF_CBT_PHASE_CS_RECENTER;
}

/* Mask that the next pulse carries, or 0 */
static int pulse_mask(const struct cbt_rank *rank)
{
    if (!cs_pulse(rank) || chosen_pattern(rank) != rank->lanes)
        return 0;
    if (resetting_pulse(rank))
        return MASK_FIRST;
    return rank->mask_second ? MASK_SECOND : MASK_FIRST;
}

/* Pattern the next pulse must carry */
static int expected_pattern(const struct cbt_rank *rank)
{
    int pattern = chosen_pattern(rank);

    if (pattern < 0)
        return -1;
    return pattern ^ pulse_mask(rank);
}

int pgw_ref_cbt_expect(int id, int what)
{
    const struct cbt_rank *rank;

    if (!cbt_valid(id) || !cbt_ranks[id].used)
        return -1;
    rank = &cbt_ranks[id];
    if (what >= 0 && what < CODE_BITS)
        return rank->unscored ? rank->written[what] : rank->codes[what];
    switch (what) {
    case PGW_REF_CBT_EXP_PATTERN:
        return expected_pattern(rank);
    case PGW_REF_CBT_EXP_VREF:
        return rank->vref;
    case PGW_REF_CBT_EXP_PHASE:
        return rank->phase;
    case PGW_REF_CBT_EXP_ROW:
        return rank->phase == PGW_REF_CBT_PHASE_SWEEP ? rank->row : -1;
    case PGW_REF_CBT_EXP_PROBE:
        return rank->probes;
    case PGW_REF_CBT_EXP_TRIAL:
        return rank->trial_in_probe;
    case PGW_REF_CBT_EXP_ERROR:
        return rank->error;
    case PGW_REF_CBT_EXP_PULSES:
        return rank->pulses;
    case PGW_REF_CBT_EXP_MISMATCHES:
        return rank->mismatches;
    case PGW_REF_CBT_EXP_LANES:
        return rank->lanes;
    case PGW_REF_CBT_EXP_MASK:
        return pulse_mask(rank);
    case PGW_REF_CBT_EXP_MASKS_FIRST:
        return rank->masks_first;
    case PGW_REF_CBT_EXP_MASKS_SECOND:
        return rank->masks_second;
    case PGW_REF_CBT_EXP_KIND:
        if (rank->unscored)
            return PGW_REF_CBT_KIND_UNSCORED;
        if (resetting_pulse(rank))
            return PGW_REF_CBT_KIND_PRIMING;
        return cs_pulse(rank) ? PGW_REF_CBT_KIND_SCORED : PGW_REF_CBT_KIND_CA;
    default:
        return -1;
    }
}

int pgw_ref_cbt_pulse(int id, long long codes, int pattern, int vref, int feedback)
{
    struct cbt_rank *rank;
    int result = 0;
    int lane;
    int seen;
    int expected;
    int mask;
    int pass;

    if (!cbt_valid(id) || !cbt_ranks[id].used)
        return -1;
    rank = &cbt_ranks[id];
    pattern &= 0x3F;
    feedback &= 0x3F;
    rank->pulses++;
    if (rank->phase == PGW_REF_CBT_PHASE_DONE || rank->phase == PGW_REF_CBT_PHASE_FAILED ||
        rank->phase == PGW_REF_CBT_PHASE_EYE) {
        rank->mismatches++;
        return PGW_REF_CBT_MISS_EXTRA;
    }

    /* Compare the codes, the pattern and the VREF(CA) in effect */
    for (lane = 0; lane < CA_BITS; lane++) {
        seen = (int)((codes >> (7 * lane)) & 0x7F);
        if (seen != pgw_ref_cbt_expect(id, lane))
            result |= PGW_REF_CBT_MISS_CA;
    }
    if ((int)((codes >> (7 * LANE_CS)) & 0x7F) != pgw_ref_cbt_expect(id, LANE_CS))
        result |= PGW_REF_CBT_MISS_CS;
    expected = expected_pattern(rank);
    mask = pulse_mask(rank);
    if (pattern != expected)
        result |= PGW_REF_CBT_MISS_PATTERN;
    if (vref >= 0 && vref != rank->vref)
        result |= PGW_REF_CBT_MISS_VREF;
    if (result)
        rank->mismatches++;

    /* Alternate the masks of scored pulses, starting again after every priming or unscored pulse */
    if (mask == MASK_FIRST)
        rank->masks_first++;
    if (mask == MASK_SECOND)
        rank->masks_second++;
    if (resetting_pulse(rank))
        rank->mask_second = 0;
    else if (mask)
        rank->mask_second = !rank->mask_second;
    rank->lanes = feedback;

    /* Set the feedback lanes with the unscored pulse of a way back */
    if (rank->unscored) {
        rank->unscored = 0;
        rank->reference = feedback;
        rank->captured = expected;
        rank->seen = 0;
        return result;
    }

    /* Take the priming pulse of the CS re-centering as its first reference */
    if (rank->phase == PGW_REF_CBT_PHASE_CS_RECENTER && !rank->primed) {
        int seeds[LANES_PER_RANK] = {0};

        rank->reference = feedback;
        rank->captured = expected;
        rank->seen = 0;
        rank->primed = 1;
        rank->pulse_in_phase = 1;
        seeds[LANE_CS] = rank->codes[LANE_CS];
        start_lanes(rank, id, 1 << LANE_CS, seeds);
        advance(rank, id);
        return result;
    }

    /* Take the priming pulse's feedback as the first reference */
    if (rank->phase == PGW_REF_CBT_PHASE_PRIME) {
        int seeds[LANES_PER_RANK] = {0};

        rank->reference = feedback;
        rank->captured = expected;
        rank->seen = 0;
        rank->phase = PGW_REF_CBT_PHASE_CS;
        rank->pulse_in_phase = 1;
        seeds[0] = rank->seed;
        start_lanes(rank, id, 1, seeds);
        advance(rank, id);
        return result | PGW_REF_CBT_EVENT_PHASE;
    }

    /* Judge the trial of every searching lane with the model's own codes, kept until the probe
       closes so that a probe cut by a leave can be sent again */
    for (lane = 0; lane < LANES_PER_RANK; lane++) {
        if (!((rank->active >> lane) & 1))
            continue;
        switch (rank->phase) {
        case PGW_REF_CBT_PHASE_CS:
        case PGW_REF_CBT_PHASE_CS_RECENTER:
            pass = feedback != rank->reference;
            rank->probe_code[rank->trial_in_probe][lane] = rank->codes[LANE_CS];
            break;
        case PGW_REF_CBT_PHASE_SWEEP:
            pass = feedback == expected;
            rank->probe_code[rank->trial_in_probe][lane] = pgw_ref_edge_expected(edge_id(id, lane));
            break;
        default:
            pass = ((feedback ^ expected) >> lane & 1) == 0;
            rank->probe_code[rank->trial_in_probe][lane] = rank->codes[lane];
            break;
        }
        rank->probe_pass[rank->trial_in_probe][lane] = pass;
    }
    /* Until the lanes first change after a priming or unscored pulse, take every pulse as
       captured, so that the pulses alternate and one of them changes the lanes */
    if (rank->phase == PGW_REF_CBT_PHASE_CS || rank->phase == PGW_REF_CBT_PHASE_CS_RECENTER) {
        if (feedback != rank->reference) {
            rank->captured = expected;
            rank->seen = 1;
        } else if (!rank->seen) {
            rank->captured = expected;
        }
        rank->reference = feedback;
    }
    memcpy(rank->written, rank->codes, sizeof(rank->written));
    rank->pulse_in_phase++;
    rank->trial_in_probe++;

    /* Close the probe after N trials */
    if (rank->trial_in_probe >= rank->trials) {
        int phase = rank->phase;
        int row = rank->row;
        int t;

        for (t = 0; t < rank->trials; t++)
            for (lane = 0; lane < LANES_PER_RANK; lane++)
                if ((rank->active >> lane) & 1)
                    pgw_ref_edge_trial(edge_id(id, lane), rank->probe_code[t][lane],
                                       rank->probe_pass[t][lane]);
        rank->probes++;
        result |= PGW_REF_CBT_EVENT_PROBE;
        advance(rank, id);
        if (rank->phase != phase || rank->row != row)
            result |= PGW_REF_CBT_EVENT_PHASE;
    }
    return result;
}

int pgw_ref_cbt_way_back(int id)
{
    struct cbt_rank *rank;

    if (!cbt_valid(id) || !cbt_ranks[id].used)
        return -1;
    rank = &cbt_ranks[id];
    if (rank->phase == PGW_REF_CBT_PHASE_DONE || rank->phase == PGW_REF_CBT_PHASE_FAILED)
        return -1;

    /* A leave never cuts a probe, so the waiting probe runs whole after the unscored pulse */
    if (rank->trial_in_probe != 0)
        return -1;
    rank->unscored = 1;
    rank->ways_back++;
    return 0;
}

int pgw_ref_cbt_result(int id, int what, int index)
{
    const struct cbt_rank *rank;

    if (!cbt_valid(id) || !cbt_ranks[id].used)
        return -1;
    rank = &cbt_ranks[id];
    if (index < 0 || index >= ROWS)
        return -1;
    switch (what) {
    case PGW_REF_CBT_RES_DESKEW:
        return index < CA_BITS ? rank->deskew[index] : -1;
    case PGW_REF_CBT_RES_ROW_ENTRY:
        return rank->row_store[index];
    case PGW_REF_CBT_RES_EYE_ROW:
        return rank->eye_row;
    case PGW_REF_CBT_RES_EYE_COL:
        return rank->eye_col;
    case PGW_REF_CBT_RES_EYE_MAX:
        return rank->eye_max;
    case PGW_REF_CBT_RES_NO_EYE:
        return rank->eye_no_eye;
    case PGW_REF_CBT_RES_VREF_CODE:
        return row_code(rank, rank->eye_row);
    case PGW_REF_CBT_RES_FINAL:
        if (index < CA_BITS)
            return rank->final_codes[index];
        return index == LANE_CS ? rank->cs_centre : -1;
    case PGW_REF_CBT_RES_SLOT:
        return pgw_ref_cbt_slot(id, index);
    case PGW_REF_CBT_RES_CH_EDGE:
        return (rank->edge_left & 0x7F) | ((rank->edge_right & 0x7F) << 8) |
               ((rank->edge_centre & 0x7F) << 16) | ((rank->edge_status & 0xF) << 24);
    case PGW_REF_CBT_RES_NONEMPTY:
        return rank->nonempty_rows;
    case PGW_REF_CBT_RES_REACHED:
        return rank->reached;
    case PGW_REF_CBT_RES_ROWS_DONE:
        return rank->reached >= PGW_REF_CBT_PHASE_SWEEP ? rank->row - rank->row_first : 0;
    default:
        return -1;
    }
}

/* Edge slot of one lane: left, clipped low, right, clipped high */
static int edge_slot(int left, int right, int status)
{
    return (left & 0x7F) | (((status & PGW_REF_EST_CLIP_LO) != 0) << 7) | ((right & 0x7F) << 8) |
           (((status & PGW_REF_EST_CLIP_HI) != 0) << 15);
}

int pgw_ref_cbt_slot(int id, int slot)
{
    const struct cbt_rank *rank;

    if (!cbt_valid(id) || !cbt_ranks[id].used || cbt_ranks[id].phase != PGW_REF_CBT_PHASE_DONE)
        return -1;
    rank = &cbt_ranks[id];
    if (slot >= 0 && slot < CA_BITS)
        return rank->final_codes[slot];
    if (slot == PGW_REF_CBT_SLOT_CS)
        return rank->cs_centre;
    if (slot == PGW_REF_CBT_SLOT_VREF_CA)
        return row_code(rank, rank->eye_row);
    if (slot == PGW_REF_CBT_SLOT_POINT)
        return (rank->eye_row & 0x3F) | ((rank->eye_col & 0x7F) << 8);
    if (slot == PGW_REF_CBT_SLOT_EYE)
        return (rank->eye_max & 0xF) | ((rank->eye_no_eye & 1) << 4) |
               ((rank->nonempty_rows & 0x7F) << 8);
    if (slot >= PGW_REF_CBT_SLOT_EDGES && slot < PGW_REF_CBT_SLOT_EDGES + CA_BITS) {
        int lane = slot - PGW_REF_CBT_SLOT_EDGES;

        return edge_slot(rank->final_left[lane], rank->final_right[lane], rank->final_status[lane]);
    }
    if (slot == PGW_REF_CBT_SLOT_CS_EDGES)
        return edge_slot(rank->cs_left, rank->cs_right, rank->cs_status);
    return -1;
}
