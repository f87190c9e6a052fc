#include <stdlib.h>
#include <string.h>

#include "mpf_model.h"

// Two link tables trained from the sized model's records, both with an unbounded observation
// buffer. The second also keeps at most four observations of one producer instance. Since an
// op applies at most four, the newest first, the two must train the same tables.

#define SHADOW_INSTANCE_MAX 4

typedef struct {
  uint64_t id;
  uint16_t stamp;
  uint16_t consumer;
  uint64_t va;
} shadow_obs_t;

typedef struct {
  shadow_obs_t *item;
  int count;
  int size;
} shadow_list_t;

typedef struct {
  int valid;
  uint16_t consumer;
  int64_t beta[4];
  int usable[4];
  int q[4];
} shadow_slot_t;

typedef struct {
  int valid;
  uint16_t tag;
  uint64_t last;
  uint16_t stamp;
  int hyst;
  shadow_slot_t slot[4];
} shadow_entry_t;

typedef struct {
  shadow_entry_t link[512];
  shadow_list_t pending[65536];
  uint64_t taken[4];
  int taken_count;
  uint64_t superseded;
} shadow_t;

static shadow_t *shadow[2];
static int shadow_on;
static uint64_t shadow_ops;
static uint64_t shadow_taken_diff;
static uint64_t shadow_entry_diff;
static uint64_t shadow_next_id;

static const int shadow_alpha[4] = {1, 2, 4, 8};

static int shadow_fits48(i128 x) { return x > -((i128)1 << 47) && x < ((i128)1 << 47); }

static void list_remove(shadow_list_t *list, int index) {
  memmove(&list->item[index], &list->item[index + 1], (size_t)(list->count - index - 1) * sizeof(shadow_obs_t));
  list->count--;
}

static void list_append(shadow_list_t *list, const shadow_obs_t *o) {
  if (list->count == list->size) {
    list->size = list->size ? list->size * 2 : 8;
    list->item = (shadow_obs_t *)realloc(list->item, (size_t)list->size * sizeof(shadow_obs_t));
  }
  list->item[list->count++] = *o;
}

static void shadow_free(shadow_t *s) {
  if (!s) return;
  for (int h = 0; h < 65536; h++) free(s->pending[h].item);
  free(s);
}

void shadow_reset(void) {
  for (int v = 0; v < 2; v++) {
    shadow_free(shadow[v]);
    shadow[v] = NULL;
  }
  shadow_on = 0;
  shadow_ops = 0;
  shadow_taken_diff = 0;
  shadow_entry_diff = 0;
  shadow_next_id = 0;
}

void shadow_enable(void) {
  if (shadow_on) return;
  for (int v = 0; v < 2; v++) shadow[v] = (shadow_t *)calloc(1, sizeof(shadow_t));
  shadow_on = 1;
}

void shadow_switch(void) {
  if (!shadow_on) return;
  for (int v = 0; v < 2; v++)
    for (int h = 0; h < 65536; h++) shadow[v]->pending[h].count = 0;
}

static void shadow_insert(shadow_t *s, int limited, uint16_t hash, const shadow_obs_t *o) {
  shadow_list_t *list = &s->pending[hash];
  int grows = 1;
  for (int i = 0; i < list->count; i++)
    if (list->item[i].stamp == o->stamp && list->item[i].consumer == o->consumer) {
      list_remove(list, i);
      grows = 0;
      break;
    }
  if (grows && limited) {
    int oldest = -1;
    int count = 0;
    for (int i = 0; i < list->count; i++)
      if (list->item[i].stamp == o->stamp) {
        if (oldest < 0) oldest = i;
        count++;
      }
    if (count >= SHADOW_INSTANCE_MAX) {
      list_remove(list, oldest);
      s->superseded++;
    }
  }
  list_append(list, o);
}

static int shadow_best(const shadow_slot_t *slot) {
  int best = 0;
  for (int i = 1; i < 4; i++)
    if (slot->q[i] > slot->q[best]) best = i;
  return best;
}

static void shadow_apply(shadow_entry_t *e, const shadow_obs_t *o, int index) {
  shadow_slot_t *slot = &e->slot[index];
  int fresh = !(slot->valid && slot->consumer == o->consumer);
  for (int i = 0; i < 4; i++) {
    i128 beta = (i128)(int64_t)o->va - (i128)shadow_alpha[i] * (int64_t)e->last;
    int usable = shadow_fits48(beta);
    if (!fresh && usable && slot->usable[i] && slot->beta[i] == (int64_t)beta) {
      if (slot->q[i] < 3) slot->q[i]++;
      continue;
    }
    slot->q[i] = (fresh || !usable) ? 0 : (slot->q[i] > 0 ? slot->q[i] - 1 : 0);
    slot->beta[i] = usable ? (int64_t)beta : 0;
    slot->usable[i] = usable;
  }
  slot->valid = 1;
  slot->consumer = o->consumer;
}

// One op with the link rules of the sized model. The staged observation of the older lane of
// the group is visible, and it is consumed when the op takes or purges it.
static int shadow_op(shadow_t *s, const shadow_record_t *r, const shadow_obs_t *self, shadow_obs_t *staged,
                      int *staged_live, uint16_t staged_hash) {
  int index = r->hash & 511;
  uint16_t tag = r->hash >> 9;
  shadow_entry_t *e = &s->link[index];
  shadow_list_t *list = &s->pending[r->hash];
  int staged_visible = *staged_live && staged_hash == r->hash;
  int pending = self != NULL || list->count > 0 || staged_visible;
  s->taken_count = 0;
  if (!e->valid && !pending) return 0;
  if (!e->valid || e->tag != tag) {
    if (!pending) return 1;
    list->count = 0;
    if (staged_visible) *staged_live = 0;
    if (e->valid && e->hyst) {
      e->hyst = 0;
      return 1;
    }
    memset(e, 0, sizeof(*e));
    e->valid = 1;
    e->tag = tag;
    e->last = r->value;
    e->stamp = r->stamp;
    return 1;
  }

  shadow_obs_t taken[4];
  int count = 0;
  if (self) taken[count++] = *self;
  if (staged_visible && count < 4) taken[count++] = *staged;
  for (int i = list->count - 1; i >= 0 && count < 4; i--) taken[count++] = list->item[i];
  list->count = 0;
  if (staged_visible) *staged_live = 0;

  int new_slot = -1;
  int used[4] = {0};
  for (int i = 0; i < count; i++) {
    if (taken[i].stamp != e->stamp) continue;
    int slot = -1;
    for (int k = 0; k < 4; k++)
      if (e->slot[k].valid && e->slot[k].consumer == taken[i].consumer) slot = k;
    if (slot < 0) {
      if (new_slot >= 0) continue;
      for (int k = 0; k < 4 && slot < 0; k++)
        if (!e->slot[k].valid && !used[k]) slot = k;
      if (slot < 0)
        for (int k = 0; k < 4; k++)
          if (!used[k] && (slot < 0 || e->slot[k].q[shadow_best(&e->slot[k])] < e->slot[slot].q[shadow_best(&e->slot[slot])]))
            slot = k;
      if (slot < 0) continue;
      new_slot = slot;
    }
    used[slot] = 1;
    s->taken[s->taken_count++] = taken[i].id;
    shadow_apply(e, &taken[i], slot);
  }
  e->hyst = 0;
  for (int k = 0; k < 4; k++)
    if (e->slot[k].valid && e->slot[k].q[shadow_best(&e->slot[k])] >= 2) e->hyst = 1;
  e->last = r->value;
  e->stamp = r->stamp;
  return 1;
}

static int entry_differs(const shadow_entry_t *a, const shadow_entry_t *b) {
  if (a->valid != b->valid) return 1;
  if (!a->valid) return 0;
  if (a->tag != b->tag || a->last != b->last || a->stamp != b->stamp || a->hyst != b->hyst) return 1;
  for (int k = 0; k < 4; k++) {
    const shadow_slot_t *x = &a->slot[k];
    const shadow_slot_t *y = &b->slot[k];
    if (x->valid != y->valid) return 1;
    if (!x->valid) continue;
    if (x->consumer != y->consumer) return 1;
    for (int i = 0; i < 4; i++)
      if (x->q[i] != y->q[i] || x->usable[i] != y->usable[i] || x->beta[i] != y->beta[i]) return 1;
  }
  return 0;
}

// The ops of a group run before its observations are written, as in the sized model.
void shadow_group(const shadow_record_t *rec, int count) {
  if (!shadow_on) return;
  shadow_obs_t obs[2];
  int live[2][2] = {{0, 0}, {0, 0}};
  for (int i = 0; i < count; i++) {
    obs[i].id = ++shadow_next_id;
    obs[i].stamp = rec[i].obs_stamp;
    obs[i].consumer = rec[i].obs_consumer;
    obs[i].va = rec[i].obs_va;
    int buffered = rec[i].obs_valid && rec[i].obs_hash != rec[i].hash;
    live[0][i] = live[1][i] = buffered;
  }
  for (int i = 0; i < count; i++) {
    if (!rec[i].is_int) continue;
    const shadow_obs_t *self = rec[i].obs_valid && rec[i].obs_hash == rec[i].hash ? &obs[i] : NULL;
    int made = 0;
    for (int v = 0; v < 2; v++) {
      int none = 0;
      int *staged_live = i > 0 ? &live[v][0] : &none;
      made |= shadow_op(shadow[v], &rec[i], self, &obs[0], staged_live, rec[0].obs_hash);
    }
    if (!made) continue;
    shadow_ops++;
    int same = shadow[0]->taken_count == shadow[1]->taken_count;
    for (int k = 0; same && k < shadow[0]->taken_count; k++)
      if (shadow[0]->taken[k] != shadow[1]->taken[k]) same = 0;
    if (!same) shadow_taken_diff++;
    if (entry_differs(&shadow[0]->link[rec[i].hash & 511], &shadow[1]->link[rec[i].hash & 511])) shadow_entry_diff++;
  }
  for (int i = 0; i < count; i++)
    for (int v = 0; v < 2; v++)
      if (live[v][i]) shadow_insert(shadow[v], v, rec[i].obs_hash, &obs[i]);
}

int64_t shadow_stat(int which) {
  if (!shadow_on) return -1;
  switch (which) {
    case 0:
      return (int64_t)shadow_ops;
    case 1:
      return (int64_t)shadow_taken_diff;
    case 2:
      return (int64_t)shadow_entry_diff;
    case 3: {
      int64_t differ = 0;
      for (int k = 0; k < 512; k++) differ += entry_differs(&shadow[0]->link[k], &shadow[1]->link[k]);
      return differ;
    }
    case 4:
      return (int64_t)shadow[1]->superseded;
    default:
      return -1;
  }
}
