// reference of the chase rules, written from the unit specification

function automatic logic [63:0] ref_value(input logic [63:0] word, input logic [2:0] offset,
                                          input logic [2:0] funct3);
  logic [63:0] s;
  s = word >> (8 * offset);
  case (funct3)
    3'd0: return 64'(signed'(s[7:0]));
    3'd1: return 64'(signed'(s[15:0]));
    3'd2: return 64'(signed'(s[31:0]));
    3'd4: return 64'(s[7:0]);
    3'd5: return 64'(s[15:0]);
    3'd6: return 64'(s[31:0]);
    default: return s;
  endcase
endfunction

function automatic void ref_sum(input logic [63:0] v, input logic [1:0] alpha_code,
                                input logic [47:0] beta, output logic [63:0] va, output logic ok);
  longint unsigned alpha = 1 << alpha_code;
  logic signed [127:0] full;
  full = 128'(signed'(v)) * 128'(alpha) + 128'(signed'(beta));
  ok   = (full >= -(128'sd1 <<< 63)) && (full < (128'sd1 <<< 63));
  va   = full[63:0];
endfunction

function automatic logic same_line(input logic [63:0] a, input logic ok_a, input logic [63:0] b,
                                   input logic ok_b);
  return ok_a == ok_b && a[63:6] == b[63:6];
endfunction

// ends of a hop chase that carry no notice
localparam int REF_END_CYCLE = 100;
localparam int REF_END_LIFE = 101;

// hash of a node VA for the walk and cycle checks
function automatic logic [15:0] ref_hash(input logic [63:0] va);
  return va[15:0] ^ va[31:16] ^ va[47:32];
endfunction

// the next hop repeats one of the last eight reads
function automatic bit ref_seen(input logic [63:0] reads[$], input logic [63:0] next_va);
  for (int k = reads.size() - 1; k >= 0 && k >= reads.size() - 8; k--) begin
    if (ref_hash(reads[k]) == ref_hash(next_va)) return 1;
  end
  return 0;
endfunction

typedef struct {
  logic [63:0] reads[$];
  logic [49:0] l2_reads[$];
  cand_t cands[$];
  int note;  // notice that ended the chain, -1 when none
  bit parked;
  int words;
} expect_t;

// candidates of one returned value, excluding the next read's line
function automatic void ref_candidates(
    input logic [63:0] v, input slots_t slots, input logic [8:0] index, input bit hop,
    ref expect_t e, output bit has_next, output logic [63:0] next_va, output logic next_ok);
  logic [63:0] va[4];
  logic ok[4];
  int next_slot = -1;
  for (int k = 0; k < 4; k++) ref_sum(v, slots.alpha[k], slots.beta[k], va[k], ok[k]);
  if (hop) begin
    for (int k = 3; k >= 0; k--) if (slots.valid[k] && slots.self_link[k]) next_slot = k;
  end
  has_next = next_slot >= 0;
  next_va  = has_next ? va[next_slot] : '0;
  next_ok  = has_next ? ok[next_slot] : 1'b0;
  for (int k = 0; k < 4; k++) begin
    bit skip;
    skip = !slots.valid[k];
    if (has_next && same_line(va[k], ok[k], next_va, next_ok)) skip = 1;
    for (int j = 0; j < k; j++) begin
      if (slots.valid[j] && same_line(va[j], ok[j], va[k], ok[k])) skip = 1;
    end
    if (!skip) e.cands.push_back('{va[k], ok[k], {1'b1, index, 2'(k)}});
  end
endfunction

// a hop chase through the memory image with the request unit's filter and value buffer
function automatic expect_t ref_hop_chain(input logic [63:0] va0, input logic [2:0] funct3,
                                          input slots_t slots, input logic [8:0] index,
                                          input int limit, input int releases);
  expect_t e;
  logic [49:0] filter[$];
  logic [49:0] vbuf[$];
  logic [63:0] va = va0;
  logic ok = 1'b1;
  int hops = 0;
  bit done = 0;
  e.note   = -1;
  e.parked = 0;
  e.words  = 0;
  while (!done) begin
    bit has_next;
    logic [63:0] next_va;
    logic next_ok;
    logic [49:0] line;
    bit in_vbuf;
    bit in_filter;
    line = va[55:6];
    in_vbuf = 0;
    in_filter = 0;
    e.reads.push_back(va);
    hops++;
    foreach (vbuf[k]) if (vbuf[k] == line) in_vbuf = 1;
    foreach (filter[k]) if (filter[k] == line) in_filter = 1;
    if (!canonical(va, ok)) begin
      e.note = `MPF_NOTE_NONCANON;
      done   = 1;
    end else if (va[47:12] == '0) begin
      e.note = `MPF_NOTE_NULL;
      done   = 1;
    end else if (!in_vbuf && in_filter) begin
      e.note = `MPF_NOTE_DUP;
      done   = 1;
    end else begin
      if (!in_vbuf) begin
        e.l2_reads.push_back(line);
        filter.push_back(line);
        vbuf.push_back(line);
        if (vbuf.size() > 4) void'(vbuf.pop_front());
      end
      e.words++;
      ref_candidates(ref_value(mem_word(va), va[2:0], funct3), slots, index, 1, e, has_next,
                     next_va, next_ok);
      va = next_va;
      ok = next_ok;
      if (!has_next) begin
        done = 1;
      end else if (ref_seen(e.reads, next_va)) begin
        e.note = REF_END_CYCLE;
        done   = 1;
      end else if (e.reads.size() >= `MPF_CHASE_HOP_LIFE) begin
        e.note = REF_END_LIFE;
        done   = 1;
      end else if (hops >= limit) begin
        if (releases == 0) begin
          e.parked = 1;
          done = 1;
        end else begin
          releases--;
        end
      end
    end
  end
  return e;
endfunction

// recent-line filter and value buffer of the request unit, for reads made one at a time; a
// read is a duplicate only of an earlier read, a prefetch of any request
typedef struct {
  logic [49:0] filter[$];
  logic [49:0] read_filter[$];
  logic [49:0] vbuf[$];
} req_state_t;

function automatic bit has_line(input logic [49:0] lines[$], input logic [49:0] line);
  foreach (lines[k]) if (lines[k] == line) return 1;
  return 0;
endfunction

// outcome of one value read, -1 for a word
function automatic int ref_read(input logic [63:0] va, input logic ok,
                                input logic [49:0] error_line, ref req_state_t st);
  logic [49:0] line = va[55:6];
  if (!canonical(va, ok)) return `MPF_NOTE_NONCANON;
  if (va[47:12] == '0) return `MPF_NOTE_NULL;
  if (has_line(st.vbuf, line)) return -1;
  if (has_line(st.read_filter, line)) return `MPF_NOTE_DUP;
  st.filter.push_back(line);
  st.read_filter.push_back(line);
  if (line == error_line) return `MPF_NOTE_L2_ERR;
  st.vbuf.push_back(line);
  if (st.vbuf.size() > 4) void'(st.vbuf.pop_front());
  return -1;
endfunction

// prefetch candidates enter the filter as well
function automatic void ref_prefetch(input cand_t cand, ref req_state_t st);
  if (canonical(cand.va, cand.ok) && cand.va[47:12] != '0 && !has_line(st.filter, cand.va[55:6]))
    st.filter.push_back(cand.va[55:6]);
endfunction

// walk check of one hop chase: reads the producer has not reached, and producer ops ahead of
// the chase whose nodes it has not read yet
localparam int REF_BEHIND_MAX = 2;

typedef struct {
  logic [63:0] ahead[$];
  logic [63:0] behind[$];
  int sent;
  int offwalk;
} walk_t;

function automatic void ref_walk_clear(ref walk_t w);
  w.ahead.delete();
  w.behind.delete();
  w.sent = 0;
  w.offwalk = 0;
endfunction

// a read sent by the chase
function automatic void ref_walk_send(ref walk_t w, input logic [63:0] va);
  w.sent++;
  if (w.behind.size() != 0) begin
    if (ref_hash(w.behind[0]) != ref_hash(va)) w.offwalk++;
    void'(w.behind.pop_front());
  end else begin
    w.ahead.push_back(va);
  end
endfunction

// a later op of the producer loading va, with the reads the chase sent in the same cycle;
// returns 1 when it ends the chase
function automatic bit ref_walk_probe(ref walk_t w, input logic [63:0] va, input int sent_now = 0);
  if (w.ahead.size() != 0) begin
    if (ref_hash(w.ahead[0]) == ref_hash(va)) begin
      void'(w.ahead.pop_front());
      return 0;
    end
    if (w.ahead.size() >= 2 && ref_hash(w.ahead[1]) == ref_hash(va)) begin
      void'(w.ahead.pop_front());
      void'(w.ahead.pop_front());
      return 0;
    end
  end else if (w.behind.size() < REF_BEHIND_MAX && w.sent - sent_now == 0) begin
    w.behind.push_back(va);
    return 0;
  end
  w.offwalk++;
  return 1;
endfunction
