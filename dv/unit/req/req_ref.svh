// Cycle reference of mpf_req, written from the request-path sections of
// interface.rst and from req.rst. It sees the same inputs as the unit and
// predicts every output for the next cycle.

typedef struct {
  int unsigned kind;
  bit [`MPF_PA_LINE_W-1:0] line;
  int unsigned tag;
  bit [`MPF_PF_ID_W-1:0] pf_id;
} ref_req_t;

typedef struct {
  bit [`MPF_PA_LINE_W-1:0] line;
  bit read;
} ref_entry_t;

typedef struct {
  bit valid;
  bit issued;
  bit stale;
  bit [`MPF_PA_LINE_W-1:0] pa;
  bit [`MPF_VA_LINE_W-1:0] va;
} ref_read_t;

typedef struct {
  int unsigned state;
  int unsigned read;
  int unsigned slot;
  int unsigned word;
  bit [`MPF_CHASE_GEN_W-1:0] gen;
  int unsigned reason;
  bit full;
} ref_waiter_t;

localparam int RefIdle = 0;
localparam int RefRead = 1;
localparam int RefWord = 2;
localparam int RefNote = 3;

// state
ref_entry_t ref_window[$];
ref_req_t ref_queue[$];
ref_read_t ref_reads[`MPF_ORT_ENTRIES];
bit ref_slot_valid[`MPF_VBUF_ENTRIES];
bit [`MPF_PA_LINE_W-1:0] ref_slot_pa[`MPF_VBUF_ENTRIES];
bit [`MPF_VA_LINE_W-1:0] ref_slot_va[`MPF_VBUF_ENTRIES];
bit [`MPF_LINE_W-1:0] ref_slot_data[`MPF_VBUF_ENTRIES];
int unsigned ref_slot_ptr;
ref_waiter_t ref_wait[`MPF_CHASE_ENTRIES];
int unsigned ref_word_ptr;
int unsigned ref_note_ptr;
bit [`MPF_TGEN_W-1:0] ref_tgen_last;

// Lookups and answers reach the waiters one cycle later. These hold them.
bit ref_join_valid;
int unsigned ref_join_owner;
ref_waiter_t ref_join_wait;
bit ref_local_valid;
int unsigned ref_local_owner;
ref_waiter_t ref_local_wait;
bit ref_answer_valid;
int unsigned ref_answer_tag;
bit ref_answer_cached;
int unsigned ref_answer_slot;
bit ref_answer_error;

// registered outputs
bit ref_word_valid;
int unsigned ref_word_owner;
bit [`MPF_CHASE_GEN_W-1:0] ref_word_gen;
bit [`MPF_WORD_W-1:0] ref_word_data;
bit ref_note_valid;
int unsigned ref_note_owner;
bit [`MPF_CHASE_GEN_W-1:0] ref_note_gen;
int unsigned ref_note_reason;
bit ref_note_full;
bit ref_issue_valid;
int unsigned ref_issue_kind;
bit [`MPF_PF_ID_W-1:0] ref_issue_pf_id;
int unsigned ref_cnt[`MPF_NUM_CNT];

// totals over a run, for the cases that must reach a condition
longint ref_total[`MPF_NUM_CNT];

// A read the L2 accepted stays reserved across a reset by rst_n alone, and only
// a power-on reset forgets it.
function automatic void ref_reset(bit power_on);
  ref_window.delete();
  ref_queue.delete();
  foreach (ref_reads[i]) begin
    if (power_on) ref_reads[i] = '{default: 0};
    ref_reads[i].valid = 1'b0;
    ref_reads[i].stale = 1'b0;
  end
  foreach (ref_slot_valid[i]) ref_slot_valid[i] = 1'b0;
  ref_slot_ptr = 0;
  foreach (ref_wait[i]) ref_wait[i].state = RefIdle;
  ref_word_ptr = 0;
  ref_note_ptr = 0;
  ref_tgen_last = '0;
  ref_join_valid = 1'b0;
  ref_local_valid = 1'b0;
  ref_answer_valid = 1'b0;
  ref_word_valid = 1'b0;
  ref_note_valid = 1'b0;
  ref_issue_valid = 1'b0;
  foreach (ref_cnt[i]) ref_cnt[i] = 0;
endfunction

// a prefetch meets either kind of entry, a value read only a value read
function automatic bit ref_in_window(bit [`MPF_PA_LINE_W-1:0] line, bit read);
  foreach (ref_window[i]) if (ref_window[i].line == line && (ref_window[i].read || !read)) return 1'b1;
  return 1'b0;
endfunction

// inputs of one cycle
typedef struct {
  bit switch_event;
  bit [`MPF_GEN_W-1:0] gen;
  bit flush;
  bit [`MPF_TGEN_W-1:0] tgen;
  bit x_valid;
  int unsigned x_kind;
  bit [`MPF_PA_LINE_W-1:0] x_pa;
  bit [`MPF_VA_LINE_W-1:0] x_va;
  int unsigned x_word;
  bit [`MPF_PF_ID_W-1:0] x_pf_id;
  bit [`MPF_GEN_W-1:0] x_gen;
  bit [`MPF_TGEN_W-1:0] x_tgen;
  int unsigned x_owner;
  bit [`MPF_CHASE_GEN_W-1:0] x_owner_gen;
  bit l_valid;
  bit [`MPF_VA_LINE_W-1:0] l_line;
  int unsigned l_word;
  int unsigned l_owner;
  bit [`MPF_CHASE_GEN_W-1:0] l_owner_gen;
  bit [`MPF_GEN_W-1:0] l_gen;
  bit req_ready;
  bit r_valid;
  int unsigned r_tag;
  bit [`MPF_PA_LINE_W-1:0] r_line;
  bit [`MPF_LINE_W-1:0] r_data;
  bit r_error;
} ref_in_t;

function automatic bit ref_xreq_ready(ref_in_t in);
  return !in.flush && ref_queue.size() < 2;
endfunction

function automatic bit ref_lread_ready(ref_in_t in);
  return !in.flush;
endfunction

function automatic bit ref_req_valid(ref_in_t in);
  return ref_queue.size() > 0 && !in.flush;
endfunction

// a waiter of a read answered in the previous cycle
function automatic void ref_take_answer(inout ref_waiter_t waiter);
  if (ref_answer_cached) begin
    waiter.state = RefWord;
    waiter.slot  = ref_answer_slot;
  end else begin
    waiter.state  = RefNote;
    waiter.reason = ref_answer_error ? `MPF_NOTE_L2_ERR : `MPF_NOTE_OTHER;
    waiter.full   = !ref_answer_error;
  end
endfunction

function automatic void ref_step(ref_in_t in);
  bit withdraw = in.switch_event || in.flush;
  bit flush_tlb = in.flush && in.tgen != ref_tgen_last;
  bit head_fire = ref_req_valid(in) && in.req_ready;
  int unsigned head_tag = ref_queue.size() > 0 ? ref_queue[0].tag : 0;
  bit head_read = head_fire && ref_queue[0].kind == `MPF_REQ_VREAD;
  int unsigned withdrawn = 0;
  int unsigned cnt[`MPF_NUM_CNT];
  ref_waiter_t next_wait[`MPF_CHASE_ENTRIES];
  bit pinned[`MPF_VBUF_ENTRIES];
  bit x_fire, x_stale, x_switch, x_tlb_stale, x_live, x_read;
  bit x_slot_hit, x_read_hit, hit;
  int unsigned x_slot, x_read_index, alloc;
  bit l_fire, l_stale, l_live, l_slot_hit, l_read_hit;
  int unsigned l_slot, l_read_index;
  bit r_known, r_live, r_cached, found;
  int unsigned victim;
  bit read_dup, read_full, read_issue, push;
  int word_pick, note_pick;
  bit dropped[`MPF_ORT_ENTRIES];

  foreach (cnt[i]) cnt[i] = 0;
  next_wait = ref_wait;

  // translated request
  x_fire = in.x_valid && ref_xreq_ready(in);
  x_read = in.x_kind == `MPF_REQ_VREAD;
  // in the cycle of a context switch everything taken is of the old generation
  x_stale = x_fire && (in.x_gen != in.gen || in.switch_event);
  x_tlb_stale = x_fire && !x_stale && in.x_tgen != in.tgen;
  x_live = x_fire && !x_stale && !x_tlb_stale;
  x_slot_hit = 1'b0;
  x_slot = 0;
  for (int s = `MPF_VBUF_ENTRIES - 1; s >= 0; s--)
  if (ref_slot_valid[s] && ref_slot_pa[s] == in.x_pa) begin
    x_slot_hit = 1'b1;
    x_slot = s;
  end
  x_read_hit   = 1'b0;
  x_read_index = 0;
  for (int i = `MPF_ORT_ENTRIES - 1; i >= 0; i--)
  if (ref_reads[i].valid && !ref_reads[i].stale && ref_reads[i].pa == in.x_pa) begin
    x_read_hit   = 1'b1;
    x_read_index = i;
  end
  alloc = `MPF_ORT_ENTRIES;
  for (int i = `MPF_ORT_ENTRIES - 1; i >= 0; i--)
  if (!ref_reads[i].valid && !ref_reads[i].issued) alloc = i;
  hit = ref_in_window(in.x_pa, in.x_kind == `MPF_REQ_VREAD);

  // local read
  l_fire = in.l_valid && ref_lread_ready(in);
  l_stale = l_fire && (in.l_gen != in.gen || in.switch_event);
  l_live = l_fire && !l_stale;
  l_slot_hit = 1'b0;
  l_slot = 0;
  for (int s = `MPF_VBUF_ENTRIES - 1; s >= 0; s--)
  if (ref_slot_valid[s] && ref_slot_va[s] == in.l_line) begin
    l_slot_hit = 1'b1;
    l_slot = s;
  end
  l_read_hit   = 1'b0;
  l_read_index = 0;
  for (int i = `MPF_ORT_ENTRIES - 1; i >= 0; i--)
  if (ref_reads[i].valid && !ref_reads[i].stale && ref_reads[i].va == in.l_line) begin
    l_read_hit   = 1'b1;
    l_read_index = i;
  end

  // answer
  r_known = in.r_valid && ref_reads[in.r_tag].issued && ref_reads[in.r_tag].pa == in.r_line;
  r_live = r_known && ref_reads[in.r_tag].valid && !ref_reads[in.r_tag].stale;
  foreach (pinned[s]) pinned[s] = 1'b0;
  foreach (ref_wait[w]) if (ref_wait[w].state == RefWord) pinned[ref_wait[w].slot] = 1'b1;
  if (ref_join_valid && ref_join_wait.state == RefWord) pinned[ref_join_wait.slot] = 1'b1;
  if (ref_local_valid && ref_local_wait.state == RefWord) pinned[ref_local_wait.slot] = 1'b1;
  if (ref_answer_valid && ref_answer_cached) pinned[ref_answer_slot] = 1'b1;
  if (x_live && x_read && x_slot_hit) pinned[x_slot] = 1'b1;
  if (l_live && l_slot_hit) pinned[l_slot] = 1'b1;
  found  = 1'b0;
  victim = 0;
  for (int k = `MPF_VBUF_ENTRIES - 1; k >= 0; k--)
  if (!pinned[(ref_slot_ptr+k)%`MPF_VBUF_ENTRIES]) begin
    found  = 1'b1;
    victim = (ref_slot_ptr + k) % `MPF_VBUF_ENTRIES;
  end
  r_cached = r_live && !in.r_error && found;
  if (in.r_valid && !r_live) cnt[`MPF_CNT_DROP_RSP_UNMATCHED]++;
  if (r_live && in.r_error) cnt[`MPF_CNT_DROP_L2_ERR]++;

  // reads in the table that a withdrawal frees
  foreach (dropped[i])
  dropped[i] = withdraw && ref_reads[i].valid && !ref_reads[i].issued &&
      !(head_read && head_tag == i);

  // waiting reads move on the previous answer or on a withdrawal
  foreach (ref_wait[w]) begin
    if (ref_wait[w].state == RefRead && ref_answer_valid && ref_wait[w].read == ref_answer_tag) begin
      ref_take_answer(next_wait[w]);
    end else if (ref_wait[w].state == RefRead && dropped[ref_wait[w].read]) begin
      next_wait[w].state  = RefNote;
      next_wait[w].reason = `MPF_NOTE_OTHER;
      next_wait[w].full   = 1'b0;
    end
  end

  // delivery, each in turn from the entry after the last one served
  word_pick = -1;
  note_pick = -1;
  for (int k = `MPF_CHASE_ENTRIES - 1; k >= 0; k--) begin
    int unsigned w = (ref_word_ptr + k) % `MPF_CHASE_ENTRIES;
    if (ref_wait[w].state == RefWord) word_pick = w;
    w = (ref_note_ptr + k) % `MPF_CHASE_ENTRIES;
    if (ref_wait[w].state == RefNote) note_pick = w;
  end
  if (in.switch_event) begin
    word_pick = -1;
    note_pick = -1;
  end
  ref_word_valid = word_pick >= 0;
  if (word_pick >= 0) begin
    ref_word_owner = word_pick;
    ref_word_gen   = ref_wait[word_pick].gen;
    ref_word_data  = ref_slot_data[ref_wait[word_pick].slot][ref_wait[word_pick].word*64+:64];
    ref_word_ptr   = (word_pick + 1) % `MPF_CHASE_ENTRIES;
    if (next_wait[word_pick].state == RefWord && ref_wait[word_pick].state == RefWord)
      next_wait[word_pick].state = RefIdle;
  end
  if (ref_note_valid && ref_note_full) cnt[`MPF_CNT_DROP_VBUF_FULL]++;
  ref_note_valid = note_pick >= 0;
  if (note_pick >= 0) begin
    ref_note_owner = note_pick;
    ref_note_gen = ref_wait[note_pick].gen;
    ref_note_reason = ref_wait[note_pick].reason;
    ref_note_full = ref_wait[note_pick].full;
    ref_note_ptr = (note_pick + 1) % `MPF_CHASE_ENTRIES;
    if (next_wait[note_pick].state == RefNote && ref_wait[note_pick].state == RefNote)
      next_wait[note_pick].state = RefIdle;
  end

  // pending lookups reach their waiters, a translated read last
  if (ref_local_valid) begin
    ref_waiter_t waiter = ref_local_wait;
    if (waiter.state == RefRead && ref_answer_valid && waiter.read == ref_answer_tag)
      ref_take_answer(waiter);
    else if (waiter.state == RefRead && dropped[waiter.read]) waiter.state = RefNote;
    next_wait[ref_local_owner] = waiter;
  end
  if (ref_join_valid) begin
    ref_waiter_t waiter = ref_join_wait;
    if (waiter.state == RefRead && ref_answer_valid && waiter.read == ref_answer_tag)
      ref_take_answer(waiter);
    else if (waiter.state == RefRead && dropped[waiter.read]) waiter.state = RefNote;
    next_wait[ref_join_owner] = waiter;
  end

  // local read outcome
  if (l_stale) cnt[`MPF_CNT_DROP_STALE]++;
  ref_local_valid = l_live;
  ref_local_owner = in.l_owner;
  ref_local_wait = '{default: 0};
  ref_local_wait.gen = in.l_owner_gen;
  ref_local_wait.word = in.l_word;
  ref_local_wait.reason = `MPF_NOTE_OTHER;
  if (l_slot_hit) begin
    ref_local_wait.state = RefWord;
    ref_local_wait.slot  = l_slot;
  end else if (l_read_hit) begin
    ref_local_wait.state = RefRead;
    ref_local_wait.read  = l_read_index;
  end else begin
    ref_local_wait.state = RefNote;
  end

  // translated request outcome
  read_dup = 1'b0;
  read_full = 1'b0;
  read_issue = 1'b0;
  push = 1'b0;
  if (x_stale) cnt[`MPF_CNT_DROP_STALE]++;
  if (x_tlb_stale) cnt[`MPF_CNT_DROP_TLB_STALE]++;
  if (x_live && !x_read) begin
    if (hit) cnt[`MPF_CNT_DROP_FILTER]++;
    else push = 1'b1;
  end
  ref_join_valid = x_fire && x_read && !x_stale;
  ref_join_owner = in.x_owner;
  ref_join_wait = '{default: 0};
  ref_join_wait.gen = in.x_owner_gen;
  ref_join_wait.word = in.x_word;
  ref_join_wait.state = RefNote;
  ref_join_wait.reason = `MPF_NOTE_OTHER;
  if (ref_join_valid) begin
    if (x_tlb_stale) begin
    end else if (x_slot_hit) begin
      ref_join_wait.state = RefWord;
      ref_join_wait.slot  = x_slot;
    end else if (x_read_hit) begin
      ref_join_wait.state = RefRead;
      ref_join_wait.read  = x_read_index;
    end else if (hit) begin
      read_dup = 1'b1;
      ref_join_wait.reason = `MPF_NOTE_DUP;
      cnt[`MPF_CNT_DROP_FILTER]++;
    end else if (alloc == `MPF_ORT_ENTRIES) begin
      read_full = 1'b1;
      cnt[`MPF_CNT_DROP_ORT_FULL]++;
    end else begin
      read_issue = 1'b1;
      push = 1'b1;
      ref_join_wait.state = RefRead;
      ref_join_wait.read = alloc;
    end
  end

  // answer, for the waiters in the next cycle
  ref_answer_valid  = r_live && !in.switch_event;
  ref_answer_tag    = in.r_tag;
  ref_answer_cached = r_cached;
  ref_answer_slot   = victim;
  ref_answer_error  = in.r_error;

  // read table
  if (head_read) ref_reads[head_tag].issued = 1'b1;
  for (int i = 0; i < `MPF_ORT_ENTRIES; i++) begin
    if (in.switch_event && ref_reads[i].valid) ref_reads[i].stale = 1'b1;
    if (r_known && in.r_tag == i) begin
      ref_reads[i].valid  = 1'b0;
      ref_reads[i].issued = 1'b0;
    end
    if (withdraw && ref_reads[i].valid && !ref_reads[i].issued) ref_reads[i].valid = 1'b0;
  end
  if (read_issue) ref_reads[alloc] = '{1'b1, 1'b0, 1'b0, in.x_pa, in.x_va};

  // value buffer; a flush still writes the data of the answer it caches
  if (r_cached) begin
    ref_slot_pa[victim]   = in.r_line;
    ref_slot_va[victim]   = ref_reads[in.r_tag].va;
    ref_slot_data[victim] = in.r_data;
  end
  if (withdraw) begin
    foreach (ref_slot_valid[s]) ref_slot_valid[s] = 1'b0;
  end else if (r_cached) begin
    ref_slot_valid[victim] = 1'b1;
    ref_slot_ptr = (victim + 1) % `MPF_VBUF_ENTRIES;
  end

  // waiters
  if (in.switch_event) foreach (next_wait[w]) next_wait[w].state = RefIdle;
  ref_wait = next_wait;

  // output queue and window
  ref_issue_valid = head_fire;
  if (head_fire) begin
    ref_issue_kind  = ref_queue[0].kind;
    ref_issue_pf_id = ref_queue[0].pf_id;
    if (ref_queue[0].kind == `MPF_REQ_PF_L2) cnt[`MPF_CNT_ISSUE_PF_L2]++;
    if (ref_queue[0].kind == `MPF_REQ_PF_L1) cnt[`MPF_CNT_ISSUE_PF_L1]++;
    if (ref_queue[0].kind == `MPF_REQ_VREAD) cnt[`MPF_CNT_ISSUE_VREAD]++;
    void'(ref_queue.pop_front());
  end
  if (withdraw) begin
    withdrawn = ref_queue.size();
    ref_queue.delete();
    if (!in.switch_event && flush_tlb) cnt[`MPF_CNT_DROP_TLB_STALE] += withdrawn;
    else cnt[`MPF_CNT_DROP_WITHDRAW] += withdrawn;
  end
  if (push) begin
    ref_queue.push_back('{in.x_kind, in.x_pa, read_issue ? alloc : 0, in.x_pf_id});
    ref_window.push_back('{in.x_pa, x_read});
    if (ref_window.size() > `MPF_FILTER_ENTRIES) void'(ref_window.pop_front());
  end

  ref_tgen_last = in.tgen;
  foreach (ref_cnt[i]) begin
    ref_cnt[i] = cnt[i];
    ref_total[i] += cnt[i];
  end
endfunction
