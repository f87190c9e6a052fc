// memory-timing replay: instruction window, register readiness and a two-level cache

localparam int TimingWindow = 192;
localparam int TimingLoadPorts = 2;
localparam int L1Sets = 64;
localparam int L1Ways = 8;
localparam int L2Sets = 1024;
localparam int L2Ways = 16;
localparam int L1HitCycles = 4;
localparam int L2HitMin = 20;
localparam int L2HitMax = 40;
localparam int MemoryCycles = 200;

typedef struct {
  longint seq;
  bit load;
  bit issued;
  longint done;
  longint source[2];
} timing_entry_t;

bit timing_mode = 1'b0;
timing_entry_t timing_q[$];
longint timing_next_seq = 0;
longint timing_retired_seq = 0;
longint timing_writer[32];

longint l1_line[L1Sets][L1Ways];
longint l1_used[L1Sets][L1Ways];
longint l1_ready[L1Sets][L1Ways];
bit l1_by_block[L1Sets][L1Ways];
longint l2_line[L2Sets][L2Ways];
longint l2_used[L2Sets][L2Ways];
longint l2_ready[L2Sets][L2Ways];
longint cache_clock = 0;

// sources of a covered miss, from the type and pf_id of the line's first request
localparam int SourceStride = 0;
localparam int SourceDirect = 1;
localparam int SourceRunahead = 2;
localparam int SourceHop = 3;
localparam int SourceValueRead = 4;
localparam int SourceUnknown = 5;
localparam int Sources = 6;

typedef struct {
  int source;
  longint back;
} block_request_t;

// lines the block requested that no demand has used yet, with the source of the first request
// and the cycle its line returns
block_request_t block_lines[longint];

// kind of the last chase the model asked of each link index, 1 for a hop chase
bit chase_hop[int];

// The L2 latency of a block request is drawn from a generator of its own, so that the draws
// of the demand loads, and with them every other figure of the replay, stay as they were.
longint unsigned return_rng_state = 64'h9e37_79b9_7f4a_7c15;

longint tm_demands = 0;
longint tm_l1_hits = 0;
longint tm_l2_hits = 0;
longint tm_memory = 0;
longint tm_misses = 0;
longint tm_covered = 0;
longint tm_covered_vread = 0;
longint tm_covered_by[Sources];
longint tm_timely = 0;
longint tm_late = 0;
longint tm_first_retire = -1;
longint tm_last_retire = 0;

function automatic void timing_reset();
  timing_q.delete();
  timing_next_seq = 0;
  timing_retired_seq = 0;
  foreach (timing_writer[r]) timing_writer[r] = -1;
  foreach (l1_line[s, w]) begin
    l1_line[s][w] = -1;
    l1_used[s][w] = 0;
    l1_ready[s][w] = 0;
    l1_by_block[s][w] = 1'b0;
  end
  foreach (l2_line[s, w]) begin
    l2_line[s][w]  = -1;
    l2_used[s][w]  = 0;
    l2_ready[s][w] = 0;
  end
  block_lines.delete();
  chase_hop.delete();
endfunction

// integer registers read and written, from the major opcode
function automatic void timing_decode(bit [31:0] insn, output int rd, output int rs1,
                                      output int rs2);
  bit [6:0] opcode = insn[6:0];
  bit [6:0] funct7 = insn[31:25];
  rd  = 0;
  rs1 = 0;
  rs2 = 0;
  case (opcode)
    7'h03, 7'h13, 7'h1b, 7'h67: begin
      rd  = insn[11:7];
      rs1 = insn[19:15];
    end
    7'h33, 7'h3b, 7'h2f: begin
      rd  = insn[11:7];
      rs1 = insn[19:15];
      rs2 = insn[24:20];
    end
    7'h37, 7'h17, 7'h6f: rd = insn[11:7];
    7'h63, 7'h23: begin
      rs1 = insn[19:15];
      rs2 = insn[24:20];
    end
    7'h07, 7'h27: rs1 = insn[19:15];
    7'h73: begin
      rd = insn[11:7];
      if (insn[14:12] inside {3'd1, 3'd2, 3'd3}) rs1 = insn[19:15];
    end
    // moves, conversions and compares toward the integer file
    7'h53: if (funct7[6:2] inside {5'h14, 5'h18, 5'h1c}) rd = insn[11:7];
    default: ;
  endcase
endfunction

function automatic void timing_fill();
  while (timing_q.size() < TimingWindow && timing_q.size() < ret_q.size()) begin
    ret_item_t item = ret_q[timing_q.size()];
    timing_entry_t entry;
    int rd, rs1, rs2;
    entry.seq = timing_next_seq++;
    entry.issued = 1'b0;
    entry.done = 0;
    entry.source = '{-1, -1};
    entry.load = item.kind == ItemInsn && is_load_insn(item.insn);
    if (item.kind == ItemInsn) begin
      timing_decode(item.insn, rd, rs1, rs2);
      if (rs1 != 0) entry.source[0] = timing_writer[rs1];
      if (rs2 != 0) entry.source[1] = timing_writer[rs2];
      if (rd != 0) timing_writer[rd] = entry.seq;
    end
    timing_q.push_back(entry);
  end
endfunction

function automatic bit timing_source_ready(longint seq);
  longint slot;
  if (seq < timing_retired_seq) return 1'b1;
  slot = seq - timing_retired_seq;
  return timing_q[slot].issued && timing_q[slot].done <= cycle;
endfunction

function automatic longint physical_line(longint unsigned va);
  longint ppn;
  int flags;
  if (mpf_env_walk(cur_asid, longint'(va[47:12]), ppn, flags) == 0) return -1;
  return (ppn << 6) | longint'(va[11:6]);
endfunction

function automatic int l1_find(longint line);
  int set = int'(line % L1Sets);
  for (int w = 0; w < L1Ways; w++) if (l1_line[set][w] == line) return w;
  return -1;
endfunction

function automatic int l2_find(longint line);
  int set = int'(line % L2Sets);
  for (int w = 0; w < L2Ways; w++) if (l2_line[set][w] == line) return w;
  return -1;
endfunction

function automatic void l1_fill(longint line, longint ready, bit by_block);
  int set = int'(line % L1Sets);
  int way = l1_find(line);
  if (way < 0) begin
    way = 0;
    for (int w = 1; w < L1Ways; w++) if (l1_used[set][w] < l1_used[set][way]) way = w;
    l1_line[set][way] = line;
    l1_ready[set][way] = ready;
    l1_by_block[set][way] = by_block;
  end
  l1_used[set][way] = ++cache_clock;
endfunction

function automatic void l2_fill(longint line, longint ready);
  int set = int'(line % L2Sets);
  int way = l2_find(line);
  if (way < 0) begin
    way = 0;
    for (int w = 1; w < L2Ways; w++) if (l2_used[set][w] < l2_used[set][way]) way = w;
    l2_line[set][way]  = line;
    l2_ready[set][way] = ready;
  end else if (ready < l2_ready[set][way]) begin
    l2_ready[set][way] = ready;
  end
  l2_used[set][way] = ++cache_clock;
endfunction

function automatic void timing_note_chase(int producer, bit hop);
  chase_hop[producer] = hop;
endfunction

// Run-ahead and hop consumer prefetches carry the same link pf_id, so a chase prefetch takes
// the kind of the last chase the model asked of its producer.
function automatic int request_source(bit [1:0] req_type, bit [11:0] pf_id);
  int producer = int'(pf_id[10:2]);
  if (req_type == `MPF_REQ_VREAD) return SourceValueRead;
  if (!pf_id[11]) return SourceStride;
  if (req_type == `MPF_REQ_PF_L1) return SourceDirect;
  if (!chase_hop.exists(producer)) return SourceUnknown;
  return chase_hop[producer] ? SourceHop : SourceRunahead;
endfunction

function automatic longint return_latency();
  return_rng_state ^= return_rng_state << 13;
  return_rng_state ^= return_rng_state >> 7;
  return_rng_state ^= return_rng_state << 17;
  return longint'(L2HitMin) + longint'(return_rng_state % 64'(L2HitMax - L2HitMin + 1));
endfunction

// A prefetch to the L2 of a line the L2 holds is back once that line is. Any other request of
// such a line takes an L2 latency, and a request of a line the L2 lacks takes the memory's.
function automatic longint request_back(bit [1:0] req_type, longint line);
  int way = l2_find(line);
  longint ready, back;
  if (way < 0) return cycle + MemoryCycles;
  ready = l2_ready[int'(line%L2Sets)][way];
  back  = req_type == `MPF_REQ_PF_L2 ? cycle : cycle + return_latency();
  return ready > back ? ready : back;
endfunction

// The replay places a requested line in the caches at once. Its return cycle only decides
// whether a miss it covers counts as late.
function automatic void timing_block_request(bit [1:0] req_type, bit [49:0] line);
  block_request_t request;
  if (!timing_mode) return;
  if (!block_lines.exists(longint'(line))) begin
    request.source = request_source(req_type, m_l2_req_pf_id);
    request.back = request_back(req_type, longint'(line));
    block_lines[longint'(line)] = request;
  end
  l2_fill(longint'(line), cycle);
  if (req_type == `MPF_REQ_PF_L1) l1_fill(longint'(line), cycle, 1'b1);
endfunction

function automatic void timing_count_miss(longint line);
  tm_misses++;
  if (block_lines.exists(line)) begin
    block_request_t request = block_lines[line];
    tm_covered++;
    tm_covered_by[request.source]++;
    if (request.source == SourceValueRead) tm_covered_vread++;
    if (cycle < request.back) tm_late++;
    else tm_timely++;
    block_lines.delete(line);
  end
endfunction

function automatic longint timing_load_latency(longint unsigned va);
  longint line = physical_line(va);
  int way;
  tm_demands++;
  if (line < 0) return L1HitCycles;

  way = l1_find(line);
  if (way >= 0) begin
    int set = int'(line % L1Sets);
    longint wait_cycles = l1_ready[set][way] - cycle;
    l1_used[set][way] = ++cache_clock;
    if (l1_by_block[set][way]) begin
      l1_by_block[set][way] = 1'b0;
      timing_count_miss(line);
    end
    tm_l1_hits++;
    return wait_cycles > L1HitCycles ? wait_cycles : L1HitCycles;
  end

  timing_count_miss(line);
  way = l2_find(line);
  if (way >= 0) begin
    int set = int'(line % L2Sets);
    longint latency = longint'(L2HitMin + int'(rnd(L2HitMax - L2HitMin + 1)));
    if (l2_ready[set][way] - cycle > latency) latency = l2_ready[set][way] - cycle;
    l2_used[set][way] = ++cache_clock;
    l1_fill(line, cycle + latency, 1'b0);
    tm_l2_hits++;
    return latency;
  end
  l2_fill(line, cycle + MemoryCycles);
  l1_fill(line, cycle + MemoryCycles, 1'b0);
  tm_memory++;
  return MemoryCycles;
endfunction

// Issues ready instructions oldest first, at most two loads a cycle. A load whose line is
// still being filled waits for the fill, as it would merge into the miss in flight.
function automatic void timing_step();
  int load_issues = 0;
  if (!timing_mode) return;
  timing_fill();
  foreach (timing_q[i]) begin
    ret_item_t item;
    if (timing_q[i].issued) continue;
    if (!timing_source_ready(timing_q[i].source[0]) || !timing_source_ready(timing_q[i].source[1]))
      continue;
    item = ret_q[i];
    if (timing_q[i].load) begin
      if (load_issues == TimingLoadPorts) continue;
      load_issues++;
      timing_q[i].done = cycle + (item.priv == 2'b00 ? timing_load_latency(item.va) : L1HitCycles);
    end else begin
      timing_q[i].done = cycle + 1;
    end
    timing_q[i].issued = 1'b1;
  end
endfunction

function automatic bit timing_head_ready();
  if (!timing_mode) return 1'b1;
  return timing_q.size() > 0 && timing_q[0].issued && timing_q[0].done <= cycle;
endfunction

function automatic void timing_retire_head();
  if (!timing_mode) return;
  void'(timing_q.pop_front());
  timing_retired_seq++;
  if (tm_first_retire < 0) tm_first_retire = cycle;
  tm_last_retire = cycle;
endfunction
