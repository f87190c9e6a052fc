#include "kernel.h"

#define NODES 4096
#define PASSES 3

struct node {
    struct node *next;
    int64_t value;
};

static struct node pool[NODES];
static uint32_t order[NODES];

int main(void)
{
    uint64_t seed = 0x5eed0002u;
    int64_t expected = 0;
    int64_t sum = 0;
    uint32_t visited = 0;

    // shuffled allocation order
    for (uint32_t i = 0; i < NODES; i++)
        order[i] = i;
    for (uint32_t i = NODES - 1; i > 0; i--) {
        uint32_t j = rng_below(&seed, i + 1);
        uint32_t swap = order[i];

        order[i] = order[j];
        order[j] = swap;
    }

    // link in that order
    struct node *head = &pool[order[0]];
    struct node *tail = head;

    for (uint32_t i = 1; i <= NODES; i++) {
        int64_t value = (int64_t)(rng_next(&seed) >> 40);

        tail->value = value;
        expected += value;
        if (i == NODES) {
            tail->next = 0;
        } else {
            tail->next = &pool[order[i]];
            tail = tail->next;
        }
    }

    // walk
    for (int pass = 0; pass < PASSES; pass++) {
        for (struct node *p = head; p; p = p->next) {
            sum += p->value;
            visited++;
        }
    }

    return sum != PASSES * expected || visited != PASSES * NODES;
}
