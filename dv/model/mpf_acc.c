#include <stdlib.h>
#include <string.h>

#include "mpf_model.h"

#define ACC_ENTRIES 64
#define ACC_WINDOW 16
#define ACC_SETTLE 256
#define ACC_EPOCH 512
#define ACC_USEFUL_MAX 31
#define ACC_EPOCH_USEFUL_MAX 1023
#define ACC_LIMIT_MAX 16

#define REG_LIMITS 0x004
#define REG_THRESH 0x008
#define REG_REENABLE 0x00c

enum { LINK_FREE, LINK_OPEN, LINK_SETTLE, LINK_DISABLED };

typedef struct {
  int state;
  int tag;
  int issued;
  int useful;
  int64_t last_issue;
  int64_t disabled_from;
  int64_t disabled_to;
  int idle_mark;
  int64_t idle_cycle;
} acc_link_t;

// disabled intervals in cycles as seen on s_dis_disabled, [from, to)
typedef struct {
  int tag;
  int64_t from;
  int64_t to;
} acc_interval_t;

// limit outputs from a cycle on
typedef struct {
  int64_t from;
  int k;
  int d;
} acc_limits_t;

static struct {
  int k_max;
  int d_max;
  int link_thresh;
  int low;
  int high;
  int reenable;

  acc_link_t link[ACC_ENTRIES];
  int pointer;
  int epoch_issued;
  int epoch_useful;

  acc_limits_t *limits;
  int limit_count;
  int limit_size;
  acc_interval_t *off;
  int off_count;
  int off_size;
  int64_t now;
  int epochs;
  int halvings;
  int raises;
  int64_t taken;
  int64_t untracked;
} a;

// The epoch ends after an entry was taken, its link last issued or its window last started
// are counted from that cycle, and one in the same cycle does not count.
static void mark_busy(acc_link_t *e, int64_t cycle) {
  e->idle_mark = a.epochs;
  e->idle_cycle = cycle;
}

static int idle(const acc_link_t *e) { return e->state == LINK_OPEN && a.epochs - e->idle_mark >= 2; }

static int clamp_limit(int value) { return value < 1 ? 1 : (value > ACC_LIMIT_MAX ? ACC_LIMIT_MAX : value); }

static void push_limits(int64_t from, int k, int d) {
  if (a.limit_count && a.limits[a.limit_count - 1].k == k && a.limits[a.limit_count - 1].d == d) return;
  if (a.limit_count && a.limits[a.limit_count - 1].from >= from) {
    a.limits[a.limit_count - 1].k = k;
    a.limits[a.limit_count - 1].d = d;
  } else {
    if (a.limit_count == a.limit_size) {
      a.limit_size = a.limit_size ? 2 * a.limit_size : 64;
      a.limits = (acc_limits_t *)realloc(a.limits, (size_t)a.limit_size * sizeof(acc_limits_t));
    }
    a.limits[a.limit_count].from = from;
    a.limits[a.limit_count].k = k;
    a.limits[a.limit_count++].d = d;
  }
  model_acc_limits_changed(from);
}

static const acc_limits_t *limits_at(int64_t cycle) {
  for (int i = a.limit_count - 1; i > 0; i--)
    if (a.limits[i].from <= cycle) return &a.limits[i];
  return &a.limits[0];
}

void mpf_acc_reset(void) {
  free(a.limits);
  free(a.off);
  memset(&a, 0, sizeof(a));
  a.k_max = 16;
  a.d_max = 4;
  a.link_thresh = 2;
  a.low = 64;
  a.high = 160;
  a.reenable = 0xffff;
  a.limit_count = 0;
  a.limits = (acc_limits_t *)malloc(64 * sizeof(acc_limits_t));
  a.limit_size = 64;
  a.limits[0].from = 0;
  a.limits[0].k = ACC_LIMIT_MAX < a.k_max ? ACC_LIMIT_MAX : a.k_max;
  a.limits[0].d = ACC_LIMIT_MAX < a.d_max ? ACC_LIMIT_MAX : a.d_max;
  a.limit_count = 1;
}

// Verdicts and re-enables up to the state that a port event of this cycle meets, which is
// the table as registered one cycle later.
static void advance(int64_t cycle) {
  for (int i = 0; i < ACC_ENTRIES; i++) {
    acc_link_t *e = &a.link[i];
    if (e->state == LINK_SETTLE && e->last_issue + ACC_SETTLE < cycle) {
      if (e->useful < a.link_thresh) {
        e->state = LINK_DISABLED;
        e->disabled_from = e->last_issue + 2 + ACC_SETTLE;
        e->disabled_to = e->disabled_from + (a.reenable ? a.reenable : 1);
        if (a.off_count == a.off_size) {
          a.off_size = a.off_size ? 2 * a.off_size : 64;
          a.off = (acc_interval_t *)realloc(a.off, (size_t)a.off_size * sizeof(acc_interval_t));
        }
        a.off[a.off_count].tag = e->tag;
        a.off[a.off_count].from = e->disabled_from;
        a.off[a.off_count++].to = e->disabled_to;
        model_acc_link_disabled(e->tag, e->disabled_from);
      } else {
        e->state = LINK_OPEN;
        mark_busy(e, e->last_issue + ACC_SETTLE + 1);
      }
      e->issued = 0;
      e->useful = 0;
    }
    if (e->state == LINK_DISABLED && e->disabled_to - 1 <= cycle) {
      e->state = LINK_OPEN;
      e->issued = 0;
      e->useful = 0;
      mark_busy(e, e->disabled_to - 1);
    }
  }
  a.now = cycle;
}

static int find_link(int tag) {
  for (int i = 0; i < ACC_ENTRIES; i++)
    if (a.link[i].state != LINK_FREE && a.link[i].tag == tag) return i;
  return -1;
}

// feedback of one cycle comes before its issue, so useful events in the cycle of the 512th
// issue belong to the closing epoch
void mpf_acc_feedback(int64_t cycle, int pf_id) {
  advance(cycle);
  if (a.epoch_useful < ACC_EPOCH_USEFUL_MAX) a.epoch_useful++;
  if (!((pf_id >> 11) & 1)) return;
  int i = find_link(pf_id & 0x7ff);
  if (i < 0 || a.link[i].state == LINK_DISABLED) return;
  if (a.link[i].useful < ACC_USEFUL_MAX) a.link[i].useful++;
}

void mpf_acc_issue(int64_t cycle, int type, int pf_id) {
  if (type != REQ_PF_L2 && type != REQ_PF_L1) return;
  advance(cycle);

  if ((pf_id >> 11) & 1) {
    int tag = pf_id & 0x7ff;
    int i = find_link(tag);
    // a free entry first, else an idle one round robin, never one settling or disabled
    if (i < 0) {
      for (int k = 0; k < ACC_ENTRIES && i < 0; k++)
        if (a.link[k].state == LINK_FREE) i = k;
      if (i < 0) {
        for (int step = 0; step < ACC_ENTRIES && i < 0; step++) {
          int k = (a.pointer + step) % ACC_ENTRIES;
          if (idle(&a.link[k])) i = k;
        }
        if (i >= 0) a.pointer = (i + 1) % ACC_ENTRIES;
      }
      if (i >= 0) {
        memset(&a.link[i], 0, sizeof(a.link[i]));
        a.link[i].state = LINK_OPEN;
        a.link[i].tag = tag;
        a.link[i].issued = 1;
        mark_busy(&a.link[i], cycle);
        a.taken++;
      } else {
        a.untracked++;
      }
    } else if (a.link[i].state == LINK_OPEN) {
      mark_busy(&a.link[i], cycle);
      if (++a.link[i].issued == ACC_WINDOW) {
        a.link[i].state = LINK_SETTLE;
        a.link[i].last_issue = cycle;
      }
    }
  }

  if (++a.epoch_issued == ACC_EPOCH) {
    const acc_limits_t *now = limits_at(cycle + 1);
    int k = now->k;
    int d = now->d;
    if (a.epoch_useful * 256 < a.low * ACC_EPOCH) {
      k = k > 1 ? k >> 1 : 1;
      d = d > 1 ? d >> 1 : 1;
      a.halvings++;
    } else if (a.epoch_useful * 256 > a.high * ACC_EPOCH) {
      k = k < a.k_max ? k + 1 : a.k_max;
      d = d < a.d_max ? d + 1 : a.d_max;
      a.raises++;
    }
    a.epochs++;
    for (int i = 0; i < ACC_ENTRIES; i++)
      if (a.link[i].idle_cycle == cycle) a.link[i].idle_mark = a.epochs;
    push_limits(cycle + 2, k, d);
    a.epoch_issued = 0;
    a.epoch_useful = 0;
  }
}

// A register write ending in cycle w reaches the limit outputs in cycle w + 1. A lowered
// maximum lowers the limit at once, and a raised one does not raise it.
void mpf_acc_write(int64_t cycle, int address, int data) {
  advance(cycle);
  if (address == REG_LIMITS) {
    a.k_max = clamp_limit(data & 0x1f);
    a.d_max = clamp_limit((data >> 8) & 0x1f);
    const acc_limits_t *now = limits_at(cycle + 1);
    int k = now->k < a.k_max ? now->k : a.k_max;
    int d = now->d < a.d_max ? now->d : a.d_max;
    push_limits(cycle + 1, k, d);
  } else if (address == REG_THRESH) {
    a.link_thresh = data & 0x1f;
    a.low = (data >> 8) & 0xff;
    a.high = (data >> 16) & 0xff;
  } else if (address == REG_REENABLE) {
    a.reenable = data & 0xfffff;
  }
}

int mpf_acc_k_limit(int64_t cycle) { return limits_at(cycle)->k; }

int mpf_acc_d_limit(int64_t cycle) { return limits_at(cycle)->d; }

// the last cycle at or before this one in which either limit changed
int64_t mpf_acc_limit_change(int64_t cycle) {
  for (int i = a.limit_count - 1; i > 0; i--)
    if (a.limits[i].from <= cycle) return a.limits[i].from;
  return -1;
}

// disabled in the given cycle, as s_dis_disabled answers for the link
int mpf_acc_disabled(int pf_id, int64_t cycle) {
  if (!((pf_id >> 11) & 1)) return 0;
  int tag = pf_id & 0x7ff;
  for (int i = a.off_count - 1; i >= 0; i--)
    if (a.off[i].tag == tag && a.off[i].from <= cycle && cycle < a.off[i].to) return 1;
  return 0;
}

// the first cycle from which a link disabled in this cycle is enabled again
int64_t mpf_acc_enabled_at(int pf_id, int64_t cycle) {
  int tag = pf_id & 0x7ff;
  for (int i = a.off_count - 1; i >= 0; i--)
    if (a.off[i].tag == tag && a.off[i].from <= cycle && cycle < a.off[i].to) return a.off[i].to;
  return cycle;
}

void mpf_acc_settle(int64_t cycle) { advance(cycle); }

// disabled in any cycle of [from, to]
int mpf_acc_disabled_within(int pf_id, int64_t from, int64_t to) {
  if (!((pf_id >> 11) & 1)) return 0;
  int tag = pf_id & 0x7ff;
  for (int i = a.off_count - 1; i >= 0; i--)
    if (a.off[i].tag == tag && a.off[i].from <= to && from < a.off[i].to) return 1;
  return 0;
}

int mpf_acc_index_disabled_within(int index, int64_t from, int64_t to) {
  for (int slot = 0; slot < 4; slot++)
    if (mpf_acc_disabled_within(1 << 11 | index << 2 | slot, from, to)) return 1;
  return 0;
}

int64_t mpf_acc_stat(int which) {
  switch (which) {
    case 0:
      return a.epochs;
    case 1:
      return a.halvings;
    case 2:
      return a.raises;
    case 3:
      return a.off_count;
    case 4:
      return limits_at(a.now)->k;
    case 5:
      return limits_at(a.now)->d;
    case 6:
      return a.taken;
    case 7:
      return a.untracked;
    default:
      return -1;
  }
}
