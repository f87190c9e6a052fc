#include "kernel.h"

#define ROWS 96
#define COLS 128
#define RECORDS 4096

struct record {
    int64_t id;
    int64_t weight;
    int64_t link;
    int64_t flags;
    int64_t spare;
};

static double matrix[ROWS][COLS];
static double ones[COLS];
static double row_sum[ROWS];
static double col_sum[COLS];
static struct record records[RECORDS];

int main(void)
{
    uint64_t seed = 0x5eed0006u;
    int64_t weight_expected = 0;
    int64_t weight_sum = 0;
    double row_total = 0.0;
    double col_total = 0.0;

    for (uint32_t j = 0; j < COLS; j++)
        ones[j] = 1.0;
    for (uint32_t i = 0; i < ROWS; i++)
        for (uint32_t j = 0; j < COLS; j++)
            matrix[i][j] = (double)((i * 37 + j * 11) & 31);
    for (uint32_t r = 0; r < RECORDS; r++) {
        int64_t weight = (int64_t)rng_below(&seed, 1000);

        records[r].id = r;
        records[r].weight = weight;
        weight_expected += weight;
    }

    // row order, unit stride
    for (uint32_t i = 0; i < ROWS; i++) {
        double sum = 0.0;

        for (uint32_t j = 0; j < COLS; j++)
            sum += matrix[i][j] * ones[j];
        row_sum[i] = sum;
    }

    // column order, one row per step
    for (uint32_t j = 0; j < COLS; j++) {
        double sum = 0.0;

        for (uint32_t i = 0; i < ROWS; i++)
            sum += matrix[i][j];
        col_sum[j] = sum;
    }

    // one field of 40-byte records
    for (uint32_t r = 0; r < RECORDS; r++)
        weight_sum += records[r].weight;

    for (uint32_t i = 0; i < ROWS; i++)
        row_total += row_sum[i];
    for (uint32_t j = 0; j < COLS; j++)
        col_total += col_sum[j];
    return row_total != col_total || weight_sum != weight_expected;
}
