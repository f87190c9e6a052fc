#ifndef KERNEL_H
#define KERNEL_H

#include <stdint.h>

static inline uint64_t rng_next(uint64_t *state)
{
    uint64_t x = *state;

    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    *state = x;
    return x;
}

static inline uint32_t rng_below(uint64_t *state, uint32_t limit)
{
    return (uint32_t)(((rng_next(state) >> 32) * limit) >> 32);
}

#endif
