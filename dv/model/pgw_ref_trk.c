/* Pungwe-CBT tracking reference model */

#include "pgw_ref_trk.h"

#include <string.h>

#define TAP_MAX 127
#define OFFSET_MIN (-128)
#define OFFSET_MAX 127
#define GAIN_HALF 128
#define GAIN_ONE 256

struct trk_rank {
    int wdq_active[PGW_REF_TRK_LANES];
    int wdq_shadow[PGW_REF_TRK_LANES];
    int trained[PGW_REF_TRK_LANES];
    int gate[PGW_REF_TRK_BYTES];
    int coarse[PGW_REF_TRK_BYTES];
    int sampler[PGW_REF_TRK_BYTES];
    int baseline;
    int count_low;
    int count_high;
    int have_low;
    int have_high;
    int levels[PGW_REF_TRK_SAMPLES];
    int samples;
    int offset;
    int count;
    int move[PGW_REF_TRK_BYTES];
};

struct trk_channel {
    int ranks;
    int bursts;
    int gain;
    int step_limit;
    int taps_per_ck;
    int mr4_low;
    int mr4_high;
    int temp;
    int have_temp;
    int sat;
    int rem_due;
    int retrain;
    struct trk_rank rank[PGW_REF_TRK_RANKS];
};

struct trk_fields {
    int lsb[3];
    int width[3];
};

static struct trk_channel channels[PGW_REF_TRK_CHANNELS];
static struct trk_fields fields = {{0, 0, 0}, {8, 8, 3}};

static int valid_ch(int ch) { return ch >= 0 && ch < PGW_REF_TRK_CHANNELS; }

static int valid_rank(int ch, int rank) { return valid_ch(ch) && rank >= 0 && rank < PGW_REF_TRK_RANKS; }

static int hold_code(int code, int *held)
{
    if (code < 0) {
        *held = 1;
        return 0;
    }
    if (code > TAP_MAX) {
        *held = 1;
        return TAP_MAX;
    }
    return code;
}

/* Floor division by a positive divisor, exact for negative numerators */
static long long floor_div(long long num, long long den)
{
    long long q = num / den;
    if ((num % den) != 0 && num < 0)
        q -= 1;
    return q;
}

static int field_value(int which, int data)
{
    int mask = (1 << fields.width[which]) - 1;
    return (data >> fields.lsb[which]) & mask;
}

/* Offset from a count, rounded half up, before the range limit */
int pgw_ref_trk_offset(int count, int baseline, int gain)
{
    long long product = (long long)(count - baseline) * (long long)gain;
    return (int)floor_div(product + GAIN_HALF, GAIN_ONE);
}

int pgw_ref_trk_config(int ch, int ranks, int bursts, int gain, int step_limit, int taps_per_ck,
                       int mr4_low, int mr4_high)
{
    struct trk_channel *c;
    if (!valid_ch(ch) || ranks < 1 || ranks > PGW_REF_TRK_RANKS)
        return -1;
    c = &channels[ch];
    memset(c, 0, sizeof(*c));
    c->ranks = ranks;
    c->bursts = bursts == 0 ? 1 : bursts;
    c->gain = (gain & 0x8000) ? (gain & 0xFFFF) - 0x10000 : (gain & 0xFFFF);
    c->step_limit = step_limit;
    c->taps_per_ck = taps_per_ck;
    c->mr4_low = mr4_low;
    c->mr4_high = mr4_high;
    return 0;
}

int pgw_ref_trk_fields(int lsb_low, int width_low, int lsb_high, int width_high, int lsb_temp,
                       int width_temp)
{
    fields.lsb[0] = lsb_low;
    fields.width[0] = width_low;
    fields.lsb[1] = lsb_high;
    fields.width[1] = width_high;
    fields.lsb[2] = lsb_temp;
    fields.width[2] = width_temp;
    return 0;
}

int pgw_ref_trk_set_code(int ch, int rank, int kind, int index, int value)
{
    struct trk_rank *r;
    if (!valid_rank(ch, rank))
        return -1;
    r = &channels[ch].rank[rank];
    switch (kind) {
    case PGW_REF_TRK_WDQ:
        if (index < 0 || index >= PGW_REF_TRK_LANES)
            return -1;
        r->wdq_active[index] = value;
        r->wdq_shadow[index] = value;
        return 0;
    case PGW_REF_TRK_WDQ_SHADOW:
        if (index < 0 || index >= PGW_REF_TRK_LANES)
            return -1;
        r->wdq_shadow[index] = value;
        return 0;
    case PGW_REF_TRK_TRAINED:
        if (index < 0 || index >= PGW_REF_TRK_LANES)
            return -1;
        r->trained[index] = value;
        return 0;
    case PGW_REF_TRK_GATE:
    case PGW_REF_TRK_COARSE:
    case PGW_REF_TRK_SAMPLER:
        if (index < 0 || index >= PGW_REF_TRK_BYTES)
            return -1;
        if (kind == PGW_REF_TRK_GATE)
            r->gate[index] = value;
        else if (kind == PGW_REF_TRK_COARSE)
            r->coarse[index] = value;
        else
            r->sampler[index] = value;
        return 0;
    default:
        return -1;
    }
}

int pgw_ref_trk_code(int ch, int rank, int kind, int index)
{
    struct trk_rank *r;
    if (!valid_rank(ch, rank))
        return -1;
    r = &channels[ch].rank[rank];
    switch (kind) {
    case PGW_REF_TRK_WDQ:
        return (index >= 0 && index < PGW_REF_TRK_LANES) ? r->wdq_active[index] : -1;
    case PGW_REF_TRK_WDQ_SHADOW:
        return (index >= 0 && index < PGW_REF_TRK_LANES) ? r->wdq_shadow[index] : -1;
    case PGW_REF_TRK_TRAINED:
        return (index >= 0 && index < PGW_REF_TRK_LANES) ? r->trained[index] : -1;
    case PGW_REF_TRK_GATE:
        return (index >= 0 && index < PGW_REF_TRK_BYTES) ? r->gate[index] : -1;
    case PGW_REF_TRK_COARSE:
        return (index >= 0 && index < PGW_REF_TRK_BYTES) ? r->coarse[index] : -1;
    case PGW_REF_TRK_SAMPLER:
        return (index >= 0 && index < PGW_REF_TRK_BYTES) ? r->sampler[index] : -1;
    default:
        return -1;
    }
}

int pgw_ref_trk_set_baseline(int ch, int rank, int count)
{
    if (!valid_rank(ch, rank))
        return -1;
    channels[ch].rank[rank].baseline = count;
    return 0;
}

int pgw_ref_trk_baseline(int ch, int rank)
{
    if (!valid_rank(ch, rank))
        return -1;
    return channels[ch].rank[rank].baseline;
}

int pgw_ref_trk_count_read(int ch, int rank, int high, int data)
{
    struct trk_rank *r;
    if (!valid_rank(ch, rank))
        return -1;
    r = &channels[ch].rank[rank];
    if (high) {
        r->count_high = field_value(1, data);
        r->have_high = 1;
    } else {
        r->count_low = field_value(0, data);
        r->have_low = 1;
    }
    return 0;
}

int pgw_ref_trk_temp_read(int ch, int data)
{
    if (!valid_ch(ch))
        return -1;
    channels[ch].temp = field_value(2, data);
    channels[ch].have_temp = 1;
    return 0;
}

int pgw_ref_trk_sample(int ch, int rank, int levels)
{
    struct trk_rank *r;
    if (!valid_rank(ch, rank))
        return -1;
    r = &channels[ch].rank[rank];
    if (r->samples >= PGW_REF_TRK_SAMPLES)
        return -1;
    r->levels[r->samples++] = levels & 3;
    return 0;
}

/* Move one byte's combined gate and sampler position, with carry and borrow */
int pgw_ref_trk_move(int ch, int rank, int byte, int move)
{
    struct trk_channel *c;
    struct trk_rank *r;
    int f1;
    int t1;
    int t;
    int cc;
    if (!valid_rank(ch, rank) || byte < 0 || byte >= PGW_REF_TRK_BYTES)
        return -1;
    c = &channels[ch];
    r = &c->rank[rank];
    if (move == 0)
        return 0;
    t = c->taps_per_ck;
    cc = r->coarse[byte];
    f1 = r->gate[byte] + move;
    t1 = r->sampler[byte] + move;

    /* Take the move inside the fine range */
    if (f1 >= 0 && f1 <= TAP_MAX && t1 >= 0 && t1 <= TAP_MAX) {
        r->gate[byte] = f1;
        r->sampler[byte] = t1;
        return 0;
    }

    /* Carry into the coarse field */
    if ((f1 > TAP_MAX || t1 > TAP_MAX) && cc < PGW_REF_TRK_COARSE_MAX && f1 - t >= 0 && f1 - t <= TAP_MAX &&
        t1 - t >= 0 && t1 - t <= TAP_MAX) {
        r->coarse[byte] = cc + 1;
        r->gate[byte] = f1 - t;
        r->sampler[byte] = t1 - t;
        return 0;
    }

    /* Borrow from the coarse field */
    if ((f1 < 0 || t1 < 0) && cc > 0 && f1 + t >= 0 && f1 + t <= TAP_MAX && t1 + t >= 0 && t1 + t <= TAP_MAX) {
        r->coarse[byte] = cc - 1;
        r->gate[byte] = f1 + t;
        r->sampler[byte] = t1 + t;
        return 0;
    }
    c->sat = 1;
    return 1;
}

/* Move every write DQ code toward its shadow by at most the step limit */
static void apply_step_limited(struct trk_channel *c)
{
    int k;
    int l;
    c->rem_due = 0;
    for (k = 0; k < c->ranks; k++) {
        struct trk_rank *r = &c->rank[k];
        for (l = 0; l < PGW_REF_TRK_LANES; l++) {
            int diff = r->wdq_shadow[l] - r->wdq_active[l];
            if (diff > c->step_limit)
                diff = c->step_limit;
            if (diff < -c->step_limit)
                diff = -c->step_limit;
            r->wdq_active[l] += diff;
            if (r->wdq_active[l] != r->wdq_shadow[l])
                c->rem_due = 1;
        }
    }
}

/* Byte move from the samples of one rank: -1 all high, +1 all low, else 0 */
static int byte_move(const struct trk_rank *r, int byte)
{
    int highs = 0;
    int k;
    if (r->samples == 0)
        return 0;
    for (k = 0; k < r->samples; k++)
        highs += (r->levels[k] >> byte) & 1;
    if (highs == r->samples)
        return -1;
    if (highs == 0)
        return 1;
    return 0;
}

/*
 * Close a window. A full window returns 0 when every rank's count and N
 * samples came in, and a positive number of missing reads otherwise; the
 * codes are computed in either case from what came in.
 */
int pgw_ref_trk_window(int ch, int full)
{
    struct trk_channel *c;
    int k;
    int l;
    int y;
    int missing = 0;
    if (!valid_ch(ch))
        return -1;
    c = &channels[ch];
    c->sat = 0;
    if (full) {
        for (k = 0; k < c->ranks; k++) {
            struct trk_rank *r = &c->rank[k];
            int held = 0;
            int offset;

            /* Convert the count into the rank's offset */
            if (!r->have_low || !r->have_high)
                missing++;
            if (r->samples != c->bursts)
                missing++;
            r->count = 256 * r->count_high + r->count_low;
            offset = pgw_ref_trk_offset(r->count, r->baseline, c->gain);
            if (offset < OFFSET_MIN) {
                offset = OFFSET_MIN;
                held = 1;
            }
            if (offset > OFFSET_MAX) {
                offset = OFFSET_MAX;
                held = 1;
            }
            r->offset = offset;

            /* Set the write DQ targets */
            for (l = 0; l < PGW_REF_TRK_LANES; l++)
                r->wdq_shadow[l] = hold_code(r->trained[l] + offset, &held);
            if (held)
                c->sat = 1;

            /* Move each byte's gate and sampler */
            for (y = 0; y < PGW_REF_TRK_BYTES; y++) {
                r->move[y] = byte_move(r, y);
                pgw_ref_trk_move(ch, k, y, r->move[y]);
            }
        }

        /* Compare the temperature field with the thresholds */
        if (!c->have_temp)
            missing++;
        else if (c->temp > c->mr4_high || c->temp < c->mr4_low)
            c->retrain = 1;
    }
    apply_step_limited(c);

    /* Forget the reads of this window */
    for (k = 0; k < PGW_REF_TRK_RANKS; k++) {
        c->rank[k].have_low = 0;
        c->rank[k].have_high = 0;
        c->rank[k].samples = 0;
    }
    c->have_temp = 0;
    return missing;
}

int pgw_ref_trk_result(int ch, int rank, int what, int index)
{
    struct trk_channel *c;
    if (!valid_rank(ch, rank))
        return -1;
    c = &channels[ch];
    switch (what) {
    case PGW_REF_TRK_OFFSET:
        return c->rank[rank].offset;
    case PGW_REF_TRK_SAT:
        return c->sat;
    case PGW_REF_TRK_REM_DUE:
        return c->rem_due;
    case PGW_REF_TRK_MR4:
        return c->temp;
    case PGW_REF_TRK_RETRAIN:
        return c->retrain;
    case PGW_REF_TRK_COUNT:
        return c->rank[rank].count;
    case PGW_REF_TRK_MOVE:
        return (index >= 0 && index < PGW_REF_TRK_BYTES) ? c->rank[rank].move[index] : -1;
    default:
        return -1;
    }
}
