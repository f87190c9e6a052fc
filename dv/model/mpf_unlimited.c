#include <stdlib.h>
#include <string.h>

#include "mpf_model.h"

// Unlimited tables after "Modeling load address behaviour through recurrences", sections II and III.B.
// Chains carry the producer instance's own value, so pairing is exact with no stamp width.

typedef struct {
  int valid;
  uint64_t pc;
  uint64_t seq;
  uint64_t value;
} unl_chain_t;

typedef struct {
  i128 beta[4];
  int q[4];
  uint64_t producer;
  uint64_t l_count;
} unl_link_t;

static struct {
  unl_chain_t dt[32][2];
  uint64_t seq;
  map_t links;
  map_t select;
  unl_link_t *link;
  uint64_t link_count;
  uint64_t link_size;
  uint64_t l_count;
  uint64_t consumers;
} u;

void unl_reset(void) {
  map_clear(&u.links);
  map_clear(&u.select);
  free(u.link);
  memset(&u, 0, sizeof(u));
}

void unl_switch(void) { memset(u.dt, 0, sizeof(u.dt)); }

uint64_t unl_l_count(void) { return u.l_count; }

uint64_t unl_consumers(void) { return u.consumers; }

static void unl_observe(const unl_chain_t *producer, uint64_t consumer_pc, uint64_t va) {
  static const int alpha_of[4] = {1, 2, 4, 8};
  uint64_t key = mix64(producer->pc * 0x9e3779b97f4a7c15ull ^ consumer_pc) | 1;
  uint64_t *slot = map_insert(&u.links, key);
  int fresh = *slot == 0;
  if (fresh) {
    if (u.link_count == u.link_size) {
      u.link_size = u.link_size ? u.link_size * 2 : 4096;
      u.link = (unl_link_t *)realloc(u.link, u.link_size * sizeof(unl_link_t));
    }
    memset(&u.link[u.link_count], 0, sizeof(unl_link_t));
    u.link[u.link_count].producer = producer->pc;
    *slot = ++u.link_count;
  }
  unl_link_t *link = &u.link[*slot - 1];
  int mismatch = 0;
  int recognized = 0;
  u.consumers++;
  for (int i = 0; i < 4; i++) {
    i128 beta = (i128)(int64_t)va - (i128)alpha_of[i] * (int64_t)producer->value;
    if (!fresh && link->beta[i] == beta) {
      if (link->q[i] >= 2) recognized = 1;
      if (link->q[i] < 3) link->q[i]++;
    } else {
      mismatch = 1;
      if (link->q[i] > 0) link->q[i]--;
      link->beta[i] = beta;
    }
  }
  if (recognized) {
    u.l_count++;
    link->l_count++;
  }
  if (!fresh && mismatch && !link->q[0] && !link->q[1] && !link->q[2] && !link->q[3]) {
    uint64_t *select = map_insert(&u.select, consumer_pc + 1);
    *select ^= 1;
  }
}

void unl_lane(uint64_t pc, uint32_t insn, int priv, uint64_t va, uint64_t value) {
  decoded_t d = decode_insn(insn);
  int user = priv == 0;

  if (user && (d.cls == INSN_LOAD_INT || d.cls == INSN_LOAD_FP) && d.rs1) {
    uint64_t *select = map_find(&u.select, pc + 1);
    int sel = select ? (int)*select : 0;
    unl_chain_t *chain = &u.dt[d.rs1][sel];
    if (!chain->valid) chain = &u.dt[d.rs1][sel ^ 1];
    if (chain->valid) unl_observe(chain, pc, va);
  }

  if (d.rd == 0) return;
  if (d.cls == INSN_LOAD_INT) {
    memset(u.dt[d.rd], 0, sizeof(u.dt[d.rd]));
    if (user) {
      u.dt[d.rd][0].valid = 1;
      u.dt[d.rd][0].pc = pc;
      u.dt[d.rd][0].seq = ++u.seq;
      u.dt[d.rd][0].value = value;
    }
  } else if (d.cls == INSN_ALU1 || d.cls == INSN_ALU2) {
    unl_chain_t pool[4];
    int count = 0;
    int sources[2] = {d.rs1, d.cls == INSN_ALU2 ? d.rs2 : 0};
    for (int s = 0; s < 2; s++) {
      if (!sources[s]) continue;
      for (int c = 0; c < 2; c++) {
        unl_chain_t ch = u.dt[sources[s]][c];
        int dup = 0;
        for (int i = 0; i < count; i++)
          if (pool[i].seq == ch.seq) dup = 1;
        if (ch.valid && !dup) pool[count++] = ch;
      }
    }
    for (int i = 1; i < count; i++)
      for (int j = i; j > 0 && pool[j].seq > pool[j - 1].seq; j--) {
        unl_chain_t t = pool[j];
        pool[j] = pool[j - 1];
        pool[j - 1] = t;
      }
    memset(u.dt[d.rd], 0, sizeof(u.dt[d.rd]));
    for (int i = 0; i < count && i < 2; i++) u.dt[d.rd][i] = pool[i];
  } else if (d.cls == INSN_NLD) {
    memset(u.dt[d.rd], 0, sizeof(u.dt[d.rd]));
  }
}

static int by_producer_then_count(const void *a, const void *b) {
  const unl_link_t *x = (const unl_link_t *)a;
  const unl_link_t *y = (const unl_link_t *)b;
  if (x->producer != y->producer) return x->producer < y->producer ? -1 : 1;
  if (x->l_count != y->l_count) return x->l_count > y->l_count ? -1 : 1;
  return 0;
}

// The L set as a table of four consumers per producer could hold it at best: each producer
// keeps the four consumers with the most members. Asked for 0 the L set, 1 its part within
// four consumers, 2 the producers with more than four consumers, 3 their consumers beyond four.
int64_t unl_stat(int which) {
  unl_link_t *sorted = (unl_link_t *)malloc((u.link_count ? u.link_count : 1) * sizeof(unl_link_t));
  uint64_t within = 0;
  uint64_t producers = 0;
  uint64_t beyond = 0;
  if (u.link_count) memcpy(sorted, u.link, u.link_count * sizeof(unl_link_t));
  qsort(sorted, u.link_count, sizeof(unl_link_t), by_producer_then_count);
  for (uint64_t i = 0, rank = 0; i < u.link_count; i++) {
    rank = (i > 0 && sorted[i].producer == sorted[i - 1].producer) ? rank + 1 : 0;
    if (rank < 4) within += sorted[i].l_count;
    if (rank == 4) producers++;
    if (rank >= 4) beyond++;
  }
  free(sorted);
  switch (which) {
    case 0:
      return (int64_t)u.l_count;
    case 1:
      return (int64_t)within;
    case 2:
      return (int64_t)producers;
    case 3:
      return (int64_t)beyond;
    default:
      return -1;
  }
}
