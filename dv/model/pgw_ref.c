/* Pungwe-CBT reference model */

#include "pgw_ref.h"

#include <string.h>

/* ------------------------------------------------------------------------ */
/* Common                                                                   */
/* ------------------------------------------------------------------------ */

static int valid_id(int id) { return id >= 0 && id < PGW_REF_INSTANCES; }

static int clamp_code(int code)
{
    if (code < 0)
        return 0;
    if (code > PGW_REF_TAP_MAX)
        return PGW_REF_TAP_MAX;
    return code;
}

/* ------------------------------------------------------------------------ */
/* Pattern generator and compare                                            */
/* ------------------------------------------------------------------------ */

struct pat_stream {
    unsigned int state[PGW_REF_LANES];
    unsigned int beat[PGW_REF_LANES];
};

struct pat_unit {
    int used;
    int mode;
    int lanes;
    int beats;
    unsigned int width;
    unsigned int tap;
    unsigned int enable;
    struct pat_stream gen;
    struct pat_stream chk;
    int trial_beats[PGW_REF_LANES];
    unsigned int trial_fail;
    int count[PGW_REF_LANES];
    int composite;
};

static struct pat_unit pat_units[PGW_REF_INSTANCES];

static unsigned int width_mask(unsigned int width) { return (1u << width) - 1u; }

/* Load one stream from the seed */
static void pat_load(struct pat_unit *unit, struct pat_stream *stream, unsigned int seed)
{
    int lane;

    for (lane = 0; lane < PGW_REF_LANES; lane++) {
        unsigned int mask = width_mask(unit->width);
        unsigned int offset = (37u * (unsigned int)lane + 1u) & mask;
        unsigned int state = (seed & mask) ^ offset;

        if (state == 0)
            state = 1;
        stream->state[lane] = state;
        stream->beat[lane] = 0;
    }
}

/* Step one lane by one beat and return its bit */
static int pat_step(struct pat_unit *unit, struct pat_stream *stream, int lane)
{
    unsigned int bit;

    if (unit->mode == PGW_REF_PAT_WALK1) {
        bit = (stream->beat[lane] % (unsigned int)unit->lanes) == (unsigned int)lane;
    } else {
        unsigned int state = stream->state[lane];

        bit = ((state >> (unit->width - 1u)) ^ (state >> (unit->tap - 1u))) & 1u;
        stream->state[lane] = ((state << 1) | bit) & width_mask(unit->width);
    }
    stream->beat[lane]++;
    return (int)bit;
}

static void pat_close_trial(struct pat_unit *unit)
{
    int lane;
    unsigned int lanes_mask = width_mask((unsigned int)unit->lanes);

    for (lane = 0; lane < unit->lanes; lane++) {
        if (!((unit->trial_fail >> lane) & 1u))
            unit->count[lane]++;
        unit->trial_beats[lane] = 0;
    }
    if ((unit->trial_fail & unit->enable & lanes_mask) == 0)
        unit->composite++;
}

int pgw_ref_pat_init(int id, int mode, int seed, int lanes, int beats)
{
    struct pat_unit *unit;

    if (!valid_id(id))
        return -1;

    /* Clamp the lane and beat counts as the unit does */
    if (lanes < 1)
        lanes = 1;
    if (lanes > PGW_REF_LANES)
        lanes = PGW_REF_LANES;
    if (beats < 1)
        beats = 1;
    if (beats > 8)
        beats = 8;
    mode &= 3;
    unit = &pat_units[id];
    memset(unit, 0, sizeof(*unit));
    unit->used = 1;
    unit->mode = mode;
    unit->lanes = lanes;
    unit->beats = beats;
    switch (mode) {
    case PGW_REF_PAT_PRBS7:
        unit->width = 7;
        unit->tap = 6;
        break;
    case PGW_REF_PAT_PRBS15:
        unit->width = 15;
        unit->tap = 14;
        break;
    default:
        unit->width = 23;
        unit->tap = 18;
        break;
    }
    unit->enable = width_mask((unsigned int)lanes);
    pat_load(unit, &unit->gen, (unsigned int)seed);
    pat_load(unit, &unit->chk, (unsigned int)seed);
    return 0;
}

int pgw_ref_pat_next_ca(int id)
{
    struct pat_unit *unit;
    int lane;
    int word = 0;

    if (!valid_id(id) || !pat_units[id].used || pat_units[id].lanes > 6 || pat_units[id].beats != 1)
        return -1;
    unit = &pat_units[id];
    for (lane = 0; lane < unit->lanes; lane++)
        word |= pat_step(unit, &unit->gen, lane) << lane;
    return word;
}

int pgw_ref_pat_next_bit(int id, int lane)
{
    if (!valid_id(id) || !pat_units[id].used || lane < 0 || lane >= PGW_REF_LANES)
        return -1;

    /* Lanes at or above L carry zero */
    if (lane >= pat_units[id].lanes)
        return 0;
    return pat_step(&pat_units[id], &pat_units[id].gen, lane);
}

int pgw_ref_pat_set_enable(int id, int mask)
{
    if (!valid_id(id) || !pat_units[id].used)
        return -1;
    pat_units[id].enable = (unsigned int)mask & width_mask((unsigned int)pat_units[id].lanes);
    return 0;
}

/* Compare one whole CA trial and return the mask of passing lanes */
int pgw_ref_pat_compare_ca(int id, int returned)
{
    struct pat_unit *unit;
    int lane;

    if (!valid_id(id) || !pat_units[id].used || pat_units[id].lanes > 6 || pat_units[id].beats != 1)
        return -1;
    unit = &pat_units[id];
    unit->trial_fail = 0;
    for (lane = 0; lane < unit->lanes; lane++) {
        int expected = pat_step(unit, &unit->chk, lane);

        if (((returned >> lane) & 1) != expected)
            unit->trial_fail |= 1u << lane;
    }
    pat_close_trial(unit);
    return (int)(~unit->trial_fail & width_mask((unsigned int)unit->lanes));
}

/* Compare the next beat of one lane, 1 on a match */
int pgw_ref_pat_compare_bit(int id, int lane, int returned)
{
    struct pat_unit *unit;
    int expected;

    if (!valid_id(id) || !pat_units[id].used || lane < 0 || lane >= pat_units[id].lanes)
        return -1;
    unit = &pat_units[id];
    if (unit->trial_beats[lane] >= unit->beats)
        return -1;
    expected = pat_step(unit, &unit->chk, lane);
    unit->trial_beats[lane]++;
    if ((returned & 1) != expected) {
        unit->trial_fail |= 1u << lane;
        return 0;
    }
    return 1;
}

/* Close a trial fed beat by beat and return the mask of passing lanes */
int pgw_ref_pat_end_trial(int id)
{
    struct pat_unit *unit;
    unsigned int fail;
    int lane;

    if (!valid_id(id) || !pat_units[id].used)
        return -1;
    unit = &pat_units[id];
    for (lane = 0; lane < unit->lanes; lane++)
        if (unit->trial_beats[lane] != unit->beats)
            return -1;
    fail = unit->trial_fail;
    pat_close_trial(unit);
    unit->trial_fail = 0;
    return (int)(~fail & width_mask((unsigned int)unit->lanes));
}

/* Passing trials of one lane, or the composite count for lane -1 */
int pgw_ref_pat_count(int id, int lane)
{
    if (!valid_id(id) || !pat_units[id].used)
        return -1;
    if (lane == -1)
        return pat_units[id].composite;
    if (lane < 0 || lane >= PGW_REF_LANES)
        return -1;
    return pat_units[id].count[lane];
}

/* ------------------------------------------------------------------------ */
/* Edge search                                                              */
/* ------------------------------------------------------------------------ */

enum edge_state {
    EDGE_SEED,
    EDGE_SCAN,
    EDGE_RIGHT_COARSE,
    EDGE_RIGHT_BINARY,
    EDGE_RIGHT_LINEAR,
    EDGE_LEFT_COARSE,
    EDGE_LEFT_BINARY,
    EDGE_LEFT_LINEAR,
    EDGE_ENDED
};

struct edge_lane {
    int used;
    int seed;
    int coarse;
    int hyst;
    int thresh;
    int bound;
    int trials;
    enum edge_state state;
    int code;
    int found;
    int a;
    int b;
    int run;
    int left;
    int right;
    int left_found;
    int right_found;
    int centre;
    int status;
    int probes;
    int mismatches;
    int trial_index;
    int trial_passes;
    int probe_mismatch;
};

static struct edge_lane edge_lanes[PGW_REF_INSTANCES];

static void edge_finish(struct edge_lane *lane)
{
    lane->centre = (lane->left + lane->right) >> 1;
    lane->state = EDGE_ENDED;
    lane->code = -1;
}

static void edge_no_pass(struct edge_lane *lane)
{
    lane->left = lane->seed;
    lane->right = lane->seed;
    lane->status |= PGW_REF_EST_NO_PASS;
    edge_finish(lane);
}

static void edge_bound(struct edge_lane *lane)
{
    if (!lane->left_found)
        lane->left = lane->seed;
    if (!lane->right_found)
        lane->right = lane->seed;
    lane->status |= PGW_REF_EST_BOUND;
    edge_finish(lane);
}

/* Enter step 6, which may end the lane without a probe */
static void edge_enter_left_coarse(struct edge_lane *lane)
{
    lane->state = EDGE_LEFT_COARSE;
    lane->a = lane->found;
    if (lane->a <= 0) {
        lane->left = 0;
        lane->left_found = 1;
        lane->status |= PGW_REF_EST_CLIP_LO;
        edge_finish(lane);
        return;
    }
    lane->code = clamp_code(lane->a - lane->coarse);
}

/* Enter step 3, which may clip without a probe */
static void edge_enter_right_coarse(struct edge_lane *lane)
{
    lane->state = EDGE_RIGHT_COARSE;
    lane->a = lane->found;
    if (lane->a >= PGW_REF_TAP_MAX) {
        lane->right = PGW_REF_TAP_MAX;
        lane->right_found = 1;
        lane->status |= PGW_REF_EST_CLIP_HI;
        edge_enter_left_coarse(lane);
        return;
    }
    lane->code = clamp_code(lane->a + lane->coarse);
}

/* Enter step 5 */
static void edge_enter_right_linear(struct edge_lane *lane)
{
    lane->state = EDGE_RIGHT_LINEAR;
    lane->run = 0;
    lane->code = lane->a;
}

/* Enter step 8 */
static void edge_enter_left_linear(struct edge_lane *lane)
{
    lane->state = EDGE_LEFT_LINEAR;
    lane->run = 0;
    lane->code = lane->a;
}

/* Enter or stay in step 4 */
static void edge_right_binary(struct edge_lane *lane)
{
    lane->state = EDGE_RIGHT_BINARY;
    if (lane->b - lane->a > 1)
        lane->code = (lane->a + lane->b) >> 1;
    else
        edge_enter_right_linear(lane);
}

/* Enter or stay in step 7 */
static void edge_left_binary(struct edge_lane *lane)
{
    lane->state = EDGE_LEFT_BINARY;
    if (lane->a - lane->b > 1)
        lane->code = (lane->a + lane->b) >> 1;
    else
        edge_enter_left_linear(lane);
}

/* Take the verdict of the current probe and choose the next code */
static void edge_evaluate(struct edge_lane *lane, int pass)
{
    int code = lane->code;

    switch (lane->state) {
    case EDGE_SEED:
        if (pass) {
            lane->found = code;
            edge_enter_right_coarse(lane);
        } else {
            lane->state = EDGE_SCAN;
            lane->code = 0;
        }
        break;

    case EDGE_SCAN:
        if (pass) {
            lane->found = code;
            edge_enter_right_coarse(lane);
        } else if (code >= PGW_REF_TAP_MAX) {
            edge_no_pass(lane);
        } else {
            lane->code = clamp_code(code + lane->coarse);
        }
        break;

    case EDGE_RIGHT_COARSE:
        if (pass) {
            lane->a = code;
            if (lane->a >= PGW_REF_TAP_MAX) {
                lane->right = PGW_REF_TAP_MAX;
                lane->right_found = 1;
                lane->status |= PGW_REF_EST_CLIP_HI;
                edge_enter_left_coarse(lane);
            } else {
                lane->code = clamp_code(lane->a + lane->coarse);
            }
        } else {
            lane->b = code;
            edge_right_binary(lane);
        }
        break;

    case EDGE_RIGHT_BINARY:
        if (pass)
            lane->a = code;
        else
            lane->b = code;
        edge_right_binary(lane);
        break;

    case EDGE_RIGHT_LINEAR:
        if (pass) {
            lane->run++;
            if (lane->run >= lane->hyst) {
                lane->right = code + lane->hyst - 1;
                lane->right_found = 1;
                edge_enter_left_coarse(lane);
                break;
            }
        } else {
            lane->run = 0;
        }
        if (code <= 0)
            edge_no_pass(lane);
        else
            lane->code = code - 1;
        break;

    case EDGE_LEFT_COARSE:
        if (pass) {
            lane->a = code;
            if (lane->a <= 0) {
                lane->left = 0;
                lane->left_found = 1;
                lane->status |= PGW_REF_EST_CLIP_LO;
                edge_finish(lane);
            } else {
                lane->code = clamp_code(lane->a - lane->coarse);
            }
        } else {
            lane->b = code;
            edge_left_binary(lane);
        }
        break;

    case EDGE_LEFT_BINARY:
        if (pass)
            lane->a = code;
        else
            lane->b = code;
        edge_left_binary(lane);
        break;

    case EDGE_LEFT_LINEAR:
        if (pass) {
            lane->run++;
            if (lane->run >= lane->hyst) {
                lane->left = code - (lane->hyst - 1);
                lane->left_found = 1;
                edge_finish(lane);
                break;
            }
        } else {
            lane->run = 0;
        }
        if (code >= PGW_REF_TAP_MAX)
            edge_no_pass(lane);
        else
            lane->code = code + 1;
        break;

    case EDGE_ENDED:
        break;
    }
}

/* Count the probe, decide it and apply the bound */
static int edge_close_probe(struct edge_lane *lane, int count)
{
    lane->probes++;
    edge_evaluate(lane, count >= lane->thresh);
    if (lane->state != EDGE_ENDED && lane->probes >= lane->bound)
        edge_bound(lane);
    lane->trial_index = 0;
    lane->trial_passes = 0;
    lane->probe_mismatch = 0;
    return lane->state == EDGE_ENDED;
}

int pgw_ref_edge_init(int id, int seed, int coarse, int hyst, int thresh, int bound, int trials)
{
    struct edge_lane *lane;

    if (!valid_id(id))
        return -1;
    lane = &edge_lanes[id];
    memset(lane, 0, sizeof(*lane));
    lane->used = 1;
    lane->seed = seed & PGW_REF_TAP_MAX;
    lane->coarse = coarse & 0xF;
    if (lane->coarse == 0)
        lane->coarse = 1;
    lane->hyst = hyst & 0x7;
    if (lane->hyst == 0)
        lane->hyst = 1;
    lane->thresh = thresh & 0xF;
    lane->bound = bound & 0xFF;
    lane->trials = trials & 0xF;
    if (lane->trials == 0)
        lane->trials = 1;
    lane->state = EDGE_SEED;
    lane->code = lane->seed;

    /* A bound of zero is reached before the first probe */
    if (lane->bound == 0)
        edge_bound(lane);
    return lane->code;
}

int pgw_ref_edge_trial(int id, int code, int pass)
{
    struct edge_lane *lane;
    int mismatch;
    int ended;

    if (!valid_id(id) || !edge_lanes[id].used)
        return -1;
    lane = &edge_lanes[id];
    if (lane->state == EDGE_ENDED) {
        lane->mismatches++;
        return -1;
    }
    mismatch = code != lane->code;
    if (mismatch && !lane->probe_mismatch) {
        lane->probe_mismatch = 1;
        lane->mismatches++;
    }
    lane->trial_passes += pass ? 1 : 0;
    lane->trial_index++;
    ended = 0;
    if (lane->trial_index >= lane->trials)
        ended = edge_close_probe(lane, lane->trial_passes);
    return mismatch ? -1 : ended;
}

int pgw_ref_edge_probe(int id, int code, int count)
{
    struct edge_lane *lane;
    int mismatch;
    int ended;

    if (!valid_id(id) || !edge_lanes[id].used)
        return -1;
    lane = &edge_lanes[id];
    if (lane->state == EDGE_ENDED) {
        lane->mismatches++;
        return -1;
    }

    /* Trials fed one by one before a whole probe are a misuse */
    mismatch = code != lane->code || lane->trial_index != 0;
    if (mismatch && !lane->probe_mismatch)
        lane->mismatches++;
    ended = edge_close_probe(lane, count);
    return mismatch ? -1 : ended;
}

int pgw_ref_edge_expected(int id)
{
    if (!valid_id(id) || !edge_lanes[id].used)
        return -1;
    return edge_lanes[id].code;
}

int pgw_ref_edge_result(int id, int what)
{
    const struct edge_lane *lane;

    if (!valid_id(id) || !edge_lanes[id].used)
        return -1;
    lane = &edge_lanes[id];
    switch (what) {
    case PGW_REF_EDGE_LEFT:
        return lane->state == EDGE_ENDED ? lane->left : -1;
    case PGW_REF_EDGE_RIGHT:
        return lane->state == EDGE_ENDED ? lane->right : -1;
    case PGW_REF_EDGE_CENTRE:
        return lane->state == EDGE_ENDED ? lane->centre : -1;
    case PGW_REF_EDGE_STATUS:
        return lane->state == EDGE_ENDED ? lane->status : -1;
    case PGW_REF_EDGE_PROBES:
        return lane->probes;
    case PGW_REF_EDGE_MISMATCHES:
        return lane->mismatches;
    case PGW_REF_EDGE_STATE:
        return (int)lane->state;
    default:
        return -1;
    }
}
