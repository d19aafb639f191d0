/* Eye engine reference model */

#include "pgw_ref_eye.h"

#include <string.h>

#define CELL_MAX 15
#define TAP_FRACTION 64
#define TAP_HALF 32

struct eye_instance {
    int used;
    int entries[PGW_REF_EYE_ROWS];
    int ran;
    unsigned char maps[3][PGW_REF_EYE_ROWS][PGW_REF_EYE_COLS];
    int run_length[PGW_REF_EYE_ROWS];
    int run_start[PGW_REF_EYE_ROWS];
    int max;
    int threshold;
    int candidates;
    int best_run;
    int tie_first;
    int tie_last;
    int tie_rows;
    int row;
    int col;
    int no_eye;
};

static struct eye_instance instances[PGW_REF_EYE_INSTANCES];

static struct eye_instance *instance(int id)
{
    struct eye_instance *eye;
    int row;

    if (id < 0 || id >= PGW_REF_EYE_INSTANCES)
        return 0;
    eye = &instances[id];

    /* Start from the reset state: every row empty, the map zero */
    if (!eye->used) {
        memset(eye, 0, sizeof(*eye));
        eye->used = 1;
        for (row = 0; row < PGW_REF_EYE_ROWS; row++)
            eye->entries[row] = PGW_REF_EYE_EMPTY;
    }
    return eye;
}

static int sign_extend_tap(int tap)
{
    tap &= 0xFF;
    return tap >= 128 ? tap - 256 : tap;
}

/* Divide rounding toward minus infinity */
static int floor_div(int num, int den)
{
    int quotient = num / den;

    if ((num % den != 0) && ((num < 0) != (den < 0)))
        quotient--;
    return quotient;
}

int pgw_ref_eye_round(int sum)
{
    int value = floor_div(sum + TAP_HALF, TAP_FRACTION);

    if (value < 0)
        return 0;
    if (value > CELL_MAX)
        return CELL_MAX;
    return value;
}

int pgw_ref_eye_reset(int id)
{
    struct eye_instance *eye = instance(id);

    if (!eye)
        return -1;
    eye->used = 0;
    instance(id);
    return 0;
}

int pgw_ref_eye_clear(int id)
{
    struct eye_instance *eye = instance(id);
    int row;

    if (!eye)
        return -1;
    for (row = 0; row < PGW_REF_EYE_ROWS; row++)
        eye->entries[row] = PGW_REF_EYE_EMPTY;
    return 0;
}

int pgw_ref_eye_row(int id, int row, int entry)
{
    struct eye_instance *eye = instance(id);

    if (!eye || row < 0 || row >= PGW_REF_EYE_ROWS)
        return -1;
    eye->entries[row] = entry & 0xFFFF;
    return 0;
}

int pgw_ref_eye_entry(int id, int row)
{
    struct eye_instance *eye = instance(id);

    if (!eye || row < 0 || row >= PGW_REF_EYE_ROWS)
        return -1;
    return eye->entries[row];
}

/* Read a cell of a stage, zero outside the map */
static int cell_or_zero(struct eye_instance *eye, int stage, int row, int col)
{
    if (row < 0 || row >= PGW_REF_EYE_ROWS || col < 0 || col >= PGW_REF_EYE_COLS)
        return 0;
    return eye->maps[stage][row][col];
}

static void fill(struct eye_instance *eye, int trials)
{
    int row;
    int col;

    for (row = 0; row < PGW_REF_EYE_ROWS; row++) {
        int entry = eye->entries[row];
        int left = entry & PGW_REF_EYE_LEFT_MASK;
        int right = (entry >> PGW_REF_EYE_RIGHT_SHIFT) & PGW_REF_EYE_LEFT_MASK;
        int empty = (entry & PGW_REF_EYE_EMPTY) != 0;

        for (col = 0; col < PGW_REF_EYE_COLS; col++) {
            int inside = !empty && col >= left && col <= right;

            eye->maps[PGW_REF_EYE_FILLED][row][col] = (unsigned char)(inside ? trials : 0);
        }
    }
}

/* Filter along a row (dr 0, dc 1) or along a column (dr 1, dc 0) */
static void filter(struct eye_instance *eye, int from, int to, const int *taps, int dr, int dc)
{
    int row;
    int col;
    int k;

    for (row = 0; row < PGW_REF_EYE_ROWS; row++) {
        for (col = 0; col < PGW_REF_EYE_COLS; col++) {
            int sum = 0;

            for (k = 0; k < PGW_REF_EYE_TAPS; k++)
                sum += taps[k] * cell_or_zero(eye, from, row + (k - 2) * dr, col + (k - 2) * dc);
            eye->maps[to][row][col] = (unsigned char)pgw_ref_eye_round(sum);
        }
    }
}

/* Find each row's longest run of candidates, the first on a tie */
static void longest_runs(struct eye_instance *eye)
{
    const int stage = PGW_REF_EYE_COL_PASS;
    int row;
    int col;

    eye->candidates = 0;
    for (row = 0; row < PGW_REF_EYE_ROWS; row++) {
        int best = 0;
        int best_start = 0;
        int length = 0;

        for (col = 0; col < PGW_REF_EYE_COLS; col++) {
            int value = eye->maps[stage][row][col];

            if (value != 0 && value >= eye->threshold) {
                eye->candidates++;
                length++;
                if (length > best) {
                    best = length;
                    best_start = col - length + 1;
                }
            } else {
                length = 0;
            }
        }
        eye->run_length[row] = best;
        eye->run_start[row] = best_start;
    }
}

static int run_middle(struct eye_instance *eye, int row)
{
    return (2 * eye->run_start[row] + eye->run_length[row] - 1) >> 1;
}

static void argmax(struct eye_instance *eye, int value_margin, int run_margin, int min)
{
    int row;
    int col;
    int tie_threshold;

    /* Find the largest value */
    eye->max = 0;
    for (row = 0; row < PGW_REF_EYE_ROWS; row++)
        for (col = 0; col < PGW_REF_EYE_COLS; col++)
            if (eye->maps[PGW_REF_EYE_COL_PASS][row][col] > eye->max)
                eye->max = eye->maps[PGW_REF_EYE_COL_PASS][row][col];

    /* Mark candidates and their runs */
    eye->threshold = eye->max > value_margin ? eye->max - value_margin : 1;
    longest_runs(eye);

    /* Form the tie set */
    eye->best_run = 0;
    for (row = 0; row < PGW_REF_EYE_ROWS; row++)
        if (eye->run_length[row] > eye->best_run)
            eye->best_run = eye->run_length[row];
    tie_threshold = eye->best_run > run_margin ? eye->best_run - run_margin : 1;
    eye->tie_first = -1;
    eye->tie_last = -1;
    eye->tie_rows = 0;
    for (row = 0; row < PGW_REF_EYE_ROWS; row++) {
        if (eye->run_length[row] != 0 && eye->run_length[row] >= tie_threshold) {
            if (eye->tie_first < 0)
                eye->tie_first = row;
            eye->tie_last = row;
            eye->tie_rows++;
        }
    }

    /* Choose the row and column */
    eye->row = 0;
    eye->col = 0;
    eye->no_eye = 1;
    if (eye->tie_rows > 0) {
        int chosen = (eye->tie_first + eye->tie_last) >> 1;

        if (eye->max != 0 && eye->max >= min && eye->run_length[chosen] != 0) {
            eye->row = chosen;
            eye->col = run_middle(eye, chosen);
            eye->no_eye = 0;
        }
    }
}

int pgw_ref_eye_run(int id, int trials, int r0, int r1, int r2, int r3, int r4, int k0, int k1,
                    int k2, int k3, int k4, int value_margin, int run_margin, int min)
{
    struct eye_instance *eye = instance(id);
    int row_taps[PGW_REF_EYE_TAPS];
    int col_taps[PGW_REF_EYE_TAPS];

    if (!eye)
        return -1;
    row_taps[0] = sign_extend_tap(r0);
    row_taps[1] = sign_extend_tap(r1);
    row_taps[2] = sign_extend_tap(r2);
    row_taps[3] = sign_extend_tap(r3);
    row_taps[4] = sign_extend_tap(r4);
    col_taps[0] = sign_extend_tap(k0);
    col_taps[1] = sign_extend_tap(k1);
    col_taps[2] = sign_extend_tap(k2);
    col_taps[3] = sign_extend_tap(k3);
    col_taps[4] = sign_extend_tap(k4);

    fill(eye, trials & 0xF);
    filter(eye, PGW_REF_EYE_FILLED, PGW_REF_EYE_ROW_PASS, row_taps, 0, 1);
    filter(eye, PGW_REF_EYE_ROW_PASS, PGW_REF_EYE_COL_PASS, col_taps, 1, 0);
    argmax(eye, value_margin & 0xF, run_margin & 0x7F, min & 0xF);
    eye->ran = 1;
    return 0;
}

int pgw_ref_eye_job(int id, const int *rows, int trials, const int *regs)
{
    int row;

    if (!instance(id) || !rows || !regs)
        return -1;
    for (row = 0; row < PGW_REF_EYE_ROWS; row++)
        pgw_ref_eye_row(id, row, rows[row]);

    /* Take the taps and settings from the register words */
    return pgw_ref_eye_run(id, trials, regs[0], regs[0] >> 8, regs[0] >> 16, regs[0] >> 24, regs[1],
                           regs[2], regs[2] >> 8, regs[2] >> 16, regs[2] >> 24, regs[3], regs[4],
                           regs[4] >> 8, regs[4] >> 16);
}

int pgw_ref_eye_stage(int id, int stage, int row, int col)
{
    struct eye_instance *eye = instance(id);

    if (!eye || stage < PGW_REF_EYE_FILLED || stage > PGW_REF_EYE_COL_PASS || row < 0 ||
        row >= PGW_REF_EYE_ROWS || col < 0 || col >= PGW_REF_EYE_COLS)
        return -1;
    return eye->maps[stage][row][col];
}

int pgw_ref_eye_cell(int id, int row, int col)
{
    return pgw_ref_eye_stage(id, PGW_REF_EYE_COL_PASS, row, col);
}

/* Window i holds eight cells: row i / 16, columns 8 * (i mod 16) upward */
int pgw_ref_eye_window(int id, int index)
{
    struct eye_instance *eye = instance(id);
    unsigned int word = 0;
    int row;
    int first;
    int cell;

    if (!eye || index < 0 || index >= PGW_REF_EYE_WINDOWS)
        return -1;
    row = index >> 4;
    first = (index & 0xF) * 8;
    for (cell = 0; cell < 8; cell++)
        word |= (unsigned int)eye->maps[PGW_REF_EYE_COL_PASS][row][first + cell] << (4 * cell);
    return (int)word;
}

int pgw_ref_eye_result(int id, int what)
{
    struct eye_instance *eye = instance(id);

    if (!eye)
        return -1;
    switch (what) {
    case PGW_REF_EYE_RES_ROW:
        return eye->row;
    case PGW_REF_EYE_RES_COL:
        return eye->col;
    case PGW_REF_EYE_RES_MAX:
        return eye->max;
    case PGW_REF_EYE_RES_NO_EYE:
        return eye->no_eye;
    case PGW_REF_EYE_RES_BEST_RUN:
        return eye->best_run;
    case PGW_REF_EYE_RES_TIE_FIRST:
        return eye->tie_first;
    case PGW_REF_EYE_RES_TIE_LAST:
        return eye->tie_last;
    case PGW_REF_EYE_RES_TIE_ROWS:
        return eye->tie_rows;
    case PGW_REF_EYE_RES_CANDIDATES:
        return eye->candidates;
    case PGW_REF_EYE_RES_THRESHOLD:
        return eye->threshold;
    default:
        return -1;
    }
}

int pgw_ref_eye_run_length(int id, int row)
{
    struct eye_instance *eye = instance(id);

    if (!eye || row < 0 || row >= PGW_REF_EYE_ROWS)
        return -1;
    return eye->run_length[row];
}

int pgw_ref_eye_run_start(int id, int row)
{
    struct eye_instance *eye = instance(id);

    if (!eye || row < 0 || row >= PGW_REF_EYE_ROWS)
        return -1;
    return eye->run_start[row];
}

int pgw_ref_eye_run_middle(int id, int row)
{
    struct eye_instance *eye = instance(id);

    if (!eye || row < 0 || row >= PGW_REF_EYE_ROWS || eye->run_length[row] == 0)
        return -1;
    return run_middle(eye, row);
}
