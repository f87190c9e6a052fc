#ifndef MPF_MODEL_H
#define MPF_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef __int128 i128;

// page flags, shared with the testbench
#define PAGE_R 0x01
#define PAGE_X 0x02
#define PAGE_U 0x04
#define PAGE_C 0x08
#define PAGE_FAULT 0x10

#define REQ_PF_L2 0
#define REQ_PF_L1 1
#define REQ_VREAD 2

#define MATCH_NONE 0
#define MATCH_EXPECTED 1
#define MATCH_ALLOWED 2

// counter indices, as in rtl/mpf_defs.vh
#define CNT_DROP_RECORD 0
#define CNT_DROP_OB_EXPIRE 1
#define CNT_DROP_OB_PURGE 2
#define CNT_OB_SUPERSEDED 4
#define CNT_LOADS 33
#define CNT_RECORDS 34
#define CNT_OBS_RECOGNIZED 35
#define CNT_LINKS_ALLOCATED 36
#define CNT_RUNAHEAD 37
#define NUM_CNT 45

// open-addressed map from a non-zero 64-bit key to a 64-bit value
typedef struct {
  uint64_t *keys;
  uint64_t *values;
  uint64_t size;
  uint64_t used;
} map_t;

void map_clear(map_t *map);
uint64_t *map_find(map_t *map, uint64_t key);
uint64_t *map_insert(map_t *map, uint64_t key);
uint64_t mix64(uint64_t x);

// instruction classes
enum {
  INSN_OTHER,
  INSN_LOAD_INT,
  INSN_LOAD_FP,
  INSN_ALU1,
  INSN_ALU2,
  INSN_NLD,
};

typedef struct {
  int cls;
  int rd;
  int rs1;
  int rs2;
  int funct3;
} decoded_t;

decoded_t decode_insn(uint32_t insn);
uint16_t pc_hash(uint64_t pc);

// environment
int env_translate(int asid, uint64_t va, uint64_t *pa, int *flags);
uint64_t env_read64(uint64_t pa);
int env_load_value(int asid, uint64_t va, int funct3, uint64_t *value);

// unlimited model, driven alongside the sized one
void unl_reset(void);
void unl_switch(void);
void unl_lane(uint64_t pc, uint32_t insn, int priv, uint64_t va, uint64_t value);
uint64_t unl_l_count(void);
uint64_t unl_consumers(void);
int64_t unl_stat(int which);

// link table and observation buffer, shared by the model and the unbounded buffer check
typedef struct {
  int valid;
  uint16_t hash;
  uint16_t stamp;
  uint16_t consumer;
  uint64_t va;
  int staged;
  uint64_t seq;
} obs_t;

// observations in program order; size 0 means unbounded, instance_max 0 no limit per instance
typedef struct {
  obs_t *entry;
  int count;
  int allocated;
  int size;
  int instance_max;
} ob_t;

enum { OB_GREW, OB_REPLACED, OB_SUPERSEDED, OB_EXPIRED };

void ob_append(ob_t *ob, const obs_t *o);
void ob_remove(ob_t *ob, int index);
int ob_holds(const ob_t *ob, uint16_t hash);
int ob_insert(ob_t *ob, const obs_t *o);
int ob_take_staged(ob_t *ob, obs_t *staged);

typedef struct {
  int valid;
  uint16_t consumer;
  int64_t beta[4];
  int usable[4];
  int q[4];
} slot_t;

typedef struct {
  int valid;
  uint16_t tag;
  uint64_t last;
  uint16_t stamp;
  int hyst;
  slot_t slot[4];
  int steady[4];
  int steady_alpha[4];
  int64_t steady_beta[4];
} link_entry_t;

enum { LINK_NONE, LINK_SKIP, LINK_HYST, LINK_ALLOC, LINK_HIT };

// one producer op: what it found, applied and purged, then what training reported
typedef struct {
  int kind;
  uint16_t stamp;
  uint64_t value;
  obs_t applied[4];
  int applied_slot[4];
  int applied_count;
  int new_slot;
  int purged;
  int recognized;
  uint16_t flip[4];
  int flip_count;
} link_step_t;

int best_alpha(const slot_t *s);
int link_step(link_entry_t *e, ob_t *ob, uint16_t hash, uint16_t stamp, uint64_t value, const obs_t *self,
              link_step_t *step);
void link_train(link_entry_t *e, link_step_t *step);

// link tables trained with an unbounded observation buffer, with and without the limit per
// producer instance
typedef struct {
  uint16_t hash;
  uint16_t stamp;
  uint64_t value;
  int is_int;
  int obs_valid;
  uint16_t obs_hash;
  uint16_t obs_stamp;
  uint16_t obs_consumer;
  uint64_t obs_va;
} shadow_record_t;

void shadow_reset(void);
void shadow_enable(void);
void shadow_switch(void);
void shadow_group(const shadow_record_t *rec, int count);
int64_t shadow_stat(int which);

// functions called from the testbench
void mpf_env_clear(int seed);
void mpf_env_map(int asid, int64_t vpn, int64_t ppn, int flags);
int mpf_env_walk(int asid, int64_t vpn, int64_t *ppn, int *flags);
int mpf_env_reverse(int asid, int64_t ppn, int64_t *vpn, int *flags);
int64_t mpf_env_read64(int64_t pa);
void mpf_env_write64(int64_t pa, int64_t data);
int mpf_env_write_va(int asid, int64_t va, int64_t data);
void mpf_model_reset(void);
void mpf_model_config(int ctrl, int d, int strict_stride);
void mpf_model_limits(int k_max);
void mpf_model_context(int asid, int xlat_en);
int mpf_model_epoch(void);
int mpf_model_min_epoch(int64_t cycle);
void mpf_model_group(int64_t cycle, int ctx_switch);
void mpf_model_lane(int64_t pc, int insn, int priv, int64_t va, int64_t value);
void mpf_model_group_end(void);
int mpf_model_match(int min_epoch, int type, int64_t va_line, int pf_id);
int64_t mpf_model_counter(int index);
int64_t mpf_model_stat(int which);
void mpf_model_dump_missing(int limit);
int mpf_model_pc_count(void);
int64_t mpf_model_pc_stat(int index, int which);
void mpf_model_op_window(void);
int mpf_model_chase_take(int64_t *va, int *kind, int *pf_id);
int64_t mpf_model_chase_op(void);
int64_t mpf_model_chase_info(int which);
int64_t mpf_model_run_allowance(int64_t run);
int64_t mpf_model_slot(int64_t producer_pc, int64_t consumer_pc, int alpha_index, int which);

// accuracy monitor, driven by the requests and feedback seen at the ports
void mpf_acc_reset(void);
void mpf_acc_issue(int64_t cycle, int type, int pf_id);
void mpf_acc_feedback(int64_t cycle, int pf_id);
void mpf_acc_write(int64_t cycle, int address, int data);
void mpf_acc_settle(int64_t cycle);
int mpf_acc_k_limit(int64_t cycle);
int mpf_acc_d_limit(int64_t cycle);
int64_t mpf_acc_limit_change(int64_t cycle);
int mpf_acc_disabled(int pf_id, int64_t cycle);
int64_t mpf_acc_enabled_at(int pf_id, int64_t cycle);
int mpf_acc_disabled_within(int pf_id, int64_t from, int64_t to);
int mpf_acc_index_disabled_within(int index, int64_t from, int64_t to);
int64_t mpf_acc_stat(int which);
void model_acc_limits_changed(int64_t from);
void model_acc_link_disabled(int tag, int64_t from);

// regression floors of the memory-timing replay
double mpf_timing_floor(const char *trace, int which);

void mpf_model_ob_check(void);
int64_t mpf_model_ob_check_stat(int which);
int64_t mpf_model_unl_stat(int which);

#ifdef __cplusplus
}
#endif

#endif
