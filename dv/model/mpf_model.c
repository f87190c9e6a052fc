#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mpf_model.h"

#define M48 ((1ull << 48) - 1)
#define UNSURE_CYCLES 8
#define HOP_CHAIN_MAX 64
// A chase entry may apply the slots its producer had when it was allocated, so only a slot
// that has predicted the same way for the last 16 ops makes consumer needs.
#define STEADY_HOP_OPS 16
#define STEADY_RUNAHEAD_OPS 16
#define OB_ENTRIES 16
#define OB_INSTANCE_MAX 4
#define TIMED_MAX 2048
#define K_RANGE 16
#define ALLOWED_AT_D (1ull << 40)
// cycles after a record or op in which its D limit is sampled or its link's state checked
#define D_SAMPLE_CYCLES 16
#define DISABLE_CHECK_CYCLES 64

enum { SRC_VREAD, SRC_CHASE, SRC_DIRECT, SRC_STRIDE, NUM_SRC };

// check outcome of an expected candidate that depends on its address, page and enables only
enum { FATE_ISSUE, FATE_DISABLED, FATE_XLAT_OFF, FATE_NONCANON, FATE_NULL, FATE_FAULT, FATE_PERM, NUM_FATE };
#define XLAT_SETTLE_CYCLES 16

typedef struct {
  int valid;
  uint16_t hash;
  uint16_t stamp;
  int old;
} chain_t;

// a buffer entry that the RTL still holds after the model has let it go, and the cycle in
// which the op that takes it frees it (0 for none)
typedef struct {
  uint64_t seq;
  uint64_t run;
} timed_obs_t;

typedef struct {
  uint64_t pc;
  uint16_t hash;
  uint64_t va;
  uint64_t value;
  int funct3;
  int is_int;
  uint16_t stamp;
  obs_t obs;
} record_t;

typedef struct {
  int valid;
  uint16_t tag;
  uint64_t last;
  int64_t stride;
  int q;
  uint64_t lru;
  int ra_flag;
  uint64_t ra_changed;
  int eligible;
  int eligible_known;
  int d;
} stride_entry_t;

// per load PC results, for the per-PC stride checks
typedef struct {
  uint64_t pc;
  uint64_t records;
  uint64_t confident;
  uint64_t expected;
  uint64_t matched;
  uint64_t allowed_matched;
  uint64_t runahead;
  uint64_t own_link_matched;
  uint64_t duplicate;
  uint64_t ahead;
} pc_stat_t;

typedef struct {
  int epoch;
  int type;
  uint64_t line;
  int pf_id;
  int src;
  uint64_t cycle;
  uint64_t left;
  uint64_t last;
  int pc_index;
  int duplicate;
} bucket_t;

// a chase read or consumer prefetch the block owes for one producer op
typedef struct {
  int kind;
  uint64_t va;
  int pf_id;
  uint64_t op;
  int producer;
  uint64_t run;
  uint64_t source;
  int64_t stride;
  int k_limit;
} chase_need_t;

enum { NEED_HOP_READ, NEED_RUNAHEAD_READ, NEED_RUNAHEAD_CONSUMER, NEED_HOP_CONSUMER };

// run-ahead runs of one producer: consecutive run-ahead ops at one stride
typedef struct {
  int active;
  int64_t stride;
  uint64_t seq;
  int k_limit;
} run_state_t;

static struct {
  int epoch;
  int asid;
  int xlat_en;
  int ctrl;
  int d;
  int strict_stride;
  uint64_t cycle;
  uint64_t last_switch;

  chain_t dt[32][2];
  int written[32];
  uint16_t stamp;
  uint16_t group_stamp;
  uint8_t csel[256];

  ob_t ob;
  uint64_t ob_seq;

  // bank timing of the link ops, for the stale entries of a context switch
  uint64_t bank_run[2];
  const record_t *bypass[2];
  timed_obs_t freeing[TIMED_MAX];
  int freeing_count;
  timed_obs_t stale[TIMED_MAX];
  int stale_count;

  stride_entry_t stride[64][4];
  uint64_t use_count;

  map_t pc_map;
  map_t requested;
  pc_stat_t *pc_stat;
  int pc_count;
  int pc_size;
  int pc_current;

  link_entry_t link[512];
  int hop_seen[512];

  record_t rec[4];
  int rec_count;
  int lane_loads;

  uint64_t counter[NUM_CNT];

  map_t expected;
  map_t allowed;
  bucket_t *bucket;
  uint64_t bucket_count;
  uint64_t bucket_size;
  uint64_t expected_total[NUM_SRC];
  uint64_t expected_matched[NUM_SRC];
  uint64_t allowed_total;
  uint64_t allowed_matched;
  uint64_t optional;
  uint64_t fate[NUM_FATE];
  uint64_t last_expect_cycle;
  int xlat_unsure;
  int fate_seen;
  int xlat_changed;
  uint64_t op_count;
  uint64_t op_cand_min;
  uint64_t op_cand_max;
  uint64_t op_cand;
  int op_active;
  uint64_t flips;
  int debug;

  int k_max;
  chase_need_t *need;
  uint64_t need_head;
  uint64_t need_count;
  uint64_t need_size;
  uint64_t need_op;
  chase_need_t need_taken;
  run_state_t run[512];
  map_t run_allowance;
  uint64_t acc_optional;
  uint64_t request_count;
  map_t stride_lines;
  uint64_t bucket_touched;
} m;

static const int alpha_of[4] = {1, 2, 4, 8};

static int fits64(i128 x) { return x >= -((i128)1 << 63) && x < ((i128)1 << 63); }

static int fits48(i128 x) { return x > -((i128)1 << 47) && x < ((i128)1 << 47); }

static int stamp_age(uint16_t stamp) { return (m.stamp - stamp) & 1023; }

// candidate store

static uint64_t cand_key(int epoch, int type, uint64_t line, int pf_id) {
  if (type == REQ_VREAD) pf_id = 0;
  uint64_t key = mix64(line) ^ ((uint64_t)(epoch & 0xffff) << 40 | (uint64_t)type << 32 | (uint64_t)pf_id);
  return mix64(key) | 1;
}

static void expect_cand(int src, int type, uint64_t va, int pf_id) {
  uint64_t line = (va >> 6) & ((1ull << 58) - 1);
  uint64_t *slot = map_insert(&m.expected, cand_key(m.epoch, type, line, pf_id));
  if (*slot == 0) {
    if (m.bucket_count == m.bucket_size) {
      m.bucket_size = m.bucket_size ? m.bucket_size * 2 : 4096;
      m.bucket = (bucket_t *)realloc(m.bucket, m.bucket_size * sizeof(bucket_t));
    }
    bucket_t *b = &m.bucket[m.bucket_count++];
    b->epoch = m.epoch;
    b->type = type;
    b->line = line;
    b->pf_id = pf_id;
    b->src = src;
    b->cycle = m.cycle;
    b->left = 0;
    b->pc_index = m.pc_current;
    b->duplicate = 0;
    *slot = m.bucket_count;
  }
  m.bucket_touched = *slot;
  m.bucket[*slot - 1].left++;
  m.bucket[*slot - 1].last = m.cycle;
  m.expected_total[src]++;
}

// Classifies an expected candidate by the checks that depend on nothing but its address, the
// page table, the enables and the translation level, in the order of the candidate checks.
static int cand_fate(int src, i128 target, int pf_id) {
  int source_en = src == SRC_STRIDE ? (m.ctrl >> 1) & 1 : src == SRC_DIRECT ? (m.ctrl >> 2) & 1 : 1;
  uint64_t va = (uint64_t)target;
  uint64_t top = va >> 47;
  uint64_t pa;
  int flags;
  if (!(m.ctrl & 1) || !source_en) return FATE_DISABLED;
  if (src != SRC_STRIDE && mpf_acc_disabled(pf_id, (int64_t)m.cycle)) return FATE_DISABLED;
  if (!m.xlat_en) return FATE_XLAT_OFF;
  if (!fits64(target) || (top != 0 && top != 0x1ffff)) return FATE_NONCANON;
  if (((va >> 12) & ((1ull << 36) - 1)) == 0) return FATE_NULL;
  if (!env_translate(m.asid, va, &pa, &flags) || (flags & PAGE_FAULT)) return FATE_FAULT;
  if ((flags & (PAGE_R | PAGE_U | PAGE_C)) != (PAGE_R | PAGE_U | PAGE_C)) return FATE_PERM;
  return FATE_ISSUE;
}

static void expect_checked(int src, int type, i128 target, int pf_id) {
  m.fate[cand_fate(src, target, pf_id)]++;
  m.last_expect_cycle = m.cycle;
  m.fate_seen = 1;
  if (m.op_active) m.op_cand++;
  expect_cand(src, type, (uint64_t)target, pf_id);
}

static void allow_cand(int type, uint64_t va, int pf_id) {
  uint64_t line = (va >> 6) & ((1ull << 58) - 1);
  uint64_t *slot = map_insert(&m.allowed, cand_key(m.epoch, type, line, pf_id));
  if (*slot == 0) m.allowed_total++;
  *slot = (*slot & ALLOWED_AT_D) | ((uint64_t)m.pc_current + 1);
}

static int src_of(int type, int pf_id) {
  if (type == REQ_VREAD) return SRC_VREAD;
  if (type == REQ_PF_L1) return SRC_DIRECT;
  return ((pf_id >> 11) & 1) ? SRC_DIRECT : SRC_STRIDE;
}

static int pc_stat_index(uint64_t pc) {
  uint64_t *slot = map_insert(&m.pc_map, pc + 1);
  if (*slot == 0) {
    if (m.pc_count == m.pc_size) {
      m.pc_size = m.pc_size ? m.pc_size * 2 : 256;
      m.pc_stat = (pc_stat_t *)realloc(m.pc_stat, (size_t)m.pc_size * sizeof(pc_stat_t));
    }
    memset(&m.pc_stat[m.pc_count], 0, sizeof(pc_stat_t));
    m.pc_stat[m.pc_count].pc = pc;
    *slot = (uint64_t)++m.pc_count;
  }
  return (int)*slot - 1;
}

// Expected candidates of one source (and one link tag, or any when negative) formed from a
// cycle on become optional, because a change of the accuracy monitor may have reached them.
static void make_optional(int src, int tag, uint64_t from) {
  for (uint64_t i = 0; i < m.bucket_count; i++) {
    bucket_t *b = &m.bucket[i];
    if (b->src != src || !b->left || b->last < from) continue;
    if (tag >= 0 && (!((b->pf_id >> 11) & 1) || (b->pf_id & 0x7ff) != tag)) continue;
    uint64_t *allowed = map_insert(&m.allowed, cand_key(b->epoch, b->type, b->line, b->pf_id));
    if (*allowed == 0) m.allowed_total++;
    *allowed = (*allowed & ALLOWED_AT_D) | ((uint64_t)b->pc_index + 1);
    m.optional += b->left;
    m.acc_optional += b->left;
    m.expected_total[src] -= b->left;
    if (src == SRC_STRIDE) m.pc_stat[b->pc_index].expected -= b->left;
    b->left = 0;
  }
}

// The D limit of a record is sampled within D_SAMPLE_CYCLES after it.
void model_acc_limits_changed(int64_t from) {
  make_optional(SRC_STRIDE, -1, from > D_SAMPLE_CYCLES ? (uint64_t)(from - D_SAMPLE_CYCLES) : 0);
}

// A direct candidate meets the check of its link within DISABLE_CHECK_CYCLES after its op.
void model_acc_link_disabled(int tag, int64_t from) {
  make_optional(SRC_DIRECT, tag, from > DISABLE_CHECK_CYCLES ? (uint64_t)(from - DISABLE_CHECK_CYCLES) : 0);
}

static int d_limit(void) { return mpf_acc_d_limit((int64_t)m.cycle); }

static int d_steady(void) {
  int64_t change = mpf_acc_limit_change((int64_t)m.cycle);
  return change < 0 || (uint64_t)change + D_SAMPLE_CYCLES < m.cycle;
}

static uint64_t line_key(int epoch, uint64_t line) { return mix64(line ^ (uint64_t)(epoch & 0xffff) << 58) | 1; }

// A stride candidate that does not issue is a duplicate only when another request of its line
// met it at the filter: one of the last FILTER_WINDOW requests when it was formed, or a request
// within FILTER_RACE_CYCLES after it.
#define FILTER_WINDOW 64
#define FILTER_RACE_CYCLES 64

static void stride_duplicate_formed(uint64_t line) {
  uint64_t *requested = map_find(&m.requested, line_key(m.epoch, line));
  uint64_t *recent = map_find(&m.stride_lines, line_key(m.epoch, line));
  if (!recent) return;
  bucket_t *b = &m.bucket[*recent - 1];
  if (requested && m.request_count - *requested < FILTER_WINDOW) b->duplicate = 1;
}

static void stride_duplicate_after(uint64_t line) {
  uint64_t *recent = map_find(&m.stride_lines, line_key(m.epoch, line));
  if (!recent) return;
  bucket_t *b = &m.bucket[*recent - 1];
  if (b->left && b->last + FILTER_RACE_CYCLES >= m.cycle) b->duplicate = 1;
}

// A link prefetch carries its producer's link index, so a run-ahead producer's own
// prefetches are known at the ports. A value read carries no pf_id and is not counted.
static void own_link_match(int pc_index, int pf_id) {
  if (pc_index < 0 || !((pf_id >> 11) & 1)) return;
  if ((pc_hash(m.pc_stat[pc_index].pc) & 511) == ((pf_id >> 2) & 511)) m.pc_stat[pc_index].own_link_matched++;
}

int mpf_model_match(int min_epoch, int type, int64_t va_line, int pf_id) {
  *map_insert(&m.requested, line_key(m.epoch, (uint64_t)va_line)) = ++m.request_count;
  stride_duplicate_after((uint64_t)va_line);
  for (int epoch = m.epoch; epoch >= min_epoch; epoch--) {
    uint64_t key = cand_key(epoch, type, (uint64_t)va_line, pf_id);
    uint64_t *slot = map_find(&m.expected, key);
    if (slot && m.bucket[*slot - 1].left) {
      m.bucket[*slot - 1].left--;
      m.expected_matched[src_of(type, pf_id)]++;
      if (src_of(type, pf_id) == SRC_STRIDE) m.pc_stat[m.bucket[*slot - 1].pc_index].matched++;
      own_link_match(m.bucket[*slot - 1].pc_index, pf_id);
      return MATCH_EXPECTED;
    }
  }
  for (int epoch = m.epoch; epoch >= min_epoch; epoch--) {
    uint64_t *slot = map_find(&m.allowed, cand_key(epoch, type, (uint64_t)va_line, pf_id));
    if (slot) {
      int pc_index = (int)((*slot & (ALLOWED_AT_D - 1)) - 1);
      m.allowed_matched++;
      if (src_of(type, pf_id) == SRC_STRIDE) m.pc_stat[pc_index].allowed_matched++;
      own_link_match(pc_index, pf_id);
      return MATCH_ALLOWED;
    }
  }
  return MATCH_NONE;
}

// dependence table

static void dt_clear(void) {
  memset(m.dt, 0, sizeof(m.dt));
}

static int chain_before(const chain_t *a, const chain_t *b) {
  if (a->old != b->old) return !a->old;
  return stamp_age(a->stamp) < stamp_age(b->stamp);
}

static void dt_merge(int rd, int rs1, int rs2) {
  chain_t pool[4];
  int count = 0;
  int sources[2] = {rs1, rs2};
  for (int s = 0; s < 2; s++) {
    if (sources[s] <= 0) continue;
    for (int c = 0; c < 2; c++) {
      chain_t ch = m.dt[sources[s]][c];
      if (!ch.valid) continue;
      int dup = 0;
      for (int i = 0; i < count; i++)
        if (pool[i].hash == ch.hash && pool[i].stamp == ch.stamp) dup = 1;
      if (!dup) pool[count++] = ch;
    }
  }
  for (int i = 1; i < count; i++)
    for (int j = i; j > 0 && chain_before(&pool[j], &pool[j - 1]); j--) {
      chain_t t = pool[j];
      pool[j] = pool[j - 1];
      pool[j - 1] = t;
    }
  memset(m.dt[rd], 0, sizeof(m.dt[rd]));
  for (int i = 0; i < count && i < 2; i++) m.dt[rd][i] = pool[i];
  m.written[rd] = 1;
}

// stride table

typedef struct {
  int conf;
  int64_t stride;
  int set;
  int way;
} verdict_t;

// a stride shorter than a line counts its distance in lines
static i128 stride_target(uint64_t va, int64_t stride, int d) {
  if (stride > -64 && stride < 64) return (i128)(int64_t)va + (i128)(stride < 0 ? -64 : 64) * d;
  return (i128)(int64_t)va + (i128)d * stride;
}

// The line check of an eligible record needs the previous record's eligibility, which is
// unknown while the run-ahead flag may be changing, and then the candidate is only allowed.
static void stride_candidate(verdict_t *v, const record_t *r, stride_entry_t *e, int expected) {
  int pf_id = v->set << 2 | v->way;
  int d_now = d_limit();
  for (int d = 1; d <= 16; d++) {
    i128 target = stride_target(r->va, v->stride, d);
    if (!fits64(target)) continue;
    allow_cand(REQ_PF_L2, (uint64_t)target, pf_id);
    if (d == d_now) *map_find(&m.allowed, cand_key(m.epoch, REQ_PF_L2, ((uint64_t)target >> 6) & ((1ull << 58) - 1), pf_id)) |= ALLOWED_AT_D;
  }
  i128 full = stride_target(r->va, v->stride, d_now);
  uint64_t target = (uint64_t)full;
  uint64_t previous = (uint64_t)(full - v->stride);
  int repeat = e->eligible && e->d == d_now && target >> 6 == previous >> 6;
  if (repeat && e->eligible_known) return;
  if (expected && e->eligible_known && m.strict_stride && d_steady()) {
    expect_checked(SRC_STRIDE, REQ_PF_L2, full, pf_id);
    uint64_t line = (target >> 6) & ((1ull << 58) - 1);
    *map_insert(&m.stride_lines, line_key(m.epoch, line)) = m.bucket_touched;
    stride_duplicate_formed(line);
    m.pc_stat[m.pc_current].expected++;
  } else {
    m.optional++;
  }
}

// Every record looks up its own entry in the 64 x 4 table, in record order. A miss takes
// the lowest invalid way of the set, or else its least recently used way.
static verdict_t stride_step(const record_t *r) {
  verdict_t v = {0};
  int set = r->hash & 63;
  uint16_t tag = r->hash >> 6;
  stride_entry_t *row = m.stride[set];
  int way = -1;
  for (int w = 0; w < 4; w++)
    if (row[w].valid && row[w].tag == tag) way = w;
  v.set = set;

  if (way < 0) {
    for (int w = 0; w < 4 && way < 0; w++)
      if (!row[w].valid) way = w;
    if (way < 0) {
      way = 0;
      for (int w = 1; w < 4; w++)
        if (row[w].lru < row[way].lru) way = w;
    }
    memset(&row[way], 0, sizeof(row[way]));
    row[way].valid = 1;
    row[way].tag = tag;
    row[way].last = r->va & M48;
    row[way].lru = ++m.use_count;
    row[way].eligible_known = 1;
    v.way = way;
    return v;
  }

  stride_entry_t *e = &row[way];
  e->lru = ++m.use_count;
  v.way = way;
  int64_t diff = (int64_t)(((r->va & M48) - e->last) << 16) >> 16;
  int in_range = diff >= -(1ll << 23) && diff < (1ll << 23);
  int match = in_range && diff == e->stride;
  int conf = e->q >= 2 && match && e->stride != 0;
  if (match) {
    if (e->q < 3) e->q++;
  } else {
    if (e->q != 3) e->stride = in_range ? diff : (diff < 0 ? -(1ll << 23) : (1ll << 23) - 1);
    if (e->q > 0) e->q--;
  }
  e->last = r->va & M48;
  v.conf = conf;
  v.stride = match ? diff : 0;

  int flag_steady = m.cycle >= e->ra_changed + UNSURE_CYCLES && m.cycle >= m.last_switch + UNSURE_CYCLES;
  if (conf && (!e->ra_flag || !flag_steady)) stride_candidate(&v, r, e, flag_steady && !e->ra_flag);
  e->eligible = conf && !e->ra_flag;
  e->eligible_known = !conf || flag_steady;
  e->d = d_limit();
  return v;
}

static void stride_notice(const record_t *r, const verdict_t *v, int on) {
  stride_entry_t *e = &m.stride[v->set][v->way];
  if (!e->valid || e->tag != (r->hash >> 6)) return;
  if (e->ra_flag != on) e->ra_changed = m.cycle;
  e->ra_flag = on;
}

// observation buffer

void ob_append(ob_t *ob, const obs_t *o) {
  if (ob->count == ob->allocated) {
    ob->allocated = ob->allocated ? ob->allocated * 2 : 32;
    ob->entry = (obs_t *)realloc(ob->entry, (size_t)ob->allocated * sizeof(obs_t));
  }
  ob->entry[ob->count++] = *o;
}

void ob_remove(ob_t *ob, int index) {
  memmove(&ob->entry[index], &ob->entry[index + 1], (size_t)(ob->count - index - 1) * sizeof(obs_t));
  ob->count--;
}

int ob_holds(const ob_t *ob, uint16_t hash) {
  for (int i = 0; i < ob->count; i++)
    if (ob->entry[i].hash == hash) return 1;
  return 0;
}

// A newer observation of the same instance and consumer replaces the older, a fifth of one
// instance supersedes the oldest of its four, and a full buffer expires its oldest entry.
int ob_insert(ob_t *ob, const obs_t *o) {
  int outcome = OB_GREW;
  for (int i = 0; i < ob->count; i++)
    if (ob->entry[i].hash == o->hash && ob->entry[i].stamp == o->stamp && ob->entry[i].consumer == o->consumer) {
      ob_remove(ob, i);
      outcome = OB_REPLACED;
      break;
    }
  if (outcome == OB_GREW && ob->instance_max) {
    int oldest = -1;
    int count = 0;
    for (int i = 0; i < ob->count; i++)
      if (ob->entry[i].hash == o->hash && ob->entry[i].stamp == o->stamp) {
        if (oldest < 0) oldest = i;
        count++;
      }
    if (count >= ob->instance_max) {
      ob_remove(ob, oldest);
      outcome = OB_SUPERSEDED;
    }
  }
  if (ob->size && ob->count == ob->size) {
    ob_remove(ob, 0);
    outcome = OB_EXPIRED;
  }
  ob_append(ob, o);
  ob->entry[ob->count - 1].staged = 0;
  return outcome;
}

// takes out the observations staged beside the buffer, in order, to be written
int ob_take_staged(ob_t *ob, obs_t *staged) {
  int count = 0;
  for (int i = 0; i < ob->count;) {
    if (ob->entry[i].staged) {
      staged[count++] = ob->entry[i];
      ob_remove(ob, i);
    } else {
      i++;
    }
  }
  return count;
}

// Ops run in the RTL one per bank and cycle, the oldest integer record of a bank at once when
// the bank is idle and the others from its queue. The queue is taken as never full.
static uint64_t op_run_cycle(const record_t *r) {
  int bank = r->hash & 1;
  uint64_t run = m.cycle + 4;
  if (m.bypass[bank] == r && m.bank_run[bank] <= m.cycle + 1) run = m.cycle + 2;
  if (run <= m.bank_run[bank]) run = m.bank_run[bank] + 1;
  m.bank_run[bank] = run;
  return run;
}

static void timed_push(timed_obs_t *list, int *count, uint64_t seq, uint64_t run) {
  if (*count == TIMED_MAX) {
    memmove(&list[0], &list[1], (TIMED_MAX - 1) * sizeof(timed_obs_t));
    (*count)--;
  }
  list[*count].seq = seq;
  list[(*count)++].run = run;
}

// entries whose op has run by the given cycle are free in the RTL too
static void timed_trim(timed_obs_t *list, int *count, uint64_t cycle) {
  int kept = 0;
  for (int i = 0; i < *count; i++)
    if (!(list[i].run && list[i].run <= cycle)) list[kept++] = list[i];
  *count = kept;
}

// A switch frees the stale entries of the switch before, counting those whose op is still
// queued. The buffer as the RTL holds it becomes stale: the model's entries, which no op of
// the old generation takes, and those that queued ops have yet to free.
static void ob_switch(void) {
  for (int i = 0; i < m.stale_count; i++)
    if (m.stale[i].run > m.cycle) m.counter[CNT_DROP_OB_EXPIRE]++;
  m.stale_count = 0;
  timed_trim(m.freeing, &m.freeing_count, m.cycle ? m.cycle - 1 : 0);
  for (int i = 0; i < m.ob.count; i++) timed_push(m.stale, &m.stale_count, m.ob.entry[i].seq, 0);
  for (int i = 0; i < m.freeing_count; i++) timed_push(m.stale, &m.stale_count, m.freeing[i].seq, m.freeing[i].run);
  m.freeing_count = 0;
  m.ob.count = 0;
  for (int i = 1; i < m.stale_count; i++)
    for (int j = i; j > 0 && m.stale[j].seq < m.stale[j - 1].seq; j--) {
      timed_obs_t t = m.stale[j];
      m.stale[j] = m.stale[j - 1];
      m.stale[j - 1] = t;
    }
}

// a new entry takes the place of the oldest stale one when the buffer is full
static void ob_make_room(void) {
  if (!m.stale_count || m.stale_count + m.ob.count + m.freeing_count <= OB_ENTRIES) return;
  if (m.stale[0].run) m.counter[CNT_DROP_OB_EXPIRE]++;
  memmove(&m.stale[0], &m.stale[1], (m.stale_count - 1) * sizeof(timed_obs_t));
  m.stale_count--;
}

static void ob_write(obs_t *o) {
  o->seq = ++m.ob_seq;
  int outcome = ob_insert(&m.ob, o);
  if (outcome == OB_SUPERSEDED) m.counter[CNT_OB_SUPERSEDED]++;
  if (outcome == OB_EXPIRED) m.counter[CNT_DROP_OB_EXPIRE]++;
  if (outcome == OB_GREW) ob_make_room();
}

// link table

int best_alpha(const slot_t *s) {
  int best = 0;
  for (int i = 1; i < 4; i++)
    if (s->q[i] > s->q[best]) best = i;
  return best;
}

static int beta_matches(const slot_t *s, int alpha_index, uint64_t va, uint64_t last) {
  i128 beta = (i128)(int64_t)va - (i128)alpha_of[alpha_index] * (int64_t)last;
  return fits48(beta) && s->usable[alpha_index] && s->beta[alpha_index] == (int64_t)beta;
}

static void link_apply(link_entry_t *e, const obs_t *o, int index, link_step_t *step) {
  slot_t *s = &e->slot[index];
  int fresh = !(s->valid && s->consumer == o->consumer);
  int recognized = 0;
  for (int i = 0; i < 4; i++) {
    i128 beta = (i128)(int64_t)o->va - (i128)alpha_of[i] * (int64_t)e->last;
    int usable = fits48(beta);
    if (!fresh && beta_matches(s, i, o->va, e->last)) {
      if (s->q[i] >= 2) recognized = 1;
      if (s->q[i] < 3) s->q[i]++;
      continue;
    }
    // a beta_i out of range is stored as unusable, and Q still only steps down
    s->q[i] = fresh ? 0 : (s->q[i] > 0 ? s->q[i] - 1 : 0);
    s->beta[i] = usable ? (int64_t)beta : 0;
    s->usable[i] = usable;
  }
  s->valid = 1;
  s->consumer = o->consumer;
  step->recognized += recognized;
  if (!fresh && !s->q[0] && !s->q[1] && !s->q[2] && !s->q[3]) step->flip[step->flip_count++] = o->consumer;
}

// frees every buffered observation of a producer and returns how many there were
static int ob_purge(ob_t *ob, uint16_t hash) {
  int count = 0;
  for (int i = 0; i < ob->count;) {
    if (ob->entry[i].hash == hash) {
      count++;
      ob_remove(ob, i);
    } else {
      i++;
    }
  }
  return count;
}

// The op of a producer record on its entry: tag check, allocation, the observations it takes,
// purges and applies, and their slots. Training waits for link_train, so that predictions can
// use the entry as read.
int link_step(link_entry_t *e, ob_t *ob, uint16_t hash, uint16_t stamp, uint64_t value, const obs_t *self,
              link_step_t *step) {
  uint16_t tag = hash >> 9;
  int pending = self != NULL || ob_holds(ob, hash);
  memset(step, 0, sizeof(*step));
  step->stamp = stamp;
  step->value = value;
  step->new_slot = -1;
  if (!e->valid && !pending) {
    step->kind = LINK_NONE;
    return step->kind;
  }

  // an op that allocates or skips the entry loses its self-observation and purges the others
  if (!e->valid || e->tag != tag) {
    if (!pending) {
      step->kind = LINK_SKIP;
      return step->kind;
    }
    step->purged = (self != NULL) + ob_purge(ob, hash);
    if (e->valid && e->hyst) {
      e->hyst = 0;
      step->kind = LINK_HYST;
      return step->kind;
    }
    memset(e, 0, sizeof(*e));
    e->valid = 1;
    e->tag = tag;
    e->last = value;
    e->stamp = stamp;
    step->kind = LINK_ALLOC;
    return step->kind;
  }

  // observations of the instance the entry last saw: the self-observation, then the buffer
  // newest first, four at most
  obs_t taken[4];
  int taken_count = 0;
  if (self && self->stamp == e->stamp) taken[taken_count++] = *self;
  for (int i = ob->count - 1; i >= 0 && taken_count < 4; i--)
    if (ob->entry[i].hash == hash && ob->entry[i].stamp == e->stamp) taken[taken_count++] = ob->entry[i];

  // every visible observation of the producer leaves the buffer, applied or purged
  int visible = (self != NULL) + ob_purge(ob, hash);
  int used[4] = {0};
  for (int i = 0; i < taken_count; i++) {
    int slot = -1;
    for (int k = 0; k < 4; k++)
      if (e->slot[k].valid && e->slot[k].consumer == taken[i].consumer) slot = k;
    if (slot < 0) {
      if (step->new_slot >= 0) continue;
      for (int k = 0; k < 4 && slot < 0; k++)
        if (!e->slot[k].valid && !used[k]) slot = k;
      if (slot < 0)
        for (int k = 0; k < 4; k++)
          if (!used[k] && (slot < 0 || e->slot[k].q[best_alpha(&e->slot[k])] <
                                           e->slot[slot].q[best_alpha(&e->slot[slot])]))
            slot = k;
      if (slot < 0) continue;
      step->new_slot = slot;
    }
    used[slot] = 1;
    step->applied_slot[step->applied_count] = slot;
    step->applied[step->applied_count++] = taken[i];
  }
  step->purged = visible - step->applied_count;
  step->kind = LINK_HIT;
  return step->kind;
}

void link_train(link_entry_t *e, link_step_t *step) {
  for (int i = 0; i < step->applied_count; i++) link_apply(e, &step->applied[i], step->applied_slot[i], step);
  e->hyst = 0;
  for (int k = 0; k < 4; k++)
    if (e->slot[k].valid && e->slot[k].q[best_alpha(&e->slot[k])] >= 2) e->hyst = 1;
  e->last = step->value;
  e->stamp = step->stamp;
}

// chase needs

static void need_push(int kind, uint64_t va, int pf_id, int producer, uint64_t source) {
  if (m.need_count == m.need_size) {
    uint64_t size = m.need_size ? m.need_size * 2 : 1024;
    chase_need_t *grown = (chase_need_t *)malloc(size * sizeof(chase_need_t));
    for (uint64_t i = 0; i < m.need_count; i++) grown[i] = m.need[(m.need_head + i) % m.need_size];
    free(m.need);
    m.need = grown;
    m.need_head = 0;
    m.need_size = size;
  }
  chase_need_t *n = &m.need[(m.need_head + m.need_count++) % m.need_size];
  n->kind = kind;
  n->va = va;
  n->pf_id = pf_id;
  n->op = m.need_op;
  n->producer = producer;
  n->run = 0;
  n->source = source;
  n->stride = 0;
  n->k_limit = 0;
}

// the checks every candidate passes whatever the timing: canonical, not the null page, mapped
// readable, user and cacheable, and for a read a word that does not cross 8 bytes
static int need_address_ok(i128 va, int read, int funct3) {
  if (!fits64(va)) return 0;
  uint64_t address = (uint64_t)va;
  if (((address >> 12) & ((1ull << 36) - 1)) == 0) return 0;
  uint64_t value;
  if (read) return env_load_value(m.asid, address, funct3, &value);
  uint64_t pa;
  int flags;
  if (!env_translate(m.asid, address, &pa, &flags)) return 0;
  return (flags & (PAGE_FAULT | PAGE_R | PAGE_U | PAGE_C)) == (PAGE_R | PAGE_U | PAGE_C);
}

static int need_enabled(void) { return (m.ctrl & 1) && m.xlat_en; }

static i128 slot_target(const slot_t *s, uint64_t value) {
  return (i128)alpha_of[best_alpha(s)] * (int64_t)value + s->beta[best_alpha(s)];
}

// The hop read of the node the producer loads next, and the other predicting slots'
// prefetches on that node's word, except in the line of the read after it and one per line.
static void need_hop(int index, const link_entry_t *e, const int *pred, int self, const record_t *r) {
  i128 next = slot_target(&e->slot[self], r->value);
  uint64_t word;
  uint64_t lines[4];
  int line_count = 0;
  m.need_op++;
  if (!need_enabled() || !need_address_ok(next, 1, r->funct3)) return;
  need_push(NEED_HOP_READ, (uint64_t)next, index, index, (uint64_t)next);
  if (!env_load_value(m.asid, (uint64_t)next, r->funct3, &word)) return;
  i128 after = slot_target(&e->slot[self], word);
  if (fits64(after)) lines[line_count++] = (uint64_t)after >> 6;
  for (int k = 0; k < 4; k++) {
    if (!pred[k] || k == self) continue;
    i128 target = slot_target(&e->slot[k], word);
    if (!fits64(target)) continue;
    if (e->steady[k] < STEADY_HOP_OPS || e->steady[self] < STEADY_HOP_OPS) {
      lines[line_count++] = (uint64_t)target >> 6;
      continue;
    }
    int dup = 0;
    for (int i = 0; i < line_count; i++)
      if (lines[i] == (uint64_t)target >> 6) dup = 1;
    lines[line_count++] = (uint64_t)target >> 6;
    if (dup || !need_address_ok(target, 0, 0)) continue;
    need_push(NEED_HOP_CONSUMER, (uint64_t)target, 1 << 11 | index << 2 | k, index, (uint64_t)next);
  }
}

// A run is the run-ahead ops of one producer at one stride with no other op of it between.
// Its entries skip one instance for each step up of K, so the run may leave as many reads
// unmet as the K limit at its start less one, plus every later rise of the limit.
static uint64_t run_key(int index) { return (uint64_t)index | m.run[index].seq << 9; }

static void run_step(int index, int runahead, int64_t stride) {
  run_state_t *run = &m.run[index];
  int k_limit = mpf_acc_k_limit((int64_t)m.cycle);
  if (!runahead) {
    run->active = 0;
    return;
  }
  uint64_t *allowance;
  if (!run->active || run->stride != stride) {
    run->active = 1;
    run->stride = stride;
    run->seq++;
    run->k_limit = k_limit;
    allowance = map_insert(&m.run_allowance, run_key(index) + 1);
    *allowance = (uint64_t)(k_limit - 1);
    return;
  }
  if (k_limit > run->k_limit) {
    allowance = map_insert(&m.run_allowance, run_key(index) + 1);
    *allowance += (uint64_t)(k_limit - run->k_limit);
  }
  run->k_limit = k_limit;
}

int64_t mpf_model_run_allowance(int64_t run) {
  uint64_t *allowance = map_find(&m.run_allowance, (uint64_t)run + 1);
  return allowance ? (int64_t)*allowance : 0;
}

static void need_runahead(int index, const link_entry_t *e, const int *pred, const record_t *r, int64_t stride) {
  i128 ahead = (i128)(int64_t)r->va + stride;
  uint64_t value;
  m.need_op++;
  if (!need_enabled() || !need_address_ok(ahead, 1, r->funct3)) return;
  need_push(NEED_RUNAHEAD_READ, (uint64_t)ahead, 0, index, (uint64_t)ahead);
  chase_need_t *read = &m.need[(m.need_head + m.need_count - 1) % m.need_size];
  read->stride = stride;
  read->k_limit = mpf_acc_k_limit((int64_t)m.cycle);
  read->run = run_key(index);
  if (!env_load_value(m.asid, (uint64_t)ahead, r->funct3, &value)) return;
  for (int j = 0; j < 4; j++) {
    if (!pred[j] || e->steady[j] < STEADY_RUNAHEAD_OPS) continue;
    i128 target = slot_target(&e->slot[j], value);
    if (need_address_ok(target, 0, 0)) {
      need_push(NEED_RUNAHEAD_CONSUMER, (uint64_t)target, 1 << 11 | index << 2 | j, index, (uint64_t)ahead);
      m.need[(m.need_head + m.need_count - 1) % m.need_size].run = run_key(index);
    }
  }
}

int mpf_model_chase_take(int64_t *va, int *kind, int *pf_id) {
  if (m.need_count == 0) return 0;
  chase_need_t *n = &m.need[m.need_head];
  *va = (int64_t)n->va;
  *kind = n->kind;
  *pf_id = n->pf_id;
  m.need_taken = *n;
  m.need_head = (m.need_head + 1) % m.need_size;
  m.need_count--;
  return 1;
}

// the link op that made the need last taken, so that the needs of one chase entry go together
int64_t mpf_model_chase_op(void) { return (int64_t)m.need_taken.op; }

// fields of the need last taken: producer index, run, source address, stride, K limit
int64_t mpf_model_chase_info(int which) {
  switch (which) {
    case 0:
      return m.need_taken.producer;
    case 1:
      return (int64_t)m.need_taken.run;
    case 2:
      return (int64_t)m.need_taken.source;
    case 3:
      return m.need_taken.stride;
    case 4:
      return m.need_taken.k_limit;
    default:
      return -1;
  }
}

static void allow_hop_chain(int index, const link_entry_t *e, const int *pred, int self, uint64_t start, int funct3) {
  const slot_t *s = &e->slot[self];
  int alpha = alpha_of[best_alpha(s)];
  int64_t beta = s->beta[best_alpha(s)];
  uint64_t seen[HOP_CHAIN_MAX];
  uint64_t va = start;
  for (int hop = 0; hop < HOP_CHAIN_MAX; hop++) {
    for (int i = 0; i < hop; i++)
      if (seen[i] == va) return;
    seen[hop] = va;
    allow_cand(REQ_VREAD, va, 0);
    uint64_t value;
    if (!env_load_value(m.asid, va, funct3, &value)) return;
    for (int k = 0; k < 4; k++) {
      if (!pred[k] || k == self) continue;
      const slot_t *o = &e->slot[k];
      i128 target = (i128)alpha_of[best_alpha(o)] * (int64_t)value + o->beta[best_alpha(o)];
      if (fits64(target)) allow_cand(REQ_PF_L2, (uint64_t)target, 1 << 11 | index << 2 | k);
    }
    i128 next = (i128)alpha * (int64_t)value + beta;
    if (!fits64(next)) return;
    va = (uint64_t)next;
  }
}

static void allow_runahead(int index, const link_entry_t *e, const int *pred, const record_t *r, int64_t stride) {
  for (int k = 1; k <= K_RANGE; k++) {
    i128 ahead = (i128)(int64_t)r->va + (i128)k * stride;
    if (!fits64(ahead)) continue;
    allow_cand(REQ_VREAD, (uint64_t)ahead, 0);
    uint64_t value;
    if (!env_load_value(m.asid, (uint64_t)ahead, r->funct3, &value)) continue;
    for (int j = 0; j < 4; j++) {
      if (!pred[j]) continue;
      const slot_t *s = &e->slot[j];
      i128 target = (i128)alpha_of[best_alpha(s)] * (int64_t)value + s->beta[best_alpha(s)];
      if (fits64(target)) allow_cand(REQ_PF_L2, (uint64_t)target, 1 << 11 | index << 2 | j);
    }
  }
}

// expected candidates per link op, over the ops since the last window start
static void op_begin(void) {
  m.op_cand = 0;
  m.op_count++;
  m.op_active = 1;
}

static void op_end(void) {
  if (!m.op_active) return;
  m.op_active = 0;
  if (m.op_count == 1 || m.op_cand < m.op_cand_min) m.op_cand_min = m.op_cand;
  if (m.op_cand > m.op_cand_max) m.op_cand_max = m.op_cand;
}

void mpf_model_op_window(void) {
  m.op_count = 0;
  m.op_cand_min = 0;
  m.op_cand_max = 0;
}

static void link_op(const record_t *r, const verdict_t *v) {
  int index = r->hash & 511;
  link_entry_t *e = &m.link[index];
  const obs_t *self_obs = r->obs.valid && r->obs.hash == r->hash ? &r->obs : NULL;
  if (!e->valid && !self_obs && !ob_holds(&m.ob, r->hash)) return;
  op_begin();
  uint64_t run = op_run_cycle(r);

  // the RTL writes an older lane's observation unless the op bypasses its queue
  if (run > m.cycle + 2)
    for (int i = 0; i < m.ob.count; i++)
      if (m.ob.entry[i].hash == r->hash)
        timed_push(m.freeing, &m.freeing_count, m.ob.entry[i].staged ? ++m.ob_seq : m.ob.entry[i].seq, run);

  link_step_t step;
  link_step(e, &m.ob, r->hash, r->stamp, r->value, self_obs, &step);
  m.counter[CNT_DROP_OB_PURGE] += step.purged;
  if (step.kind != LINK_HIT) {
    m.run[index].active = 0;
    if (step.kind == LINK_ALLOC) m.counter[CNT_LINKS_ALLOCATED]++;
    return;
  }
  const obs_t *applied = step.applied;
  int applied_count = step.applied_count;
  int new_slot = step.new_slot;

  // predictions from the entry as read
  int pred[4] = {0};
  int any_pred = 0;
  int self = -1;
  for (int k = 0; k < 4; k++) {
    const slot_t *s = &e->slot[k];
    if (!s->valid || k == new_slot) continue;
    int best = best_alpha(s);
    if (s->q[best] < 2 || !s->usable[best]) continue;
    int ok = 1;
    for (int i = 0; i < applied_count; i++)
      if (applied[i].consumer == s->consumer && !beta_matches(s, best, applied[i].va, e->last)) ok = 0;
    pred[k] = ok;
    any_pred |= ok;
    if (ok && s->consumer == r->hash && self < 0) self = k;
  }

  for (int k = 0; k < 4; k++) {
    const slot_t *s = &e->slot[k];
    int alpha = best_alpha(s);
    if (pred[k] && e->steady[k] && e->steady_alpha[k] == alpha && e->steady_beta[k] == s->beta[alpha]) {
      e->steady[k]++;
    } else {
      e->steady[k] = pred[k];
      e->steady_alpha[k] = alpha;
      e->steady_beta[k] = s->beta[alpha];
    }
  }

  int runahead_en = (m.ctrl >> 3) & 1;
  int hop_en = (m.ctrl >> 4) & 1;
  int l1_en = (m.ctrl >> 5) & 1;
  int runahead = runahead_en && v->conf && any_pred;
  int hop = hop_en && self >= 0 && !v->conf;
  if (runahead) {
    m.counter[CNT_RUNAHEAD]++;
    m.pc_stat[m.pc_current].runahead++;
    allow_runahead(index, e, pred, r, v->stride);
    m.optional += 5;
  }
  run_step(index, runahead, v->stride);
  if (runahead) need_runahead(index, e, pred, r, v->stride);
  if (hop) {
    m.hop_seen[index] = m.epoch + 1;
    const slot_t *s = &e->slot[self];
    i128 start = (i128)alpha_of[best_alpha(s)] * (int64_t)r->value + s->beta[best_alpha(s)];
    if (fits64(start)) allow_hop_chain(index, e, pred, self, (uint64_t)start, r->funct3);
    m.optional += 4 * 16;
    if (!v->conf) need_hop(index, e, pred, self, r);
  }
  if (v->conf) stride_notice(r, v, runahead);

  if (m.debug) {
    printf("MODEL op cycle %llu hash 0x%04x va 0x%llx value 0x%llx stamp %d last_stamp %d applied %d pred %d%d%d%d conf %d\n",
           (unsigned long long)m.cycle, r->hash, (unsigned long long)r->va, (unsigned long long)r->value, r->stamp,
           e->stamp, applied_count, pred[0], pred[1], pred[2], pred[3], v->conf);
    for (int k = 0; k < 4; k++)
      if (e->slot[k].valid)
        printf("MODEL   slot %d consumer 0x%04x q %d %d %d %d beta %lld %lld\n", k, e->slot[k].consumer, e->slot[k].q[0],
               e->slot[k].q[1], e->slot[k].q[2], e->slot[k].q[3], (long long)e->slot[k].beta[0], (long long)e->slot[k].beta[1]);
    for (int i = 0; i < applied_count; i++)
      printf("MODEL   obs consumer 0x%04x va 0x%llx stamp %d\n", applied[i].consumer, (unsigned long long)applied[i].va,
             applied[i].stamp);
  }

  // direct candidates, one per line, none while CTRL.DIRECT_EN is clear
  int direct_en = (m.ctrl >> 2) & 1;
  uint64_t self_line = 0;
  if (self >= 0) {
    const slot_t *s = &e->slot[self];
    self_line = (uint64_t)((i128)alpha_of[best_alpha(s)] * (int64_t)r->value + s->beta[best_alpha(s)]) >> 6;
  }
  uint64_t lines[4];
  int line_count = 0;
  for (int k = 0; k < 4; k++) {
    if (!pred[k] || !direct_en) continue;
    const slot_t *s = &e->slot[k];
    i128 target = (i128)alpha_of[best_alpha(s)] * (int64_t)r->value + s->beta[best_alpha(s)];
    uint64_t line = (uint64_t)target >> 6;
    int dup = 0;
    for (int i = 0; i < line_count; i++)
      if (lines[i] == line) dup = 1;
    if (dup) continue;
    lines[line_count++] = line;
    int type = l1_en ? REQ_PF_L1 : REQ_PF_L2;
    int pf_id = 1 << 11 | index << 2 | k;
    int hop_line = m.hop_seen[index] == m.epoch + 1 && self >= 0 && line == self_line;
    int back = mpf_acc_disabled(pf_id, (int64_t)m.cycle) &&
               mpf_acc_enabled_at(pf_id, (int64_t)m.cycle) <= (int64_t)m.cycle + DISABLE_CHECK_CYCLES;
    if (runahead || hop_line || back || !fits64(target)) {
      if (fits64(target)) allow_cand(type, (uint64_t)target, pf_id);
      else expect_checked(SRC_DIRECT, type, target, pf_id);
      if (fits64(target)) m.optional++;
    } else {
      expect_checked(SRC_DIRECT, type, target, pf_id);
    }
  }

  // training
  link_train(e, &step);
  m.counter[CNT_OBS_RECOGNIZED] += step.recognized;
  for (int i = 0; i < step.flip_count; i++) m.csel[step.flip[i] & 0xff] ^= 1;
  m.flips += step.flip_count;
}

// retire interface

void mpf_model_reset(void) {
  map_clear(&m.expected);
  map_clear(&m.allowed);
  map_clear(&m.pc_map);
  map_clear(&m.requested);
  map_clear(&m.run_allowance);
  map_clear(&m.stride_lines);
  free(m.bucket);
  free(m.pc_stat);
  free(m.need);
  free(m.ob.entry);
  int epoch = m.epoch;
  memset(&m, 0, sizeof(m));
  m.ob.size = OB_ENTRIES;
  m.ob.instance_max = OB_INSTANCE_MAX;
  m.epoch = epoch + 1;
  m.ctrl = 0x3f;
  m.d = 4;
  m.strict_stride = 1;
  m.k_max = 16;
  m.debug = getenv("MPF_MODEL_DEBUG") != NULL;
  mpf_acc_reset();
  unl_reset();
  shadow_reset();
  if (getenv("MPF_MODEL_OB_CHECK")) shadow_enable();
}

void mpf_model_config(int ctrl, int d, int strict_stride) {
  m.ctrl = ctrl;
  m.d = d < 1 ? 1 : (d > 16 ? 16 : d);
  m.strict_stride = strict_stride;
}

void mpf_model_limits(int k_max) { m.k_max = k_max < 1 ? 1 : (k_max > 16 ? 16 : k_max); }

void mpf_model_context(int asid, int xlat_en) {
  if (xlat_en != m.xlat_en) m.xlat_changed = 1;
  m.asid = asid;
  m.xlat_en = xlat_en;
}

int mpf_model_epoch(void) { return m.epoch; }

// The head of the output queue may still transfer in the cycle of a switch, and nothing of
// the old generation is presented after it.
int mpf_model_min_epoch(int64_t cycle) { return (uint64_t)cycle == m.last_switch ? m.epoch - 1 : m.epoch; }

void mpf_model_group(int64_t cycle, int ctx_switch) {
  m.cycle = (uint64_t)cycle;
  mpf_acc_settle(cycle);
  // A translation level change may meet candidates still in flight. The change is seen with
  // the first group after it, so a test leaves its idle cycles before the change.
  if (m.xlat_changed && m.fate_seen && m.cycle <= m.last_expect_cycle + XLAT_SETTLE_CYCLES) m.xlat_unsure = 1;
  m.xlat_changed = 0;
  if (ctx_switch) {
    m.epoch++;
    m.last_switch = m.cycle;
    dt_clear();
    ob_switch();
    shadow_switch();
    unl_switch();
  }
  m.rec_count = 0;
  m.lane_loads = 0;
  m.group_stamp = m.stamp;
  memset(m.written, 0, sizeof(m.written));
}

void mpf_model_lane(int64_t pc, int insn, int priv, int64_t va, int64_t value) {
  decoded_t d = decode_insn((uint32_t)insn);
  uint16_t hash = pc_hash((uint64_t)pc);
  int user = priv == 0;
  int load = d.cls == INSN_LOAD_INT || d.cls == INSN_LOAD_FP;

  unl_lane((uint64_t)pc, (uint32_t)insn, priv, (uint64_t)va, (uint64_t)value);

  record_t *made = NULL;
  if (load && user) {
    m.counter[CNT_LOADS]++;
    if (m.rec_count < 2) {
      record_t *r = &m.rec[m.rec_count++];
      made = r;
      memset(r, 0, sizeof(*r));
      r->pc = (uint64_t)pc;
      r->hash = hash;
      r->va = (uint64_t)va;
      r->value = (uint64_t)value;
      r->funct3 = d.funct3;
      r->is_int = d.cls == INSN_LOAD_INT;
      r->stamp = m.stamp;
      if (d.rs1) {
        int sel = m.csel[hash & 0xff];
        chain_t *ch = &m.dt[d.rs1][sel];
        if (!ch->valid) ch = &m.dt[d.rs1][sel ^ 1];
        if (ch->valid) {
          r->obs.valid = 1;
          r->obs.hash = ch->hash;
          r->obs.stamp = ch->stamp;
          r->obs.consumer = hash;
          r->obs.va = (uint64_t)va;
        }
      }
      m.counter[CNT_RECORDS]++;
    } else {
      m.counter[CNT_DROP_RECORD]++;
    }
  }

  if (d.rd == 0) return;
  switch (d.cls) {
    case INSN_LOAD_INT:
      memset(m.dt[d.rd], 0, sizeof(m.dt[d.rd]));
      m.written[d.rd] = 1;
      if (user) {
        m.stamp = (m.stamp + 1) & 1023;
        m.dt[d.rd][0].valid = 1;
        m.dt[d.rd][0].hash = hash;
        m.dt[d.rd][0].stamp = m.stamp;
        if (made) made->stamp = m.stamp;
      }
      break;
    case INSN_ALU1:
      dt_merge(d.rd, d.rs1, 0);
      break;
    case INSN_ALU2:
      dt_merge(d.rd, d.rs1, d.rs2);
      break;
    case INSN_NLD:
      memset(m.dt[d.rd], 0, sizeof(m.dt[d.rd]));
      m.written[d.rd] = 1;
      break;
    default:
      break;
  }
}

void mpf_model_group_end(void) {
  // old chains
  int quarter = (m.stamp >> 8) & 3;
  if (quarter != ((m.group_stamp >> 8) & 3)) {
    for (int r = 1; r < 32; r++) {
      for (int c = 0; c < 2; c++)
        if (m.dt[r][c].valid && ((m.dt[r][c].stamp >> 8) & 3) == ((quarter + 2) & 3)) m.dt[r][c].old = 1;
    }
  }

  // The ops of a group free their observations before the group's own observations are
  // written, and an op sees the observation of an older lane of its group, staged beside the
  // buffer. A staged observation that the op takes or purges is never written.
  m.bypass[0] = m.bypass[1] = NULL;
  for (int i = m.rec_count - 1; i >= 0; i--)
    if (m.rec[i].is_int) m.bypass[m.rec[i].hash & 1] = &m.rec[i];
  for (int i = 0; i < m.rec_count; i++) {
    m.pc_current = pc_stat_index(m.rec[i].pc);
    m.pc_stat[m.pc_current].records++;
    if (map_find(&m.requested, line_key(m.epoch, (m.rec[i].va >> 6) & ((1ull << 58) - 1)))) m.pc_stat[m.pc_current].ahead++;
    verdict_t v = stride_step(&m.rec[i]);
    if (v.conf) m.pc_stat[m.pc_current].confident++;
    if (m.rec[i].is_int) {
      link_op(&m.rec[i], &v);
      op_end();
    }
    if (m.rec[i].obs.valid && m.rec[i].obs.hash != m.rec[i].hash) {
      obs_t staged = m.rec[i].obs;
      staged.staged = 1;
      ob_append(&m.ob, &staged);
    }
  }

  shadow_record_t shadow_rec[2];
  for (int i = 0; i < m.rec_count; i++) {
    const record_t *r = &m.rec[i];
    shadow_record_t t = {r->hash, r->stamp, r->value, r->is_int, r->obs.valid, r->obs.hash, r->obs.stamp, r->obs.consumer, r->obs.va};
    shadow_rec[i] = t;
  }
  shadow_group(shadow_rec, m.rec_count);

  timed_trim(m.stale, &m.stale_count, m.cycle + 2);
  timed_trim(m.freeing, &m.freeing_count, m.cycle + 2);
  obs_t staged[2];
  int staged_count = ob_take_staged(&m.ob, staged);
  for (int i = 0; i < staged_count; i++) ob_write(&staged[i]);
}

// results

int64_t mpf_model_counter(int index) {
  if (index < 0 || index >= NUM_CNT) return 0;
  return (int64_t)m.counter[index];
}

enum {
  STAT_EXPECTED = 0,
  STAT_MATCHED = 4,
  STAT_ALLOWED = 8,
  STAT_ALLOWED_MATCHED,
  STAT_L_SET = 12,
  STAT_UNL_CONSUMERS,
  STAT_OPTIONAL,
  STAT_FATE = 16,
  STAT_XLAT_UNSURE = STAT_FATE + NUM_FATE,
  STAT_OP_COUNT,
  STAT_OP_CAND_MIN,
  STAT_OP_CAND_MAX,
  STAT_FLIPS,
};

int64_t mpf_model_stat(int which) {
  if (which >= STAT_EXPECTED && which < STAT_EXPECTED + NUM_SRC) return (int64_t)m.expected_total[which];
  if (which >= STAT_MATCHED && which < STAT_MATCHED + NUM_SRC) return (int64_t)m.expected_matched[which - STAT_MATCHED];
  if (which >= STAT_FATE && which < STAT_FATE + NUM_FATE) return (int64_t)m.fate[which - STAT_FATE];
  switch (which) {
    case STAT_ALLOWED:
      return (int64_t)m.allowed_total;
    case STAT_ALLOWED_MATCHED:
      return (int64_t)m.allowed_matched;
    case STAT_L_SET:
      return (int64_t)unl_l_count();
    case STAT_UNL_CONSUMERS:
      return (int64_t)unl_consumers();
    case STAT_OPTIONAL:
      return (int64_t)m.optional;
    case STAT_XLAT_UNSURE:
      return m.xlat_unsure;
    case STAT_OP_COUNT:
      return (int64_t)m.op_count;
    case STAT_OP_CAND_MIN:
      return (int64_t)m.op_cand_min;
    case STAT_OP_CAND_MAX:
      return (int64_t)m.op_cand_max;
    case STAT_FLIPS:
      return (int64_t)m.flips;
    default:
      return 0;
  }
}

// An expected stride candidate that never issued and met another request of its line at the
// filter was a duplicate of that request.
int mpf_model_pc_count(void) {
  for (int i = 0; i < m.pc_count; i++) m.pc_stat[i].duplicate = 0;
  for (uint64_t i = 0; i < m.bucket_count; i++) {
    const bucket_t *b = &m.bucket[i];
    if (b->src == SRC_STRIDE && b->left && b->duplicate) m.pc_stat[b->pc_index].duplicate += b->left;
  }
  return m.pc_count;
}

enum {
  PC_STAT_PC,
  PC_STAT_RECORDS,
  PC_STAT_CONFIDENT,
  PC_STAT_EXPECTED,
  PC_STAT_MATCHED,
  PC_STAT_ALLOWED_MATCHED,
  PC_STAT_RUNAHEAD,
  PC_STAT_OWN_LINK_MATCHED,
  PC_STAT_DUPLICATE,
  PC_STAT_AHEAD,
};

int64_t mpf_model_pc_stat(int index, int which) {
  if (index < 0 || index >= m.pc_count) return -1;
  const pc_stat_t *p = &m.pc_stat[index];
  switch (which) {
    case PC_STAT_PC:
      return (int64_t)p->pc;
    case PC_STAT_RECORDS:
      return (int64_t)p->records;
    case PC_STAT_CONFIDENT:
      return (int64_t)p->confident;
    case PC_STAT_EXPECTED:
      return (int64_t)p->expected;
    case PC_STAT_MATCHED:
      return (int64_t)p->matched;
    case PC_STAT_ALLOWED_MATCHED:
      return (int64_t)p->allowed_matched;
    case PC_STAT_RUNAHEAD:
      return (int64_t)p->runahead;
    case PC_STAT_OWN_LINK_MATCHED:
      return (int64_t)p->own_link_matched;
    case PC_STAT_DUPLICATE:
      return (int64_t)p->duplicate;
    case PC_STAT_AHEAD:
      return (int64_t)p->ahead;
    default:
      return -1;
  }
}

void mpf_model_dump_missing(int limit) {
  static const char *src_name[NUM_SRC] = {"vread", "chase", "direct", "stride"};
  for (uint64_t i = 0; i < m.bucket_count && limit > 0; i++) {
    bucket_t *b = &m.bucket[i];
    if (!b->left) continue;
    printf("  missing %s type %d va_line 0x%llx pf_id 0x%03x epoch %d from cycle %llu (x%llu)\n", src_name[b->src], b->type,
           (unsigned long long)b->line, b->pf_id, b->epoch, (unsigned long long)b->cycle, (unsigned long long)b->left);
    limit--;
  }
}

// Q (which 0), usable flag (1) or beta (2) of one alpha of a consumer's slot, -1 when the
// producer's entry or the slot is missing
int64_t mpf_model_slot(int64_t producer_pc, int64_t consumer_pc, int alpha_index, int which) {
  uint16_t hash = pc_hash((uint64_t)producer_pc);
  uint16_t consumer = pc_hash((uint64_t)consumer_pc);
  const link_entry_t *e = &m.link[hash & 511];
  if (!e->valid || e->tag != hash >> 9 || alpha_index < 0 || alpha_index > 3) return -1;
  for (int k = 0; k < 4; k++) {
    const slot_t *s = &e->slot[k];
    if (!s->valid || s->consumer != consumer) continue;
    if (which == 0) return s->q[alpha_index];
    if (which == 1) return s->usable[alpha_index];
    return s->beta[alpha_index];
  }
  return -1;
}

// the unbounded buffer check, also on with MPF_MODEL_OB_CHECK set
void mpf_model_ob_check(void) { shadow_enable(); }

int64_t mpf_model_ob_check_stat(int which) { return shadow_stat(which); }

int64_t mpf_model_unl_stat(int which) { return unl_stat(which); }
