#include <string.h>

#include "mpf_model.h"

// Regression floors of the memory-timing replay, in percent: covered L1 misses and useful
// prefetches. Each is this release's figure less the smaller of 5 points and a fifth of the
// figure. -1 marks a useful share that is not checked because the trace has no prefetches.
static const struct {
  const char *trace;
  double covered;
  double useful;
} floors[] = {
    {"spmv", 83.6, 88.2},         {"spmv8", 86.6, 94.7},       {"colscan", 80.1, 77.7},
    {"spmv8_rows", 85.3, 93.9},   {"list", 67.6, 95.0},        {"tree", 6.9, 95.0},
    {"hash", 48.6, 86.5},         {"isort", 3.7, 84.6},        {"stride", 31.6, 62.8},
    {"cyclic_lists", 62.8, -1.0}, {"null_lists", 35.9, 76.1},  {"rand_values", 9.0, 79.2},
    {"index_wrap", 36.6, 93.0},   {"noncanonical", 2.4, -1.0}, {"supervisor", 57.7, -1.0},
};

// which 0 is the covered floor and 1 the useful floor; -1 for a trace without floors
double mpf_timing_floor(const char *trace, int which) {
  for (unsigned i = 0; i < sizeof(floors) / sizeof(floors[0]); i++)
    if (strcmp(floors[i].trace, trace) == 0) return which ? floors[i].useful : floors[i].covered;
  return -1.0;
}
