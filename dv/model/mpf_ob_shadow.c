#include <stdlib.h>
#include <string.h>

#include "mpf_model.h"

// Two link tables trained from the sized model's records with the model's own op, both with an
// unbounded observation buffer. The second also keeps at most four observations of one
// producer instance. Since an op applies at most four observations of one instance, the
// newest first, the two must train the same tables.

#define SHADOW_INSTANCE_MAX 4

typedef struct {
  link_entry_t link[512];
  ob_t ob;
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

static void shadow_free(shadow_t *s) {
  if (!s) return;
  free(s->ob.entry);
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
  for (int v = 0; v < 2; v++) {
    shadow[v] = (shadow_t *)calloc(1, sizeof(shadow_t));
    shadow[v]->ob.instance_max = v ? SHADOW_INSTANCE_MAX : 0;
  }
  shadow_on = 1;
}

void shadow_switch(void) {
  if (!shadow_on) return;
  for (int v = 0; v < 2; v++) shadow[v]->ob.count = 0;
}

static int shadow_op(shadow_t *s, const shadow_record_t *r, const obs_t *self) {
  link_step_t step;
  link_entry_t *e = &s->link[r->hash & 511];
  s->taken_count = 0;
  if (link_step(e, &s->ob, r->hash, r->stamp, r->value, self, &step) == LINK_NONE) return 0;
  if (step.kind != LINK_HIT) return 1;
  for (int i = 0; i < step.applied_count; i++) s->taken[s->taken_count++] = step.applied[i].seq;
  link_train(e, &step);
  return 1;
}

static int entry_differs(const link_entry_t *a, const link_entry_t *b) {
  if (a->valid != b->valid) return 1;
  if (!a->valid) return 0;
  if (a->tag != b->tag || a->last != b->last || a->stamp != b->stamp || a->hyst != b->hyst) return 1;
  for (int k = 0; k < 4; k++) {
    const slot_t *x = &a->slot[k];
    const slot_t *y = &b->slot[k];
    if (x->valid != y->valid) return 1;
    if (!x->valid) continue;
    if (x->consumer != y->consumer) return 1;
    for (int i = 0; i < 4; i++)
      if (x->q[i] != y->q[i] || x->usable[i] != y->usable[i] || x->beta[i] != y->beta[i]) return 1;
  }
  return 0;
}

// The ops of a group run before its observations are written, as in the sized model, and an
// op sees the observation of an older lane of its group staged beside the buffer.
void shadow_group(const shadow_record_t *rec, int count) {
  if (!shadow_on) return;
  obs_t obs[2];
  for (int i = 0; i < count; i++) {
    memset(&obs[i], 0, sizeof(obs[i]));
    obs[i].valid = rec[i].obs_valid;
    obs[i].hash = rec[i].obs_hash;
    obs[i].stamp = rec[i].obs_stamp;
    obs[i].consumer = rec[i].obs_consumer;
    obs[i].va = rec[i].obs_va;
    obs[i].seq = ++shadow_next_id;
  }
  for (int i = 0; i < count; i++) {
    if (rec[i].is_int) {
      const obs_t *self = rec[i].obs_valid && rec[i].obs_hash == rec[i].hash ? &obs[i] : NULL;
      int made = 0;
      for (int v = 0; v < 2; v++) made |= shadow_op(shadow[v], &rec[i], self);
      if (made) {
        shadow_ops++;
        int same = shadow[0]->taken_count == shadow[1]->taken_count;
        for (int k = 0; same && k < shadow[0]->taken_count; k++)
          if (shadow[0]->taken[k] != shadow[1]->taken[k]) same = 0;
        if (!same) shadow_taken_diff++;
        if (entry_differs(&shadow[0]->link[rec[i].hash & 511], &shadow[1]->link[rec[i].hash & 511])) shadow_entry_diff++;
      }
    }
    if (rec[i].obs_valid && rec[i].obs_hash != rec[i].hash) {
      obs[i].staged = 1;
      for (int v = 0; v < 2; v++) ob_append(&shadow[v]->ob, &obs[i]);
    }
  }
  for (int v = 0; v < 2; v++) {
    obs_t staged[2];
    int staged_count = ob_take_staged(&shadow[v]->ob, staged);
    for (int i = 0; i < staged_count; i++)
      if (ob_insert(&shadow[v]->ob, &staged[i]) == OB_SUPERSEDED) shadow[v]->superseded++;
  }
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
