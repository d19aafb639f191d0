/* Pungwe-CBT reference model, DQ training steps 4 to 7 */

#include "pgw_ref_dq.h"

#include <string.h>

#include "pgw_ref.h"
#include "pgw_ref_eye.h"

#define LANES PGW_REF_DQ_LANES
#define ROWS PGW_REF_DQ_ROWS
#define ALL_LANES ((1 << LANES) - 1)
#define COLUMN_ZERO 64
#define EDGE_ID_BASE 512
#define EYE_ID_BASE 32
#define EYE_REGS 5

struct dq_rank {
    int used;
    int cfg[PGW_REF_DQ_CFG_ITEMS];

    /* Sampled configuration */
    int run;
    int kind;
    int trials;
    int thresh;
    int coarse;
    int hyst;
    int bound;
    int row_first;
    int row_last;
    int seed;
    int map;
    int entry_vref;
    int start[LANES];

    /* Progress */
    int phase;
    int error;
    int codes[LANES];
    int staged[LANES];
    int vref;
    int active;
    int probes;
    int trial_in_probe;
    int trials_fed;
    int mismatches;

    /* Sweep */
    int row;
    int row_clipped;
    int seed_column;
    int nonempty_rows;
    int row_store[ROWS];

    /* Results */
    int deskew[LANES];
    int left[LANES];
    int right[LANES];
    int status[LANES];
    int eye_row;
    int eye_col;
    int eye_max;
    int eye_no_eye;
    int final_codes[LANES];
};

static struct dq_rank dq_ranks[PGW_REF_DQ_INSTANCES];

static int dq_valid(int id) { return id >= 0 && id < PGW_REF_DQ_INSTANCES; }

static int dq_used(int id) { return dq_valid(id) && dq_ranks[id].used; }

static int edge_id(int id, int lane) { return EDGE_ID_BASE + id * LANES + lane; }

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

int pgw_ref_dq_row_code(int map, int row) { return ((map & 0x7F) + row * ((map >> 8) & 0x3)) & 0x7F; }

static int row_code(const struct dq_rank *rank, int row) { return pgw_ref_dq_row_code(rank->map, row); }

static int lane_ended(int id, int lane)
{
    return pgw_ref_edge_result(edge_id(id, lane), PGW_REF_EDGE_STATUS) >= 0;
}

static void fail_run(struct dq_rank *rank, int error)
{
    rank->error = error;
    rank->phase = PGW_REF_DQ_PHASE_FAILED;
}

/* Start the searches of the lanes in a mask */
static void start_lanes(struct dq_rank *rank, int id, int mask, const int *seeds)
{
    int lane;

    rank->active = 0;
    for (lane = 0; lane < LANES; lane++) {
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
static int refresh_active(struct dq_rank *rank, int id)
{
    int lane;

    for (lane = 0; lane < LANES; lane++)
        if (((rank->active >> lane) & 1) && lane_ended(id, lane))
            rank->active &= ~(1 << lane);
    return rank->active != 0;
}

/* Set the codes of the next probe, which lanes that ended keep from their last probe */
static void open_probe(struct dq_rank *rank, int id)
{
    int lane;
    int column;
    int clipped;

    rank->trial_in_probe = 0;
    if (rank->phase == PGW_REF_DQ_PHASE_SWEEP) {
        column = pgw_ref_edge_expected(edge_id(id, 0));
        clipped = 0;
        for (lane = 0; lane < LANES; lane++)
            rank->codes[lane] = clip_code(rank->start[lane] + column - COLUMN_ZERO, &clipped);
        rank->row_clipped |= clipped;
        return;
    }
    for (lane = 0; lane < LANES; lane++)
        if ((rank->active >> lane) & 1)
            rank->codes[lane] = pgw_ref_edge_expected(edge_id(id, lane));
}

/* Collect a bit-mode search of the 18 lanes, failing on no pass, then on bound */
static int collect_lanes(struct dq_rank *rank, int id, int *centres)
{
    int lane;
    int eid;
    int any_no_pass = 0;
    int any_bound = 0;

    for (lane = 0; lane < LANES; lane++) {
        eid = edge_id(id, lane);
        rank->left[lane] = pgw_ref_edge_result(eid, PGW_REF_EDGE_LEFT);
        rank->right[lane] = pgw_ref_edge_result(eid, PGW_REF_EDGE_RIGHT);
        rank->status[lane] = pgw_ref_edge_result(eid, PGW_REF_EDGE_STATUS);
        centres[lane] = pgw_ref_edge_result(eid, PGW_REF_EDGE_CENTRE);
        any_no_pass |= (rank->status[lane] & PGW_REF_EST_NO_PASS) != 0;
        any_bound |= (rank->status[lane] & PGW_REF_EST_BOUND) != 0;
    }
    if (any_no_pass) {
        fail_run(rank, PGW_REF_DQ_ERR_NO_PASS);
        return 0;
    }
    if (any_bound) {
        fail_run(rank, PGW_REF_DQ_ERR_BOUND);
        return 0;
    }
    return 1;
}

static void advance(struct dq_rank *rank, int id);

/* Start one sweep row, or wait for the eye job after the last */
static void start_row(struct dq_rank *rank, int id)
{
    int seeds[LANES] = {0};

    if (rank->row > rank->row_last) {
        if (rank->nonempty_rows == 0)
            fail_run(rank, PGW_REF_DQ_ERR_NO_PASS);
        else
            rank->phase = PGW_REF_DQ_PHASE_EYE;
        return;
    }
    rank->phase = PGW_REF_DQ_PHASE_SWEEP;
    rank->vref = row_code(rank, rank->row);
    rank->row_clipped = 0;
    seeds[0] = rank->seed_column;
    start_lanes(rank, id, 1, seeds);
    advance(rank, id);
}

/* Write the row store entry of the row that ended and go to the next */
static void close_row(struct dq_rank *rank, int id)
{
    int eid = edge_id(id, 0);
    int status = pgw_ref_edge_result(eid, PGW_REF_EDGE_STATUS);
    int empty = (status & (PGW_REF_EST_NO_PASS | PGW_REF_EST_BOUND)) != 0;
    int clip = rank->row_clipped || (status & (PGW_REF_EST_CLIP_LO | PGW_REF_EST_CLIP_HI)) != 0;

    rank->row_store[rank->row] = (pgw_ref_edge_result(eid, PGW_REF_EDGE_LEFT) & 0x7F) |
                                 ((pgw_ref_edge_result(eid, PGW_REF_EDGE_RIGHT) & 0x7F) << 7) |
                                 (clip << 14) | (empty << 15);
    if (!empty) {
        rank->nonempty_rows++;
        rank->seed_column = pgw_ref_edge_result(eid, PGW_REF_EDGE_CENTRE);
    }
    rank->row++;
    start_row(rank, id);
}

/* Start the re-centering of every lane at a column */
static void start_recenter(struct dq_rank *rank, int id, int column)
{
    int seeds[LANES];
    int clipped = 0;
    int lane;

    for (lane = 0; lane < LANES; lane++)
        seeds[lane] = clip_code(rank->start[lane] + column - COLUMN_ZERO, &clipped);
    rank->phase = PGW_REF_DQ_PHASE_RECENTER;
    start_lanes(rank, id, ALL_LANES, seeds);
    advance(rank, id);
}

/* Move on while the running search has ended, then open the next probe */
static void advance(struct dq_rank *rank, int id)
{
    int lane;

    if (rank->phase != PGW_REF_DQ_PHASE_DESKEW && rank->phase != PGW_REF_DQ_PHASE_SWEEP &&
        rank->phase != PGW_REF_DQ_PHASE_RECENTER)
        return;
    if (refresh_active(rank, id)) {
        open_probe(rank, id);
        return;
    }
    switch (rank->phase) {
    case PGW_REF_DQ_PHASE_DESKEW:
        if (!collect_lanes(rank, id, rank->deskew))
            return;
        for (lane = 0; lane < LANES; lane++) {
            rank->final_codes[lane] = rank->deskew[lane];
            rank->codes[lane] = rank->deskew[lane];
        }
        rank->phase = PGW_REF_DQ_PHASE_DONE;
        break;
    case PGW_REF_DQ_PHASE_SWEEP:
        close_row(rank, id);
        break;
    case PGW_REF_DQ_PHASE_RECENTER:
        if (!collect_lanes(rank, id, rank->final_codes))
            return;
        for (lane = 0; lane < LANES; lane++)
            rank->codes[lane] = rank->final_codes[lane];
        rank->phase = PGW_REF_DQ_PHASE_DONE;
        break;
    default:
        break;
    }
}

int pgw_ref_dq_config(int id, int item, int value)
{
    if (!dq_valid(id) || item < 0 || item >= PGW_REF_DQ_CFG_ITEMS)
        return -1;
    if (item == PGW_REF_DQ_CFG_VREF_CFG) {
        dq_ranks[id].cfg[PGW_REF_DQ_CFG_ROW_FIRST] = value & 0x3F;
        dq_ranks[id].cfg[PGW_REF_DQ_CFG_ROW_LAST] = (value >> 8) & 0x3F;
        dq_ranks[id].cfg[PGW_REF_DQ_CFG_SEED] = (value >> 16) & 0x7F;
    }
    dq_ranks[id].cfg[item] = value;
    return 0;
}

int pgw_ref_dq_start(int id, int run)
{
    struct dq_rank *rank;
    int cfg[PGW_REF_DQ_CFG_ITEMS];
    int seeds[LANES];
    int lane;

    if (!dq_valid(id) || run < PGW_REF_DQ_RUN_DESKEW || run > PGW_REF_DQ_RUN_RECENTER)
        return -1;
    rank = &dq_ranks[id];
    memcpy(cfg, rank->cfg, sizeof(cfg));
    memset(rank, 0, sizeof(*rank));
    memcpy(rank->cfg, cfg, sizeof(cfg));
    rank->used = 1;

    /* Sample the configuration as the step does */
    rank->run = run;
    rank->kind = cfg[PGW_REF_DQ_CFG_KIND] & 1;
    rank->trials = cfg[PGW_REF_DQ_CFG_TRIAL] & 0xF;
    rank->thresh = (cfg[PGW_REF_DQ_CFG_TRIAL] >> 4) & 0xF;
    rank->coarse = (cfg[PGW_REF_DQ_CFG_TRIAL] >> 8) & 0xF;
    rank->hyst = (cfg[PGW_REF_DQ_CFG_TRIAL] >> 12) & 0x7;
    rank->bound = (cfg[PGW_REF_DQ_CFG_TRIAL] >> 16) & 0xFF;
    rank->map = cfg[PGW_REF_DQ_CFG_MAP] & 0x37F;
    rank->row_first = cfg[PGW_REF_DQ_CFG_ROW_FIRST] & 0x3F;
    rank->row_last = cfg[PGW_REF_DQ_CFG_ROW_LAST] & 0x3F;
    rank->seed = cfg[PGW_REF_DQ_CFG_SEED] & 0x7F;
    rank->entry_vref = cfg[PGW_REF_DQ_CFG_VREF] < 0 ? -1 : cfg[PGW_REF_DQ_CFG_VREF] & 0x7F;
    if (rank->trials == 0)
        rank->trials = 1;
    for (lane = 0; lane < LANES; lane++) {
        rank->start[lane] = cfg[PGW_REF_DQ_CFG_START + lane] & 0x7F;
        rank->codes[lane] = rank->start[lane];
    }
    for (lane = 0; lane < ROWS; lane++)
        rank->row_store[lane] = PGW_REF_EYE_EMPTY;
    rank->vref = rank->entry_vref;

    switch (run) {
    case PGW_REF_DQ_RUN_DESKEW:
        for (lane = 0; lane < LANES; lane++)
            seeds[lane] = rank->seed;
        rank->phase = PGW_REF_DQ_PHASE_DESKEW;
        start_lanes(rank, id, ALL_LANES, seeds);
        advance(rank, id);
        break;
    case PGW_REF_DQ_RUN_SWEEP:
        rank->row = rank->row_first;
        rank->seed_column = COLUMN_ZERO;
        start_row(rank, id);
        break;
    default:
        start_recenter(rank, id, cfg[PGW_REF_DQ_CFG_COL] & 0x7F);
        break;
    }
    return 0;
}

int pgw_ref_dq_expect(int id, int what)
{
    const struct dq_rank *rank;

    if (!dq_used(id))
        return -1;
    rank = &dq_ranks[id];
    if (what >= 0 && what < LANES)
        return rank->codes[what];
    switch (what) {
    case PGW_REF_DQ_EXP_VREF:
        return rank->vref;
    case PGW_REF_DQ_EXP_PHASE:
        return rank->phase;
    case PGW_REF_DQ_EXP_ROW:
        return rank->phase == PGW_REF_DQ_PHASE_SWEEP ? rank->row : -1;
    case PGW_REF_DQ_EXP_PROBE:
        return rank->probes;
    case PGW_REF_DQ_EXP_TRIAL:
        return rank->trial_in_probe;
    case PGW_REF_DQ_EXP_ERROR:
        return rank->error;
    case PGW_REF_DQ_EXP_TRIALS_FED:
        return rank->trials_fed;
    case PGW_REF_DQ_EXP_MISMATCHES:
        return rank->mismatches;
    case PGW_REF_DQ_EXP_MASK:
        return rank->phase == PGW_REF_DQ_PHASE_SWEEP ? ALL_LANES : rank->active;
    default:
        return -1;
    }
}

int pgw_ref_dq_code(int id, int lane, int code)
{
    if (!dq_used(id) || lane < 0 || lane >= LANES)
        return -1;
    dq_ranks[id].staged[lane] = code & 0x7F;
    return 0;
}

int pgw_ref_dq_trial(int id, int vref, int pass_mask)
{
    struct dq_rank *rank;
    int result = 0;
    int lane;
    int pass;

    if (!dq_used(id))
        return -1;
    rank = &dq_ranks[id];
    rank->trials_fed++;
    if (rank->phase != PGW_REF_DQ_PHASE_DESKEW && rank->phase != PGW_REF_DQ_PHASE_SWEEP &&
        rank->phase != PGW_REF_DQ_PHASE_RECENTER) {
        rank->mismatches++;
        return PGW_REF_DQ_MISS_EXTRA;
    }

    /* Compare the codes of every lane and the VREF code in effect */
    for (lane = 0; lane < LANES; lane++)
        if (rank->staged[lane] != rank->codes[lane])
            result |= PGW_REF_DQ_MISS_CODE;
    if (vref >= 0 && rank->vref >= 0 && (vref & 0x7F) != rank->vref)
        result |= PGW_REF_DQ_MISS_VREF;
    if (result)
        rank->mismatches++;

    /* Judge the trial of every searching lane with the model's own codes */
    for (lane = 0; lane < LANES; lane++) {
        if (!((rank->active >> lane) & 1))
            continue;
        if (rank->phase == PGW_REF_DQ_PHASE_SWEEP) {
            pass = (pass_mask & ALL_LANES) == ALL_LANES;
            pgw_ref_edge_trial(edge_id(id, lane), pgw_ref_edge_expected(edge_id(id, lane)), pass);
        } else {
            pass = (pass_mask >> lane) & 1;
            pgw_ref_edge_trial(edge_id(id, lane), rank->codes[lane], pass);
        }
    }
    rank->trial_in_probe++;

    /* Close the probe after N trials */
    if (rank->trial_in_probe >= rank->trials) {
        int phase = rank->phase;
        int row = rank->row;

        rank->probes++;
        result |= PGW_REF_DQ_EVENT_PROBE;
        advance(rank, id);
        if (rank->phase != phase || rank->row != row)
            result |= PGW_REF_DQ_EVENT_PHASE;
    }
    return result;
}

int pgw_ref_dq_eye(int id, int row, int col, int max, int no_eye)
{
    struct dq_rank *rank;

    if (!dq_used(id) || dq_ranks[id].phase != PGW_REF_DQ_PHASE_EYE)
        return -1;
    rank = &dq_ranks[id];
    rank->eye_row = row & 0x3F;
    rank->eye_col = col & 0x7F;
    rank->eye_max = max & 0xF;
    rank->eye_no_eye = no_eye & 1;
    if (rank->eye_no_eye) {
        fail_run(rank, PGW_REF_DQ_ERR_NO_EYE);
        return 0;
    }
    rank->vref = row_code(rank, rank->eye_row);
    start_recenter(rank, id, rank->eye_col);
    return 0;
}

int pgw_ref_dq_eye_run(int id)
{
    struct dq_rank *rank;
    int regs[EYE_REGS];
    int eid = EYE_ID_BASE + id;
    int i;

    if (!dq_used(id) || dq_ranks[id].phase != PGW_REF_DQ_PHASE_EYE)
        return -1;
    rank = &dq_ranks[id];
    for (i = 0; i < EYE_REGS; i++)
        regs[i] = rank->cfg[PGW_REF_DQ_CFG_EYE_REG + i];
    pgw_ref_eye_reset(eid);
    if (pgw_ref_eye_job(eid, rank->row_store, rank->trials, regs) < 0)
        return -1;
    pgw_ref_dq_eye(id, pgw_ref_eye_result(eid, PGW_REF_EYE_RES_ROW),
                   pgw_ref_eye_result(eid, PGW_REF_EYE_RES_COL),
                   pgw_ref_eye_result(eid, PGW_REF_EYE_RES_MAX),
                   pgw_ref_eye_result(eid, PGW_REF_EYE_RES_NO_EYE));
    return rank->eye_no_eye ? -1 : rank->eye_row;
}

int pgw_ref_dq_eye_result(int id, int what)
{
    if (!dq_used(id))
        return -1;
    return pgw_ref_eye_result(EYE_ID_BASE + id, what);
}

int pgw_ref_dq_eye_cell(int id, int row, int col)
{
    if (!dq_used(id))
        return -1;
    return pgw_ref_eye_cell(EYE_ID_BASE + id, row, col);
}

int pgw_ref_dq_eye_window(int id, int index)
{
    if (!dq_used(id))
        return -1;
    return pgw_ref_eye_window(EYE_ID_BASE + id, index);
}

int pgw_ref_dq_result(int id, int what, int index)
{
    const struct dq_rank *rank;
    int lane_index;

    if (!dq_used(id) || index < 0 || index >= ROWS)
        return -1;
    rank = &dq_ranks[id];
    lane_index = index < LANES;
    switch (what) {
    case PGW_REF_DQ_RES_DESKEW:
        return lane_index ? rank->deskew[index] : -1;
    case PGW_REF_DQ_RES_LEFT:
        return lane_index ? rank->left[index] : -1;
    case PGW_REF_DQ_RES_RIGHT:
        return lane_index ? rank->right[index] : -1;
    case PGW_REF_DQ_RES_STATUS:
        return lane_index ? rank->status[index] : -1;
    case PGW_REF_DQ_RES_ROW_ENTRY:
        return rank->row_store[index];
    case PGW_REF_DQ_RES_EYE_ROW:
        return rank->eye_row;
    case PGW_REF_DQ_RES_EYE_COL:
        return rank->eye_col;
    case PGW_REF_DQ_RES_EYE_MAX:
        return rank->eye_max;
    case PGW_REF_DQ_RES_NO_EYE:
        return rank->eye_no_eye;
    case PGW_REF_DQ_RES_VREF_CODE:
        return rank->run == PGW_REF_DQ_RUN_SWEEP ? row_code(rank, rank->eye_row) : rank->entry_vref;
    case PGW_REF_DQ_RES_FINAL:
        return lane_index ? rank->final_codes[index] : -1;
    case PGW_REF_DQ_RES_NONEMPTY:
        return rank->nonempty_rows;
    case PGW_REF_DQ_RES_ROWS_DONE:
        return rank->run == PGW_REF_DQ_RUN_SWEEP ? rank->row - rank->row_first : 0;
    default:
        return -1;
    }
}

int pgw_ref_dq_slot(int id, int slot)
{
    const struct dq_rank *rank;
    int base;
    int vref_slot;

    if (!dq_used(id) || dq_ranks[id].phase != PGW_REF_DQ_PHASE_DONE)
        return -1;
    rank = &dq_ranks[id];
    base = rank->kind == PGW_REF_DQ_KIND_WRITE ? PGW_REF_DQ_SLOT_WDQ : PGW_REF_DQ_SLOT_RDQ;
    vref_slot = rank->kind == PGW_REF_DQ_KIND_WRITE ? PGW_REF_DQ_SLOT_VREF_DQ : PGW_REF_DQ_SLOT_HVREF;
    if (slot >= base && slot < base + LANES)
        return rank->final_codes[slot - base];
    if (slot == vref_slot)
        return pgw_ref_dq_result(id, PGW_REF_DQ_RES_VREF_CODE, 0);
    return -1;
}
