#include "kernel.h"

#define ITEMS 4096
#define KEYS 256

static uint32_t key[ITEMS];
static uint32_t indices[ITEMS];
static uint32_t count[KEYS];
static uint32_t sorted[ITEMS];

int main(void)
{
    uint64_t seed = 0x5eed0005u;
    int errors = 0;

    // keys and a shuffled index array
    for (uint32_t i = 0; i < ITEMS; i++) {
        key[i] = rng_below(&seed, KEYS);
        indices[i] = i;
    }
    for (uint32_t i = ITEMS - 1; i > 0; i--) {
        uint32_t j = rng_below(&seed, i + 1);
        uint32_t swap = indices[i];

        indices[i] = indices[j];
        indices[j] = swap;
    }

    // histogram through the index array
    for (uint32_t i = 0; i < ITEMS; i++)
        count[key[indices[i]]]++;

    // bucket ends
    uint32_t total = 0;

    for (uint32_t k = 0; k < KEYS; k++) {
        total += count[k];
        count[k] = total;
    }

    // stable scatter from the back
    for (uint32_t i = ITEMS; i > 0; i--) {
        uint32_t item = indices[i - 1];

        sorted[--count[key[item]]] = item;
    }

    // order check
    uint32_t previous = 0;

    for (uint32_t i = 0; i < ITEMS; i++) {
        uint32_t k = key[sorted[i]];

        errors += k < previous;
        previous = k;
    }
    return errors != 0 || count[0] != 0;
}
