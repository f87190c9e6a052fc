#include "kernel.h"

#define ROWS 512
#define PASSES 2
#define COLS 4096
#define UNROLL 8
#define ROW_NNZ_MAX (3 * UNROLL)

static uint32_t row_ptr[ROWS + 1];
static uint32_t col_idx[ROWS * ROW_NNZ_MAX];
static double val[ROWS * ROW_NNZ_MAX];
static double x[COLS];
static double y[ROWS];
static double y_ref[ROWS];

int main(void)
{
    uint64_t seed = 0x5eed0008u;
    uint32_t nnz = 0;
    int errors = 0;

    for (uint32_t j = 0; j < COLS; j++)
        x[j] = (double)(j & 63);

    // rows of 8, 16 or 24 entries, so the unrolled body needs no remainder loop
    for (uint32_t i = 0; i < ROWS; i++) {
        uint32_t count = UNROLL * (1 + rng_below(&seed, 3));
        uint32_t col = rng_below(&seed, COLS);
        double sum = 0.0;

        row_ptr[i] = nnz;
        for (uint32_t k = 0; k < count; k++) {
            uint64_t r = rng_next(&seed);
            double v = (double)(r & 1023) / 64.0;

            col = (col + 1 + ((r >> 32) & (2 * COLS / ROW_NNZ_MAX - 1))) & (COLS - 1);
            col_idx[nnz] = col;
            val[nnz] = v;
            sum += v * (double)(col & 63);
            nnz++;
        }
        y_ref[i] = sum;
    }
    row_ptr[ROWS] = nnz;

    // Eight entries per step. Rows are stored back to back, so the entry index runs on from
    // row to row and row_ptr only bounds it, and no col_idx or val address depends on a load.
    for (int pass = 0; pass < PASSES; pass++) {
        uint32_t k = 0;

        for (uint32_t i = 0; i < ROWS; i++) {
            double sum = y[i];
            uint32_t end = row_ptr[i + 1];

            for (; k < end; k += UNROLL) {
                const uint32_t *c = &col_idx[k];
                const double *v = &val[k];
                double part0 = v[0] * x[c[0]] + v[1] * x[c[1]];
                double part1 = v[2] * x[c[2]] + v[3] * x[c[3]];
                double part2 = v[4] * x[c[4]] + v[5] * x[c[5]];
                double part3 = v[6] * x[c[6]] + v[7] * x[c[7]];

                sum += (part0 + part1) + (part2 + part3);
            }
            y[i] = sum;
        }
    }

    for (uint32_t i = 0; i < ROWS; i++)
        errors += y[i] != PASSES * y_ref[i];
    return errors != 0;
}
