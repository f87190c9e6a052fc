#include "kernel.h"

#define ROWS 640
#define PASSES 2
#define COLS 4096
#define ROW_NNZ_MAX 16

static uint32_t row_ptr[ROWS + 1];
static uint32_t col_idx[ROWS * ROW_NNZ_MAX];
static double val[ROWS * ROW_NNZ_MAX];
static double x[COLS];
static double y[ROWS];
static double y_ref[ROWS];

int main(void)
{
    uint64_t seed = 0x5eed0001u;
    uint32_t nnz = 0;
    int errors = 0;

    for (uint32_t j = 0; j < COLS; j++)
        x[j] = (double)(j & 63);

    // matrix and reference product
    for (uint32_t i = 0; i < ROWS; i++) {
        uint32_t count = 8 + rng_below(&seed, 9);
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

    // y += A x
    for (int pass = 0; pass < PASSES; pass++) {
        for (uint32_t i = 0; i < ROWS; i++) {
            double sum = y[i];

            for (uint32_t k = row_ptr[i]; k < row_ptr[i + 1]; k++)
                sum += val[k] * x[col_idx[k]];
            y[i] = sum;
        }
    }

    for (uint32_t i = 0; i < ROWS; i++)
        errors += y[i] != PASSES * y_ref[i];
    return errors != 0;
}
