#include "kernel.h"

#define NODES 512
#define LOOKUPS 1200

struct tree_node {
    int64_t key;
    struct tree_node *left;
    struct tree_node *right;
    int64_t payload;
};

static struct tree_node pool[NODES];
static int64_t keys[NODES];

int main(void)
{
    uint64_t seed = 0x5eed0003u;
    struct tree_node *root = 0;
    uint32_t used = 0;
    uint32_t hits = 0;
    uint32_t found = 0;
    int64_t payload_sum = 0;
    int64_t expected_sum = 0;

    // insert odd keys in random order
    for (uint32_t i = 0; i < NODES; i++) {
        int64_t key = (int64_t)(rng_next(&seed) >> 33) | 1;
        struct tree_node **link = &root;

        while (*link && (*link)->key != key)
            link = key < (*link)->key ? &(*link)->left : &(*link)->right;
        if (*link)
            continue;

        struct tree_node *node = &pool[used];

        node->key = key;
        node->payload = key >> 3;
        *link = node;
        keys[used++] = key;
    }

    // lookups, half of them for even keys that are never present
    for (uint32_t i = 0; i < LOOKUPS; i++) {
        int64_t key;

        if (i & 1) {
            key = (int64_t)(rng_next(&seed) >> 33) & ~(int64_t)1;
        } else {
            key = keys[rng_below(&seed, used)];
            hits++;
            expected_sum += key >> 3;
        }

        struct tree_node *node = root;

        while (node && node->key != key)
            node = key < node->key ? node->left : node->right;
        if (node) {
            found++;
            payload_sum += node->payload;
        }
    }

    return found != hits || payload_sum != expected_sum;
}
