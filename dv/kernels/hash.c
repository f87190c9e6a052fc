#include "kernel.h"

#define BUCKET_BITS 9
#define BUCKETS (1u << BUCKET_BITS)
#define ENTRIES 2048
#define QUERIES 4000

struct entry {
    uint64_t key;
    uint64_t value;
    struct entry *next;
};

static struct entry *bucket[BUCKETS];
static struct entry pool[ENTRIES];
static uint64_t keys[ENTRIES];
static uint64_t query[QUERIES];

static inline uint32_t hash_key(uint64_t key)
{
    return (uint32_t)((key * 0x9e3779b97f4a7c15ull) >> (64 - BUCKET_BITS));
}

int main(void)
{
    uint64_t seed = 0x5eed0004u;
    uint32_t hits = 0;
    uint32_t found = 0;
    uint64_t value_sum = 0;
    uint64_t expected_sum = 0;

    // insert odd keys at the chain heads
    for (uint32_t i = 0; i < ENTRIES; i++) {
        uint64_t key = rng_next(&seed) | 1;
        uint32_t slot = hash_key(key);
        struct entry *item = &pool[i];

        item->key = key;
        item->value = key >> 20;
        item->next = bucket[slot];
        bucket[slot] = item;
        keys[i] = key;
    }

    // queries, every third one for an even key that is never present
    for (uint32_t q = 0; q < QUERIES; q++) {
        if (q % 3 == 2) {
            query[q] = rng_next(&seed) & ~1ull;
        } else {
            uint64_t key = keys[rng_below(&seed, ENTRIES)];

            query[q] = key;
            hits++;
            expected_sum += key >> 20;
        }
    }

    // lookups
    for (uint32_t q = 0; q < QUERIES; q++) {
        uint64_t key = query[q];
        struct entry *item = bucket[hash_key(key)];

        while (item && item->key != key)
            item = item->next;
        if (item) {
            found++;
            value_sum += item->value;
        }
    }

    return found != hits || value_sum != expected_sum;
}
