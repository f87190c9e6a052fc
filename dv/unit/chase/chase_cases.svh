// directed cases

function automatic bit same_reads(input logic [63:0] got[$], input logic [63:0] want[$]);
  if (got.size() != want.size()) return 0;
  foreach (got[k]) if (got[k] !== want[k]) return 0;
  return 1;
endfunction

function automatic bit same_lines(input logic [49:0] got[$], input logic [49:0] want[$]);
  if (got.size() != want.size()) return 0;
  foreach (got[k]) if (got[k] !== want[k]) return 0;
  return 1;
endfunction

function automatic bit same_cands(input cand_t got[$], input cand_t want[$]);
  bit used[$];
  if (got.size() != want.size()) return 0;
  foreach (want[k]) used.push_back(0);
  foreach (got[g]) begin
    bit found;
    found = 0;
    foreach (want[k]) begin
      if (!found && !used[k] && got[g].va === want[k].va && got[g].ok === want[k].ok &&
          got[g].pf_id === want[k].pf_id) begin
        used[k] = 1;
        found   = 1;
      end
    end
    if (!found) return 0;
  end
  return 1;
endfunction

function automatic int count_events(input logic [1:0] kind, input logic [8:0] index);
  int n = 0;
  foreach (event_kind_log[k]) if (event_kind_log[k] == kind && event_index_log[k] == index) n++;
  return n;
endfunction

function automatic int count_notes(input logic [2:0] reason);
  int n = 0;
  foreach (note_log[k]) if (note_log[k] == reason) n++;
  return n;
endfunction

function automatic int live_hops(input logic [8:0] index, input bit parked_only);
  int n = 0;
  for (int k = 0; k < ENTRIES; k++) begin
    if (hop_valid[k] && hop_index[k*9+:9] == index && (!parked_only || u_chase.state_reg[k] == 4'd8))
      n++;
  end
  return n;
endfunction

function automatic slots_t list_slots(input logic [47:0] far_beta);
  slots_t s;
  s.valid = 4'b0111;
  s.self_link = 4'b0001;
  s.alpha = '0;
  s.beta[0] = 48'd0;
  s.beta[1] = 48'd8;
  s.beta[2] = far_beta;
  s.beta[3] = 48'd0;
  return s;
endfunction

// nodes of 16 bytes, next at +0 and val at +8, three lines apart
function automatic logic [63:0] node_addr(input int i);
  return 64'h0000_1000_0000 + 64'(i) * 64'hc0 + 64'(i % 4) * 64'h10;
endfunction

task automatic wait_parked(input logic [8:0] index, input int limit_cycles);
  int n = 0;
  while (live_hops(
      index, 1
  ) == 0 && n < limit_cycles) begin
    @(posedge clk);
    n++;
  end
  #2;
endtask

// the grant of a later op carries the op's self-link candidate and its slots
task automatic grant(input logic [8:0] index, input logic [63:0] va, input slots_t slots);
  allocate(index[0], `MPF_ALLOC_GRANT, index, ctx_gen, va, 3'd3, slots);
  idle(1);
endtask

// a later op of the producer loading va, on the probe lane of its bank
task automatic probe(input logic [8:0] index, input logic [`MPF_GEN_W-1:0] gen,
                     input logic [63:0] va);
  probe_valid[index[0]]  = 1'b1;
  probe_index[index[0]]  = index;
  probe_line[index[0]]   = va[63:6];
  probe_offset[index[0]] = va[5:0];
  probe_gen[index[0]]    = gen;
  idle(1);
endtask

task automatic wait_reads(input int count, input int limit_cycles);
  int n = 0;
  while (read_log.size() < count && n < limit_cycles) begin
    @(posedge clk);
    n++;
  end
  #2;
endtask

task automatic case_list_walk();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  logic [8:0] index = 9'h0a5;
  int reads_at_limit;
  start(8);
  for (int i = 0; i < 100; i++) begin
    mem[node_addr(i)]   = (i < 99) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8] = 64'(i);
  end
  e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, 0);
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
  idle(1);
  wait_parked(index, 1000);
  idle(100);
  check(same_reads(read_log, e.reads), "list: value reads up to the hop limit");
  check(same_lines(l2_read_log, e.l2_reads), "list: L2 value reads");
  check(same_cands(cand_log, e.cands), "list: consumer candidates");
  check(e.parked && live_hops(index, 1) == 1, "list: parked at the hop limit");
  check(cnt[`MPF_CNT_HOPS] == 8, $sformatf("list: HOPS counts 8 (got %0d)", cnt[`MPF_CNT_HOPS]));
  reads_at_limit = read_log.size();

  // each later op (probe, then its grant) releases exactly one hop
  e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, 3);
  for (int g = 0; g < 3; g++) begin
    probe(index, ctx_gen, node_addr(1 + g));
    grant(index, node_addr(2 + g), slots);
    idle(2);
    wait_parked(index, 200);
  end
  idle(20);
  check(read_log.size() == reads_at_limit + 3, $sformatf(
        "list: one read per producer op (got %0d)", read_log.size() - reads_at_limit));
  check(same_reads(read_log, e.reads), "list: reads after producer ops");
  check(same_cands(cand_log, e.cands), "list: candidates after producer ops");
  check(live_hops(index, 1) == 1, "list: parked again after producer ops");

  // ops of another index or generation release nothing
  probe(index ^ 9'h002, ctx_gen, node_addr(50));
  probe(index, ctx_gen + 1'b1, node_addr(50));
  idle(100);
  check(read_log.size() == reads_at_limit + 3, "list: foreign probes release no hop");

  // a parked chase with no producer op times out
  idle(200);
  check(live_hops(index, 0) == 0, "list: parked entry freed after CHASE_TIMEOUT");
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 1, "list: DROP_TIMEOUT counts the parked entry");
endtask

task automatic case_list_lead();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  logic [8:0] index = 9'h0c4;
  start(8);
  for (int i = 0; i < 100; i++) begin
    mem[node_addr(i)]   = (i < 99) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8] = 64'(i);
  end

  // two producer ops while the chase walks its first hops are not lost
  e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, 2);
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
  idle(1);
  wait_reads(2, 200);
  check(live_hops(index, 1) == 0, "lead: still walking at the first producer op");
  probe(index, ctx_gen, node_addr(1));
  wait_reads(4, 200);
  check(live_hops(index, 1) == 0, "lead: still walking at the second producer op");
  probe(index, ctx_gen, node_addr(2));
  wait_parked(index, 1000);
  idle(100);
  check(read_log.size() == 10, $sformatf(
        "lead: eight hops ahead after two producer ops (got %0d reads)", read_log.size()));
  check(same_reads(read_log, e.reads), "lead: value reads");
  check(same_cands(cand_log, e.cands), "lead: consumer candidates");
  check(live_hops(index, 1) == 1, "lead: parked at the hop limit");
endtask

task automatic case_cyclic_list();
  slots_t slots = list_slots(48'h20_0000);
  expect_t e;
  logic [8:0] index = 9'h033;
  start(8);
  for (int i = 0; i < 6; i++) begin
    mem[node_addr(i)]   = node_addr((i + 1) % 6);
    mem[node_addr(i)+8] = 64'(i);
  end
  e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, 0);
  allocate(1, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
  idle(1);
  idle(600);
  check(e.note == REF_END_CYCLE && e.reads.size() == 6, "cyclic: reference ends on the cycle");
  check(same_reads(read_log, e.reads), "cyclic: value reads until the cycle is seen");
  check(same_lines(l2_read_log, e.l2_reads), "cyclic: each line read from the L2 once");
  check(same_cands(cand_log, e.cands), "cyclic: consumer candidates");
  check(count_notes(`MPF_NOTE_DUP) == 0, "cyclic: no DUP notice");
  check(live_hops(index, 0) == 0, "cyclic: chain ended");
  check(cnt[`MPF_CNT_CHASE_CYCLE] == 1, "cyclic: CHASE_CYCLE counted");
endtask

task automatic case_null_list();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  logic [8:0] index = 9'h101;
  start(8);
  for (int i = 0; i < 5; i++) begin
    mem[node_addr(i)]   = (i < 4) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8] = 64'(i);
  end
  e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, 0);
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
  idle(1);
  idle(400);
  check(e.note == `MPF_NOTE_NULL && e.reads.size() == 5, "null: reference ends at the null page");
  check(same_reads(read_log, e.reads), "null: value reads");
  check(same_lines(l2_read_log, e.l2_reads), "null: L2 value reads");
  check(same_cands(cand_log, e.cands), "null: consumer candidates");
  check(count_notes(`MPF_NOTE_NULL) == 1, "null: one NULL notice");
  check(live_hops(index, 0) == 0, "null: chain ended");
endtask

task automatic case_runahead_late();
  slots_t slots_a;
  slots_t slots_b;
  slots_t slots_c;
  expect_t e;
  bit has_next;
  logic [63:0] next_va;
  logic next_ok;
  logic [63:0] x = 64'h0000_2000_0104;
  logic [63:0] y = 64'h0000_3000_0040;
  start(8);
  l2_latency_min = 40;
  l2_latency_max = 40;
  mem[x&~64'h7] = 64'h8000_0010_1234_5678;
  mem[x+4] = 64'h0000_0000_4000_0000;
  mem[y] = 64'h7fff_ffff_ffff_fff0;
  slots_a.valid = 4'b1111;
  slots_a.self_link = 4'b0000;
  slots_a.alpha = {2'd3, 2'd2, 2'd1, 2'd0};
  slots_a.beta = {48'h8, 48'h12_3456, 48'hffff_ffff_ffc0, 48'h1000};
  slots_b.valid = 4'b0001;
  slots_b.self_link = 4'b0000;
  slots_b.alpha = '0;
  slots_b.beta = '0;
  slots_c.valid = 4'b0011;
  slots_c.self_link = 4'b0000;
  slots_c.alpha = {2'd0, 2'd0, 2'd3, 2'd0};
  slots_c.beta = {48'd0, 48'd0, 48'd0, 48'h40};
  e.note = -1;
  ref_candidates(ref_value(mem_word(x), x[2:0], 3'd2), slots_a, 9'h012, 0, e, has_next, next_va,
                 next_ok);
  ref_candidates(ref_value(mem_word(x + 4), 3'd0, 3'd3), slots_b, 9'h013, 0, e, has_next, next_va,
                 next_ok);
  ref_candidates(ref_value(mem_word(y), 3'd0, 3'd3), slots_c, 9'h014, 0, e, has_next, next_va,
                 next_ok);

  // two run-ahead entries on one line, one on another
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h012, ctx_gen, x, 3'd2, slots_a);
  allocate(1, `MPF_ALLOC_RUNAHEAD, 9'h013, ctx_gen, x + 4, 3'd3, slots_b);
  idle(1);
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h014, ctx_gen, y, 3'd3, slots_c);
  idle(1);
  idle(4);

  // the producer retires while its read is out
  probe_valid = 2'b11;
  probe_index[0] = 9'h012;
  probe_line[0] = x[63:6];
  probe_gen[0] = ctx_gen;
  probe_index[1] = 9'h014;
  probe_line[1] = y[63:6] + 1'b1;
  probe_gen[1] = ctx_gen;
  idle(1);
  idle(150);
  check(count_events(`MPF_CEVT_LATE, 9'h012) == 1, "runahead: late probe gives CEVT_LATE");
  check(count_events(`MPF_CEVT_LATE, 9'h014) == 0, "runahead: probe of another line is not late");
  check(count_events(`MPF_CEVT_WORD, 9'h012) == 1 && count_events(`MPF_CEVT_WORD, 9'h013
        ) == 1 && count_events(`MPF_CEVT_WORD, 9'h014) == 1, "runahead: CEVT_WORD for each entry");
  check(read_log.size() == 2, $sformatf(
        "runahead: one value read per line (got %0d)", read_log.size()));
  check(l2_read_log.size() == 2, "runahead: two L2 value reads");
  check(same_cands(cand_log, e.cands), "runahead: size, sign and alpha * v + beta per slot");
  check(cnt[`MPF_CNT_RUNAHEAD] == 3, "runahead: RUNAHEAD counts three allocations");
  check(words_seen == 3, "runahead: three words delivered");
  l2_latency_min = 20;
  l2_latency_max = 40;
endtask

task automatic case_timeout();
  slots_t slots;
  expect_t e;
  bit has_next;
  logic [63:0] next_va;
  logic next_ok;
  logic [63:0] z = 64'h0000_4000_0000;
  logic [63:0] w = 64'h0000_5000_0008;
  start(8);
  mem[z] = 64'h0000_0000_0000_1000;
  mem[w] = 64'h0000_0000_0000_2000;
  slots.valid = 4'b0001;
  slots.self_link = 4'b0000;
  slots.alpha = '0;
  slots.beta = '0;
  l2_hold_line = z[55:6];
  l2_hold_cycles = 300;
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h020, ctx_gen, z, 3'd3, slots);
  idle(1);
  idle(280);
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 1, "timeout: entry freed after CHASE_TIMEOUT");
  idle(60);
  check(words_seen == 1, "timeout: late answer delivered by the request unit");
  check(cand_log.size() == 0, "timeout: late word discarded, no candidate");
  check(count_events(`MPF_CEVT_WORD, 9'h020) == 0, "timeout: no CEVT_WORD for the late word");

  // the entry is reused normally
  e.note = -1;
  ref_candidates(ref_value(mem_word(w), 3'd0, 3'd3), slots, 9'h021, 0, e, has_next, next_va,
                 next_ok);
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h021, ctx_gen, w, 3'd3, slots);
  idle(1);
  idle(100);
  check(same_cands(cand_log, e.cands), "timeout: reused entry produces its candidate");
endtask

task automatic case_context_switch();
  slots_t slots;
  int l2_before;
  slots.valid = 4'b0001;
  slots.self_link = 4'b0000;
  slots.alpha = '0;
  slots.beta = '0;
  start(8);
  l2_latency_min = 30;
  l2_latency_max = 40;
  for (int i = 0; i < 4; i++) mem[64'h0000_6000_0000+64'(i)*64'h1000] = 64'h7000_0000;
  for (int i = 0; i < 4; i += 2) begin
    allocate(0, `MPF_ALLOC_RUNAHEAD, 9'(i), ctx_gen, 64'h0000_6000_0000 + 64'(i) * 64'h1000, 3'd3,
             slots);
    allocate(1, `MPF_ALLOC_RUNAHEAD, 9'(i + 1), ctx_gen, 64'h0000_6000_0000 + 64'(i + 1) * 64'h1000,
             3'd3, slots);
    idle(1);
  end
  idle(12);
  l2_before = l2_read_log.size();
  ctx_switch = 1'b1;
  ctx_gen = ctx_gen + 1'b1;
  idle(1);
  idle(100);
  check(l2_before > 0, "switch: reads in flight at the switch");
  check(words_seen == 0, "switch: no word for a cleared entry");
  check(cand_log.size() == 0, "switch: no candidate after the switch");
  check(count_events(`MPF_CEVT_WORD, 9'd0) == 0, "switch: no word event after the switch");
  check(cnt[`MPF_CNT_DROP_RSP_UNMATCHED] == l2_read_log.size(),
        "switch: stale answers discarded and counted");

  // old generation dropped, new generation served
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h040, ctx_gen - 1'b1, 64'h0000_6000_0000, 3'd3, slots);
  idle(1);
  idle(5);
  check(cnt[`MPF_CNT_DROP_STALE] >= 1 && read_log.size() == 4,
        "switch: allocation of the old generation dropped");
  // a line read before the switch is still in the filter, so a fresh line is used
  mem[64'h0000_6000_8000] = 64'h7100_0000;
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h041, ctx_gen, 64'h0000_6000_8000, 3'd3, slots);
  idle(1);
  idle(100);
  check(cand_log.size() == 1 && cand_log[0].va == 64'h7100_0000,
        "switch: new generation chase completes");
  l2_latency_min = 20;
  l2_latency_max = 40;
endtask


function automatic slots_t one_slot(input logic [47:0] beta);
  slots_t s;
  s.valid = 4'b0001;
  s.self_link = 4'b0000;
  s.alpha = '0;
  s.beta = '0;
  s.beta[0] = beta;
  return s;
endfunction

function automatic logic [63:0] spread_addr(input int i);
  return 64'h0000_7000_0000 + 64'(i) * 64'h1040 + 64'h8;
endfunction

task automatic case_error_backpressure();
  slots_t slots = one_slot(48'h40);
  expect_t e;
  bit has_next;
  logic [63:0] next_va;
  logic next_ok;
  start(8);
  l2_ready_mode = 1;
  e.note = -1;
  for (int i = 0; i < 4; i++) begin
    mem[spread_addr(i)] = 64'h0000_0000_0900_0000 + 64'(i) * 64'h100;
    if (i != 2) begin
      ref_candidates(mem_word(spread_addr(i)), slots, 9'(9'h060 + i), 0, e, has_next, next_va,
                     next_ok);
    end
  end
  l2_error_line = spread_addr(2) >> 6;
  for (int i = 0; i < 4; i += 2) begin
    allocate(0, `MPF_ALLOC_RUNAHEAD, 9'(9'h060 + i), ctx_gen, spread_addr(i), 3'd3, slots);
    allocate(1, `MPF_ALLOC_RUNAHEAD, 9'(9'h061 + i), ctx_gen, spread_addr(i + 1), 3'd3, slots);
    idle(1);
  end
  idle(200);
  check(same_cands(cand_log, e.cands), "error: candidates of the good answers");
  check(count_notes(`MPF_NOTE_L2_ERR) == 1 && cnt[`MPF_CNT_DROP_L2_ERR] == 1,
        "error: one L2_ERR notice and count");
  check(count_events(`MPF_CEVT_WORD, 9'h062) == 0 && count_events(`MPF_CEVT_WORD, 9'h063) == 1,
        "error: no word event for the failed read");
  check(words_seen == 3, "error: three words delivered");
  check(l2_read_log.size() == 4 && cnt[`MPF_CNT_ISSUE_VREAD] == 4,
        "error: four reads issued under backpressure and counted");
endtask

task automatic case_full_tracker();
  slots_t slots = one_slot(48'h40);
  expect_t e;
  bit has_next;
  logic [63:0] next_va;
  logic next_ok;
  start(8);
  l2_latency_min = 150;
  l2_latency_max = 150;
  for (int i = 0; i < 34; i++) mem[spread_addr(i)] = 64'h0000_0000_0a00_0000 + 64'(i) * 64'h80;
  for (int i = 0; i < 34; i += 2) begin
    allocate(0, `MPF_ALLOC_RUNAHEAD, 9'(2 * i), ctx_gen, spread_addr(i), 3'd3, slots);
    allocate(1, `MPF_ALLOC_RUNAHEAD, 9'(2 * i + 1), ctx_gen, spread_addr(i + 1), 3'd3, slots);
    idle(1);
  end
  idle(60);
  check(cnt[`MPF_CNT_RUNAHEAD] == 32 && cnt[`MPF_CNT_DROP_CHASE_FULL] == 2,
        "full: 32 entries taken, two allocations dropped");
  check(read_log.size() == 32, "full: one value read per entry");
  check(l2_read_log.size() == 16 && cnt[`MPF_CNT_DROP_ORT_FULL] == 16,
        "full: sixteen reads in the table, sixteen dropped");
  check(count_notes(`MPF_NOTE_OTHER) == 16, "full: a notice for each dropped read");
  idle(200);
  e.note = -1;
  foreach (l2_read_log[k]) begin
    for (int i = 0; i < 34; i++) begin
      if (spread_addr(i) >> 6 == 64'(l2_read_log[k])) begin
        ref_candidates(mem_word(spread_addr(i)), slots, 9'((i % 2 == 0) ? 2 * i : 2 * i - 1), 0, e,
                       has_next, next_va, next_ok);
      end
    end
  end
  check(words_seen == 16 && same_cands(cand_log, e.cands), $sformatf(
        "full: answered reads complete (%0d words, %0d candidates)", words_seen, cand_log.size()));
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 0, "full: no entry left to time out");
endtask

// both lanes allocate when one entry is left: lane 0 takes it
task automatic case_last_entry();
  slots_t slots = one_slot(48'h40);
  start(8);
  l2_latency_min = 150;
  l2_latency_max = 150;
  for (int i = 0; i < ENTRIES + 1; i++) begin
    mem[spread_addr(i)] = 64'h0000_0000_0c00_0000 + 64'(i) * 64'h80;
  end
  for (int i = 0; i < ENTRIES - 1; i++) begin
    allocate(i % 2, `MPF_ALLOC_RUNAHEAD, 9'(i), ctx_gen, spread_addr(i), 3'd3, slots);
    if (i % 2 == 1 || i == ENTRIES - 2) idle(1);
  end
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h100, ctx_gen, spread_addr(ENTRIES - 1), 3'd3, slots);
  allocate(1, `MPF_ALLOC_RUNAHEAD, 9'h101, ctx_gen, spread_addr(ENTRIES), 3'd3, slots);
  idle(1);
  idle(60);
  check(cnt[`MPF_CNT_RUNAHEAD] == ENTRIES && cnt[`MPF_CNT_DROP_CHASE_FULL] == 1, $sformatf(
        "last entry: %0d taken, one dropped (RUNAHEAD %0d, DROP_CHASE_FULL %0d)",
        ENTRIES,
        cnt[`MPF_CNT_RUNAHEAD],
        cnt[`MPF_CNT_DROP_CHASE_FULL]
        ));
  check(read_log.size() == ENTRIES && spread_addr(ENTRIES - 1) inside {read_log} && !(spread_addr(
        ENTRIES) inside {read_log}), "last entry: lane 0 reads, lane 1 does not");
endtask

task automatic case_tlb_flush();
  slots_t slots = one_slot(48'h40);
  start(8);
  l2_ready_mode = 2;
  for (int i = 0; i < 4; i++) mem[spread_addr(i)] = 64'h0000_0000_0b00_0000 + 64'(i) * 64'h80;
  for (int i = 0; i < 4; i += 2) begin
    allocate(0, `MPF_ALLOC_RUNAHEAD, 9'(9'h080 + i), ctx_gen, spread_addr(i), 3'd3, slots);
    allocate(1, `MPF_ALLOC_RUNAHEAD, 9'(9'h081 + i), ctx_gen, spread_addr(i + 1), 3'd3, slots);
    idle(1);
  end
  idle(10);
  xlat_flush = 1'b1;
  xlat_tgen  = xlat_tgen + 1'b1;
  idle(1);
  l2_ready_mode = 0;
  idle(300);
  check(count_notes(`MPF_NOTE_OTHER) >= 2, "flush: queued reads withdrawn with a notice");
  check(cnt[`MPF_CNT_DROP_TLB_STALE] == count_notes(`MPF_NOTE_OTHER),
        "flush: each withdrawn or stale read counted as DROP_TLB_STALE");
  check(count_notes(`MPF_NOTE_OTHER) + words_seen == 4, "flush: every read answered once");
  check(cand_log.size() == words_seen, "flush: a candidate for each word");
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 0, "flush: no entry left to time out");
endtask

task automatic case_reset_mid_traffic();
  slots_t slots = list_slots(48'h10_0000);
  slots_t fresh = one_slot(48'h40);
  int pending;
  logic [63:0] fresh_va = 64'h0000_7800_0010;
  start(8);
  for (int i = 0; i < 100; i++) begin
    mem[node_addr(i)]   = (i < 99) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8] = 64'(i);
  end
  mem[fresh_va] = 64'h0000_0000_0c00_0000;
  allocate(0, `MPF_ALLOC_HOP, 9'h0a5, ctx_gen, node_addr(1), 3'd3, slots);
  idle(1);
  idle(70);

  // reset alone, with L2 answers still owed
  rst_n = 1'b0;
  idle(3);
  pending = rsp_q.size();
  read_log.delete();
  cand_log.delete();
  event_kind_log.delete();
  event_index_log.delete();
  words_seen = 0;
  for (int k = 0; k < `MPF_NUM_CNT; k++) cnt[k] = 0;
  @(posedge clk);
  #2 rst_n = 1'b1;

  // allocation in the first cycle after reset
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h0c0, ctx_gen, fresh_va, 3'd3, fresh);
  idle(1);
  idle(150);
  check(pending > 0, "reset: reads in flight at the reset");
  check(cnt[`MPF_CNT_DROP_RSP_UNMATCHED] == pending, $sformatf(
        "reset: old answers discarded and counted (%0d of %0d)",
        cnt[`MPF_CNT_DROP_RSP_UNMATCHED],
        pending
        ));
  check(words_seen == 1 && read_log.size() == 1, "reset: only the new read is answered");
  check(
      cand_log.size() == 1 && cand_log[0].va == 64'h0000_0000_0c00_0040 &&
        cand_log[0].pf_id == {1'b1, 9'h0c0, 2'd0},
      "reset: allocation after reset completes");
  check(live_hops(9'h0a5, 0) == 0, "reset: hop chase cleared");
endtask

typedef struct {
  logic [63:0] va;
  logic [2:0] funct3;
  slots_t slots;
} alloc_t;

// random run-ahead traffic over 48 lines: coalescing, value buffer hits, filter
// duplicates and a full read table, with a random L2 ready
task automatic case_random_runahead();
  alloc_t sent[int];
  int count = 0;
  int bad = 0;
  bit seen[int];
  start(8);
  l2_ready_mode = 1;
  for (int line = 0; line < 48; line++) begin
    for (int w = 0; w < 8; w++) begin
      mem[64'h0000_8000_0000+64'(line)*64+64'(w)*8] = {$urandom(), $urandom()};
    end
  end
  for (int c = 0; c < 400; c++) begin
    for (int lane = 0; lane < 2; lane++) begin
      if ($urandom_range(9) < 3 && count < 500) begin
        alloc_t a;
        int size;
        a.funct3 = 3'($urandom_range(6));
        size = (a.funct3 == 3'd3) ? 8 : (a.funct3[1:0] == 2'd2) ? 4 : (a.funct3[1:0] == 2'd1) ? 2 : 1;
        a.va = 64'h0000_8000_0000 + 64'($urandom_range(47)) * 64 + 64'($urandom_range(7)) * 8 +
            64'($urandom_range(8 / size - 1) * size);
        a.slots.valid = 4'b0001;
        a.slots.self_link = 4'b0000;
        a.slots.alpha = '0;
        a.slots.alpha[0] = 2'($urandom_range(3));
        a.slots.beta = '0;
        a.slots.beta[0] = {$urandom(), 16'($urandom())};
        sent[count] = a;
        allocate(lane, `MPF_ALLOC_RUNAHEAD, 9'(count), ctx_gen, a.va, a.funct3, a.slots);
        count++;
      end
    end
    idle(1);
  end
  idle(400);
  $display("random: %0d allocations, %0d full, %0d words, %0d notices, %0d L2 reads, %0d filter",
           count, cnt[`MPF_CNT_DROP_CHASE_FULL], cand_log.size(), note_log.size(),
           l2_read_log.size(), cnt[`MPF_CNT_DROP_FILTER]);
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 0, "random: no timeout");
  check(cnt[`MPF_CNT_RUNAHEAD] + cnt[`MPF_CNT_DROP_CHASE_FULL] == count,
        "random: every allocation taken or counted full");
  check(cnt[`MPF_CNT_RUNAHEAD] == cand_log.size() + note_log.size(), $sformatf(
        "random: one word or notice per entry (%0d entries, %0d words, %0d notices)",
        cnt[`MPF_CNT_RUNAHEAD],
        cand_log.size(),
        note_log.size()
        ));
  foreach (cand_log[k]) begin
    int id = int'(cand_log[k].pf_id[10:2]);
    expect_t e;
    bit has_next;
    logic [63:0] next_va;
    logic next_ok;
    e.note = -1;
    ref_candidates(ref_value(mem_word(sent[id].va), sent[id].va[2:0], sent[id].funct3),
                   sent[id].slots, 9'(id), 0, e, has_next, next_va, next_ok);
    if (seen.exists(id) || !same_cands('{cand_log[k]}, e.cands)) bad++;
    seen[id] = 1;
  end
  check(bad == 0, $sformatf("random: candidates match the reference (%0d wrong)", bad));
  check(cand_log.size() > count / 2, "random: most entries got a word");
endtask

task automatic case_event_burst();
  slots_t slots;
  logic [63:0] held = 64'h0000_6000_0000;
  int missing = 0;
  start(8);
  slots.valid = 4'b0001;
  slots.self_link = 4'b0000;
  slots.alpha = '0;
  slots.beta = '0;
  slots.beta[0] = 48'h7000_0000;
  l2_hold_line = held[55:6];
  l2_hold_cycles = 200;

  // two producers wait on one held line, sixteen more get their words meanwhile
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h040, ctx_gen, held, 3'd3, slots);
  allocate(1, `MPF_ALLOC_RUNAHEAD, 9'h041, ctx_gen, held + 8, 3'd3, slots);
  idle(1);
  for (int c = 0; c < 140; c++) begin
    if (c < 32 && c % 2 == 0) begin
      allocate(c % 4 / 2, `MPF_ALLOC_RUNAHEAD, 9'h080 + 9'(c / 2), ctx_gen,
               64'h0000_6100_0000 + 64'(c) * 32, 3'd3, slots);
    end

    // both held producers retire every cycle, each op late
    probe_valid = 2'b11;
    probe_index[0] = 9'h040;
    probe_line[0] = held[63:6];
    probe_gen[0] = ctx_gen;
    probe_index[1] = 9'h041;
    probe_line[1] = held[63:6];
    probe_gen[1] = ctx_gen;
    idle(1);
  end
  idle(200);
  for (int k = 0; k < 16; k++) begin
    if (count_events(`MPF_CEVT_WORD, 9'h080 + 9'(k)) != 1) missing++;
  end
  check(missing == 0, $sformatf("events: one CEVT_WORD per producer (%0d wrong)", missing));
  check(count_events(`MPF_CEVT_LATE, 9'h040) >= 1 && count_events(`MPF_CEVT_LATE, 9'h041) >= 1,
        "events: CEVT_LATE for both held producers");
  check(count_events(`MPF_CEVT_WORD, 9'h040) == 1 && count_events(`MPF_CEVT_WORD, 9'h041) == 1,
        "events: CEVT_WORD for both held producers");
  check(cnt[`MPF_CNT_DROP_CHASE_EVT] == 0, $sformatf(
        "events: no event lost (DROP_CHASE_EVT %0d)", cnt[`MPF_CNT_DROP_CHASE_EVT]));
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 0, "events: no timeout");
endtask

task automatic case_timeout_reuse();
  slots_t slots;
  logic [63:0] z = 64'h0000_4000_0040;
  start(8);
  mem[z] = 64'h0000_0000_0000_1000;
  slots.valid = 4'b0001;
  slots.self_link = 4'b0000;
  slots.alpha = '0;
  slots.beta = '0;
  l2_hold_line = z[55:6];
  l2_hold_cycles = 600;
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h030, ctx_gen, z, 3'd3, slots);
  idle(1);
  idle(280);
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 1, "timeout reuse: entry freed after CHASE_TIMEOUT");

  // short-lived entries on the null page while the abandoned read is still out; the
  // checker fails if one of them reuses its owner and owner_gen
  for (int k = 0; k < 12; k++) begin
    allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h031, ctx_gen, 64'h0000_0000_0000_0100, 3'd3, slots);
    idle(1);
    idle(12);
  end
  check(count_notes(`MPF_NOTE_NULL) == 12, "timeout reuse: every null read gets its notice");
  idle(400);
  check(words_seen == 1, "timeout reuse: abandoned read answered once");
  check(cand_log.size() == 0, "timeout reuse: late word discarded");
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 1, "timeout reuse: one timeout");
endtask

typedef struct {
  logic [1:0]  kind;
  logic [8:0]  index;
  logic [63:0] va;
} step_t;

task automatic case_runahead_dup();
  slots_t slots = one_slot(48'h0);
  slots_t self_slots = one_slot(48'h0);
  req_state_t st;
  expect_t e;
  step_t steps[$];
  logic [1:0] want_kind[$];
  logic [8:0] want_index[$];
  int want_notes[8];
  logic [63:0] a = 64'h0000_2100_0040;
  logic [63:0] p = 64'h0000_2200_0080;
  logic [63:0] q = 64'h0000_2300_00c0;
  logic [63:0] bad = 64'h0000_2400_0000;
  logic [49:0] error_line = bad[55:6];
  bit events_same;
  bit notes_same;
  int stray;
  start(8);
  mem[a] = p;
  mem[a+8] = q + 8;
  mem[bad] = 64'h0000_2500_0000;
  self_slots.self_link = 4'b0001;

  // a word whose consumer prefetch takes the next line, a read of that line, and reads
  // of a line that an earlier read holds in the filter but not in the value buffer
  steps.push_back('{`MPF_ALLOC_RUNAHEAD, 9'h0d0, a});
  steps.push_back('{`MPF_ALLOC_RUNAHEAD, 9'h0d1, p});
  steps.push_back('{`MPF_ALLOC_RUNAHEAD, 9'h0d2, a + 8});
  steps.push_back('{`MPF_ALLOC_RUNAHEAD, 9'h0d3, 64'h0000_0000_0000_0100});
  steps.push_back('{`MPF_ALLOC_RUNAHEAD, 9'h0d4, bad});
  steps.push_back('{`MPF_ALLOC_HOP, 9'h0d5, bad + 16});
  steps.push_back('{`MPF_ALLOC_RUNAHEAD, 9'h0d6, bad + 8});

  // reference events and notices
  e.note = -1;
  for (int k = 0; k < 8; k++) want_notes[k] = 0;
  foreach (steps[s]) begin
    int note;
    int first;
    bit has_next;
    logic [63:0] next_va;
    logic next_ok;
    bit hop = steps[s].kind == `MPF_ALLOC_HOP;
    note  = ref_read(steps[s].va, 1'b1, error_line, st);
    first = e.cands.size();
    if (note < 0) begin
      ref_candidates(ref_value(mem_word(steps[s].va), steps[s].va[2:0], 3'd3),
                     hop ? self_slots : slots, steps[s].index, hop, e, has_next, next_va, next_ok);
      for (int k = first; k < e.cands.size(); k++) ref_prefetch(e.cands[k], st);
    end else begin
      want_notes[note]++;
    end
    if (!hop && note < 0) begin
      want_kind.push_back(`MPF_CEVT_WORD);
      want_index.push_back(steps[s].index);
    end
    if (!hop && note == `MPF_NOTE_DUP) begin
      want_kind.push_back(`MPF_CEVT_DUP);
      want_index.push_back(steps[s].index);
    end
  end

  l2_error_line = error_line;
  foreach (steps[s]) begin
    allocate(s % 2, steps[s].kind, steps[s].index, ctx_gen, steps[s].va, 3'd3,
             steps[s].kind == `MPF_ALLOC_HOP ? self_slots : slots);
    idle(1);
    idle(80);
  end

  events_same = event_kind_log.size() == want_kind.size();
  foreach (want_kind[k]) begin
    if (events_same && (event_kind_log[k] != want_kind[k] || event_index_log[k] != want_index[k]))
      events_same = 0;
  end
  check(want_notes[`MPF_NOTE_DUP] == 2 && want_kind.size() == 4,
        "dup: reference has two duplicates and four events");
  check(events_same, $sformatf(
        "dup: events in order, index and kind (%0d of %0d)", event_kind_log.size(), want_kind.size()
        ));
  check(count_events(`MPF_CEVT_DUP, 9'h0d6) == 1 && count_events(`MPF_CEVT_WORD, 9'h0d1) == 1,
        "dup: CEVT_DUP for the run-ahead read dropped as a duplicate, a word after a prefetch");
  stray = 0;
  for (int k = 1; k <= 5; k++) stray += count_events(`MPF_CEVT_DUP, 9'h0d0 + 9'(k));
  check(stray == 0, "dup: no CEVT_DUP for NULL, L2_ERR or a hop entry");
  notes_same = note_log.size() == want_notes.sum();
  foreach (want_notes[k]) if (count_notes(3'(k)) != want_notes[k]) notes_same = 0;
  check(notes_same, "dup: DUP, NULL and L2_ERR notices");
  check(same_cands(cand_log, e.cands), "dup: candidates of the words");
  check(live_hops(9'h0d5, 0) == 0 && cnt[`MPF_CNT_DROP_TIMEOUT] == 0, "dup: every entry freed");
endtask

// a producer walking from node p: each time its chase parks, it loads the next node (probe)
// and sends the grant with the node after it; returns when no chase is live for the index
task automatic walk_producer(input logic [8:0] index, input slots_t slots, inout logic [63:0] p,
                             input int max_ops);
  for (int op = 0; op < max_ops; op++) begin
    int n = 0;
    while (live_hops(
        index, 1
    ) == 0 && live_hops(
        index, 0
    ) != 0 && n < 400) begin
      @(posedge clk);
      n++;
    end
    #2;
    if (live_hops(index, 0) == 0) break;
    probe(index, ctx_gen, p);
    p = mem_word(p);
    grant(index, p, slots);
    idle(2);
  end
endtask

// cycles of n nodes, dense four to a line (value buffer) or three lines apart (L2)
function automatic logic [63:0] cycle_addr(input int i, input bit dense);
  return dense ? 64'h0000_2000_0000 + 64'(i) * 16 : node_addr(i);
endfunction

task automatic run_cycle(input int n, input bit dense);
  slots_t slots = list_slots(48'h20_0000);
  expect_t e;
  logic [8:0] index = 9'h0e2;
  logic [63:0] p;
  bit want_life;
  bit want_dup;
  int dup_notes;
  string name = $sformatf("cycle %0d %s", n, dense ? "dense" : "spread");
  start(8);
  for (int i = 0; i < n; i++) begin
    mem[cycle_addr(i, dense)]   = cycle_addr((i + 1) % n, dense);
    mem[cycle_addr(i, dense)+8] = 64'(i);
  end
  p = cycle_addr(1 % n, dense);
  e = ref_hop_chain(p, 3'd3, slots, index, 8, 1000);
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, p, 3'd3, slots);
  idle(1);
  walk_producer(index, slots, p, 80);
  idle(100);
  if (n <= 8) begin
    check(e.note == REF_END_CYCLE && e.reads.size() == n, {name, ": reference ends on the cycle"});
    check(cnt[`MPF_CNT_CHASE_CYCLE] == 1 && cnt[`MPF_CNT_CHASE_LIFETIME] == 0, $sformatf(
          "%s: CHASE_CYCLE %0d, CHASE_LIFETIME %0d",
          name,
          cnt[`MPF_CNT_CHASE_CYCLE],
          cnt[`MPF_CNT_CHASE_LIFETIME]
          ));
  end else begin
    // the dense cycle revisits its first line at the 64th read, which the filter stops
    want_life = e.note == REF_END_LIFE;
    want_dup  = e.note == `MPF_NOTE_DUP;
    dup_notes = count_notes(`MPF_NOTE_DUP);
    check((want_life || want_dup) && e.reads.size() == `MPF_CHASE_HOP_LIFE, $sformatf(
          "%s: reference ends within the read limit (note %0d, %0d reads)",
          name,
          e.note,
          e.reads.size()
          ));
    check(
        cnt[`MPF_CNT_CHASE_LIFETIME] == want_life && dup_notes == want_dup &&
              cnt[`MPF_CNT_CHASE_CYCLE] == 0,
        $sformatf(
        "%s: CHASE_LIFETIME %0d, DUP notices %0d, CHASE_CYCLE %0d",
        name,
        cnt[`MPF_CNT_CHASE_LIFETIME],
        dup_notes,
        cnt[`MPF_CNT_CHASE_CYCLE]
        ));
  end
  check(same_reads(read_log, e.reads), $sformatf(
        "%s: value reads (%0d, want %0d)", name, read_log.size(), e.reads.size()));
  check(same_lines(l2_read_log, e.l2_reads), {name, ": L2 value reads"});
  check(same_cands(cand_log, e.cands), {name, ": consumer candidates"});
  check(cnt[`MPF_CNT_CHASE_OFFWALK] == 0 && live_hops(index, 0) == 0, {name, ": ended, on walk"});
endtask

task automatic case_cycles();
  int sizes[4] = '{1, 2, 3, 64};
  foreach (sizes[k]) begin
    run_cycle(sizes[k], 1'b1);
    run_cycle(sizes[k], 1'b0);
  end
endtask

// consecutive nodes in one line are not a cycle
task automatic case_shared_line_list();
  slots_t slots = list_slots(48'h20_0000);
  expect_t e;
  logic [8:0] index = 9'h0e4;
  logic [63:0] p;
  start(8);
  for (int i = 0; i < 24; i++) begin
    mem[cycle_addr(i, 1)]   = (i < 23) ? cycle_addr(i + 1, 1) : 64'd0;
    mem[cycle_addr(i, 1)+8] = 64'(i);
  end
  p = cycle_addr(1, 1);
  e = ref_hop_chain(p, 3'd3, slots, index, 8, 1000);
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, p, 3'd3, slots);
  idle(1);
  walk_producer(index, slots, p, 40);
  idle(100);
  check(e.note == `MPF_NOTE_NULL && e.reads.size() == 24, $sformatf(
        "shared line: reference ends at null (note %0d, %0d reads)", e.note, e.reads.size()));
  check(same_reads(read_log, e.reads), $sformatf(
        "shared line: every node read (%0d reads)", read_log.size()));
  check(cnt[`MPF_CNT_CHASE_CYCLE] == 0 && cnt[`MPF_CNT_CHASE_OFFWALK] == 0,
        "shared line: no cycle or off-walk end");
  check(count_notes(`MPF_NOTE_NULL) == 1, "shared line: ended at the null page");
endtask

// the producer leaves list A for list B: the chase ends off its walk and restarts on B
function automatic logic [63:0] list_b_addr(input int i);
  return 64'h0000_3000_0000 + 64'(i) * 64'h140 + 64'(i % 2) * 64'h20;
endfunction

task automatic case_offwalk_restart();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  logic [8:0] index = 9'h0a6;
  int mark;
  start(8);
  for (int i = 0; i < 100; i++) begin
    mem[node_addr(i)]     = (i < 99) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8]   = 64'(i);
    mem[list_b_addr(i)]   = (i < 99) ? list_b_addr(i + 1) : 64'd0;
    mem[list_b_addr(i)+8] = 64'(i);
  end
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
  idle(1);
  wait_parked(index, 1000);
  for (int g = 0; g < 2; g++) begin
    probe(index, ctx_gen, node_addr(1 + g));
    grant(index, node_addr(2 + g), slots);
    idle(2);
    wait_parked(index, 400);
  end
  check(read_log.size() == 10 && cnt[`MPF_CNT_CHASE_OFFWALK] == 0, "offwalk: on walk A");
  mark = read_log.size();

  // walk B: the op loads B0, which the chase does not hold
  e = ref_hop_chain(list_b_addr(1), 3'd3, slots, index, 8, 0);
  probe(index, ctx_gen, list_b_addr(0));
  grant(index, list_b_addr(1), slots);
  idle(2);
  wait_parked(index, 1000);
  idle(20);
  check(cnt[`MPF_CNT_CHASE_OFFWALK] == 1, $sformatf(
        "offwalk: CHASE_OFFWALK counted once (got %0d)", cnt[`MPF_CNT_CHASE_OFFWALK]));
  check(same_reads(read_log[mark:$], e.reads), $sformatf(
        "offwalk: new chase reads walk B from the op's value (%0d reads)", read_log.size() - mark));
  check(live_hops(index, 0) == 1, "offwalk: one live chase for the producer");

  // on walk B the next op releases one hop and ends nothing
  probe(index, ctx_gen, list_b_addr(1));
  grant(index, list_b_addr(2), slots);
  idle(2);
  wait_parked(index, 400);
  idle(20);
  check(read_log.size() == mark + 9 && read_log[$] == list_b_addr(9),
        "offwalk: one more read on walk B");
  check(cnt[`MPF_CNT_CHASE_OFFWALK] == 1, "offwalk: no second off-walk end");
endtask

// a one-node cycle, then the same loop walks list B, which gets its value reads
task automatic case_self_node_then_list();
  slots_t slots = list_slots(48'h10_0000);
  logic [8:0] index = 9'h0a8;
  logic [63:0] x = 64'h0000_2400_0040;
  int mark;
  start(8);
  mem[x] = x;
  for (int i = 0; i < 100; i++) begin
    mem[list_b_addr(i)]   = (i < 99) ? list_b_addr(i + 1) : 64'd0;
    mem[list_b_addr(i)+8] = 64'(i);
  end
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, x, 3'd3, slots);
  idle(1);
  idle(100);
  check(read_log.size() == 1 && cnt[`MPF_CNT_CHASE_CYCLE] == 1 && live_hops(index, 0) == 0,
        "self node: one read, then the cycle ends the chase");
  for (int g = 0; g < 3; g++) begin
    probe(index, ctx_gen, x);
    grant(index, x, slots);
    idle(60);
  end
  check(read_log.size() == 4 && cnt[`MPF_CNT_CHASE_CYCLE] == 4,
        "self node: each op's grant starts a chase that ends on the cycle");
  mark = read_log.size();
  probe(index, ctx_gen, x);
  grant(index, list_b_addr(1), slots);
  idle(2);
  wait_parked(index, 1000);
  idle(20);
  check(read_log.size() == mark + 8 && read_log[mark] == list_b_addr(1), $sformatf(
        "self node: list B gets eight value reads (%0d)", read_log.size() - mark));
endtask

// ops of one producer reaching the last link stage within two cycles each send a hop allocation
task automatic case_second_hop();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  logic [8:0] index = 9'h0b0;
  int most = 0;
  start(8);
  for (int i = 0; i < 100; i++) begin
    mem[node_addr(i)]   = (i < 99) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8] = 64'(i);
  end
  e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, 2);

  // op 0 allocates; op 1 probes with it and allocates a cycle later; op 2 two cycles after that.
  // Both later probes count, the first as an op ahead of the new chase.
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
  probe_valid[0] = 1'b1;
  probe_index[0] = index;
  probe_line[0] = node_addr(1) >> 6;
  probe_offset[0] = node_addr(1);
  probe_gen[0] = ctx_gen;
  idle(1);
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(2), 3'd3, slots);
  idle(1);
  probe(index, ctx_gen, node_addr(2));
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(3), 3'd3, slots);
  idle(1);
  for (int c = 0; c < 600; c++) begin
    if (live_hops(index, 0) > most) most = live_hops(index, 0);
    @(posedge clk);
  end
  #2;
  check(most == 1, $sformatf("second hop: one live hop entry (most %0d)", most));
  check(same_reads(read_log, e.reads), $sformatf(
        "second hop: one chain of reads (%0d, want %0d)", read_log.size(), e.reads.size()));
  check(cnt[`MPF_CNT_DROP_CHASE_FULL] == 0 && live_hops(index, 1) == 1, "second hop: parked once");
endtask

// a producer op probing in the cycle its chase sends a read at hops 0 is compared with that read
task automatic case_probe_sending();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  walk_t w;
  logic [8:0] index = 9'h0b4;
  logic [63:0] want[$];
  logic [63:0] x;
  bit sending;
  for (int run = 0; run < 2; run++) begin
    string name = run ? "probe in sending, off walk" : "probe in sending, on walk";
    start(8);
    for (int i = 0; i < 100; i++) begin
      mem[node_addr(i)]     = (i < 99) ? node_addr(i + 1) : 64'd0;
      mem[node_addr(i)+8]   = 64'(i);
      mem[list_b_addr(i)]   = (i < 99) ? list_b_addr(i + 1) : 64'd0;
      mem[list_b_addr(i)+8] = 64'(i);
    end
    allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
    idle(1);
    idle(1);
    sending = u_chase.state_reg[0] == 4'd2 && u_chase.u_walk.hops_reg[0] == 0;

    // the read leaves before the probe is compared
    ref_walk_clear(w);
    ref_walk_send(w, node_addr(1));
    x = run ? list_b_addr(0) : node_addr(1);
    void'(ref_walk_probe(w, x, 1));
    probe(index, ctx_gen, x);
    grant(index, run ? list_b_addr(1) : node_addr(2), slots);
    idle(2);
    wait_parked(index, 1000);
    idle(20);
    want.delete();
    if (run) begin
      e = ref_hop_chain(list_b_addr(1), 3'd3, slots, index, 8, 0);
      want.push_back(node_addr(1));
    end else begin
      e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, 1);
    end
    foreach (e.reads[k]) want.push_back(e.reads[k]);
    check(sending, {name, ": probe applied in the sending cycle at hops 0"});
    check(cnt[`MPF_CNT_CHASE_OFFWALK] == w.offwalk, $sformatf(
          "%s: CHASE_OFFWALK %0d, want %0d", name, cnt[`MPF_CNT_CHASE_OFFWALK], w.offwalk));
    check(same_reads(read_log, want), $sformatf(
          "%s: value reads (%0d, want %0d)", name, read_log.size(), want.size()));
    check(same_cands(cand_log, e.cands), {name, ": consumer candidates"});
    check(live_hops(index, 1) == 1, {name, ": one chase parked"});
  end
endtask

// ops one cycle apart from the allocating op: each probe comes with the previous op's grant
task automatic case_producer_burst();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  walk_t w;
  logic [8:0] index = 9'h0b6;
  logic [63:0] want[$];
  int ops[2] = '{3, 5};
  bit sending;
  foreach (ops[run]) begin
    string name = $sformatf("burst of %0d ops", ops[run]);
    start(8);
    for (int i = 0; i < 100; i++) begin
      mem[node_addr(i)]   = (i < 99) ? node_addr(i + 1) : 64'd0;
      mem[node_addr(i)+8] = 64'(i);
    end
    allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
    probe_valid[0] = 1'b1;
    probe_index[0] = index;
    probe_line[0] = node_addr(1) >> 6;
    probe_offset[0] = node_addr(1);
    probe_gen[0] = ctx_gen;
    idle(1);
    sending = 0;
    for (int k = 1; k <= ops[run]; k++) begin
      allocate(0, `MPF_ALLOC_GRANT, index, ctx_gen, node_addr(k + 1), 3'd3, slots);
      if (k < ops[run]) begin
        probe_valid[0] = 1'b1;
        probe_index[0] = index;
        probe_line[0] = node_addr(k + 1) >> 6;
        probe_offset[0] = node_addr(k + 1);
        probe_gen[0] = ctx_gen;
      end
      if (k == 2) sending = u_chase.state_reg[0] == 4'd2;
      idle(1);
    end
    idle(2);
    wait_parked(index, 1000);
    idle(20);

    // op 1 probes beside the allocation, op 2 before the first read, op 3 with it, op 4 after it
    ref_walk_clear(w);
    void'(ref_walk_probe(w, node_addr(1)));
    void'(ref_walk_probe(w, node_addr(2)));
    ref_walk_send(w, node_addr(1));
    void'(ref_walk_probe(w, node_addr(3), 1));
    want.delete();
    if (ops[run] <= 3) begin
      e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, ops[run]);
    end else begin
      // op 4 ends the chase and its grant starts another, with op 5 probing beside it
      void'(ref_walk_probe(w, node_addr(4)));
      e = ref_hop_chain(node_addr(5), 3'd3, slots, index, 8, 1);
      want.push_back(node_addr(1));
    end
    foreach (e.reads[k]) want.push_back(e.reads[k]);
    check(sending, {name, ": third op probes in the first read's sending cycle"});
    check(cnt[`MPF_CNT_CHASE_OFFWALK] == w.offwalk, $sformatf(
          "%s: CHASE_OFFWALK %0d, want %0d", name, cnt[`MPF_CNT_CHASE_OFFWALK], w.offwalk));
    check(same_reads(read_log, want), $sformatf(
          "%s: value reads (%0d, want %0d)", name, read_log.size(), want.size()));
    check(live_hops(index, 1) == 1 && cnt[`MPF_CNT_DROP_CHASE_FULL] == 0, {
          name, ": one chase parked"});
  end
endtask

// a producer that passes its chase after the chase's first read has left restarts it
task automatic case_overtaken();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  walk_t w;
  logic [8:0] index = 9'h0ba;
  logic [63:0] want[$];
  start(8);
  for (int i = 0; i < 100; i++) begin
    mem[node_addr(i)]   = (i < 99) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8] = 64'(i);
  end
  ref_walk_clear(w);
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
  idle(1);
  wait_reads(1, 100);
  ref_walk_send(w, node_addr(1));

  // ops on nodes 1 and 2 while the first word is out; the second one's grant restarts the chase
  void'(ref_walk_probe(w, node_addr(1)));
  probe(index, ctx_gen, node_addr(1));
  grant(index, node_addr(2), slots);
  void'(ref_walk_probe(w, node_addr(2)));
  probe(index, ctx_gen, node_addr(2));
  grant(index, node_addr(3), slots);
  idle(2);
  wait_parked(index, 1000);
  idle(20);
  e = ref_hop_chain(node_addr(3), 3'd3, slots, index, 8, 0);
  want.push_back(node_addr(1));
  foreach (e.reads[k]) want.push_back(e.reads[k]);
  check(cnt[`MPF_CNT_CHASE_OFFWALK] == w.offwalk && w.offwalk == 1, $sformatf(
        "overtaken: CHASE_OFFWALK %0d, want %0d", cnt[`MPF_CNT_CHASE_OFFWALK], w.offwalk));
  check(same_reads(read_log, want), $sformatf(
        "overtaken: restarted from the producer (%0d reads, want %0d)", read_log.size(), want.size()
        ));
  check(same_cands(cand_log, e.cands), "overtaken: candidates of the restarted chase only");
endtask

// An off-walk probe one cycle before the word arrives, or in its cycle: the word is taken and
// the entry is freed without drain, so it is allocated again at once.
task automatic case_end_at_answer();
  slots_t slots = list_slots(48'h10_0000);
  logic [8:0] index = 9'h0bc;
  longint answer_at;
  int lag = -1;
  string name;
  for (int run = 0; run < 3; run++) begin
    name = run == 0 ? "end at answer, no probe" : run == 1 ?
        "end at answer, probe a cycle before the word" : "end at answer, probe with the word";
    start(8);
    l2_latency_min = 30;
    l2_latency_max = 30;
    for (int i = 0; i < 100; i++) begin
      mem[node_addr(i)]     = (i < 99) ? node_addr(i + 1) : 64'd0;
      mem[node_addr(i)+8]   = 64'(i);
      mem[list_b_addr(i)]   = (i < 99) ? list_b_addr(i + 1) : 64'd0;
      mem[list_b_addr(i)+8] = 64'(i);
    end
    allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
    idle(1);
    answer_at = -1;
    for (int c = 0; c < 200 && answer_at < 0; c++) begin
      @(posedge clk);
      #3;
      if (l2_rsp_valid) answer_at = cycle;
    end
    if (run == 0) begin
      for (int c = 0; c < 50 && lag < 0; c++) begin
        if (u_chase.s_word_valid && u_chase.s_word_owner == 0) lag = int'(cycle - answer_at);
        @(posedge clk);
        #3;
      end
      check(lag > 0, $sformatf("%s: word %0d cycles after the L2 answer", name, lag));
    end else begin
      // the probe is sampled at the end of the cycle in which it is driven
      repeat (lag - (run == 1 ? 1 : 0)) @(posedge clk);
      #2;
      probe(index, ctx_gen, list_b_addr(0));
      idle(3);
      check(cnt[`MPF_CNT_CHASE_OFFWALK] == 1, $sformatf(
            "%s: CHASE_OFFWALK %0d", name, cnt[`MPF_CNT_CHASE_OFFWALK]));
      check(words_seen == 1 && u_chase.state_reg[0] == 4'd0 && !u_chase.drain_reg[0], {
            name, ": word taken, entry freed without drain"});
      check(cand_log.size() == 0, {name, ": no candidates from the ended entry"});
      allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h0be, ctx_gen, spread_addr(0), 3'd3, one_slot(48'h40));
      idle(1);
      idle(4);
      check(read_log.size() == 2 && read_log[1] == spread_addr(0) && u_chase.state_reg[0] != 4'd0, {
            name, ": entry 0 allocated and reading again"});
    end
  end
endtask

// an off-walk probe in the cycle a released chase is picked: the read still leaves, and the
// entry drains and is freed without using the word
task automatic case_end_in_sending();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  logic [8:0] index = 9'h0c0;
  logic [63:0] want[$];
  bit ended_sending;
  start(8);
  for (int i = 0; i < 100; i++) begin
    mem[node_addr(i)]     = (i < 99) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8]   = 64'(i);
    mem[list_b_addr(i)]   = (i < 99) ? list_b_addr(i + 1) : 64'd0;
    mem[list_b_addr(i)+8] = 64'(i);
  end
  e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, 0);
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
  idle(1);
  wait_parked(index, 1000);
  idle(20);

  // the op on node 1 releases a hop, and the next op, off the walk, comes two cycles later
  probe(index, ctx_gen, node_addr(1));
  idle(1);
  probe(index, ctx_gen, list_b_addr(0));
  ended_sending = u_chase.state_reg[0] == 4'd2 && u_chase.ending_reg[0];
  idle(200);
  want = e.reads;
  want.push_back(node_addr(9));
  check(ended_sending, "end in sending: entry ending while in SENDING");
  check(cnt[`MPF_CNT_CHASE_OFFWALK] == 1, $sformatf(
        "end in sending: CHASE_OFFWALK %0d", cnt[`MPF_CNT_CHASE_OFFWALK]));
  check(same_reads(read_log, want), $sformatf(
        "end in sending: the read still leaves (%0d reads, want %0d)", read_log.size(), want.size()
        ));
  check(same_cands(cand_log, e.cands) && words_seen == 9,
        "end in sending: the last word is discarded");
  check(u_chase.state_reg[0] == 4'd0 && !u_chase.drain_reg[0] && live_hops(index, 0) == 0,
        "end in sending: entry freed, drain released by the answer");
endtask

// a dropped producer op: the next op loads the read after the one made for its instance
task automatic case_dropped_op();
  slots_t slots = list_slots(48'h10_0000);
  expect_t e;
  walk_t w;
  logic [8:0] index = 9'h0b8;
  int nodes[$] = '{1, 3, 4, 7};
  int last = 8;
  start(8);
  for (int i = 0; i < 100; i++) begin
    mem[node_addr(i)]   = (i < 99) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8] = 64'(i);
  end
  ref_walk_clear(w);
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, node_addr(1), 3'd3, slots);
  idle(1);
  wait_parked(index, 1000);
  for (int k = 1; k <= 8; k++) ref_walk_send(w, node_addr(k));

  // ops on nodes 1, 3 and 4 (the op on 2 is lost): each release is followed by its reads
  for (int g = 0; g < 3; g++) begin
    void'(ref_walk_probe(w, node_addr(nodes[g])));
    probe(index, ctx_gen, node_addr(nodes[g]));
    grant(index, node_addr(nodes[g] + 1), slots);
    idle(2);
    wait_parked(index, 400);
    while (w.ahead.size() < 8) begin
      last++;
      ref_walk_send(w, node_addr(last));
    end
  end
  idle(20);
  e = ref_hop_chain(node_addr(1), 3'd3, slots, index, 8, 4);
  check(w.offwalk == 0 && cnt[`MPF_CNT_CHASE_OFFWALK] == 0, $sformatf(
        "dropped op: no off-walk end (CHASE_OFFWALK %0d)", cnt[`MPF_CNT_CHASE_OFFWALK]));
  check(same_reads(read_log, e.reads), $sformatf(
        "dropped op: eight reads ahead of node 4 (%0d reads, want %0d)",
        read_log.size(),
        e.reads.size()
        ));

  // two lost ops in a row are not followed
  void'(ref_walk_probe(w, node_addr(nodes[3])));
  probe(index, ctx_gen, node_addr(nodes[3]));
  idle(20);
  check(w.offwalk == 1 && cnt[`MPF_CNT_CHASE_OFFWALK] == 1, $sformatf(
        "dropped op: two lost ops end the chase (CHASE_OFFWALK %0d)", cnt[`MPF_CNT_CHASE_OFFWALK]));
endtask

// an entry lives at most 64 ticks of its own age phase
task automatic case_lifetime();
  slots_t slots = list_slots(48'h10_0000);
  logic [8:0] index = 9'h0b2;
  logic [63:0] p = node_addr(1);
  longint born;
  longint gone = 0;
  start(8);
  for (int i = 0; i < 200; i++) begin
    mem[node_addr(i)]   = (i < 199) ? node_addr(i + 1) : 64'd0;
    mem[node_addr(i)+8] = 64'(i);
  end
  allocate(0, `MPF_ALLOC_HOP, index, ctx_gen, p, 3'd3, slots);
  born = cycle;
  idle(1);

  // one op every 200 cycles keeps the parked chase from timing out
  for (int c = 0; c < 6000 && gone == 0; c++) begin
    if (live_hops(index, 0) == 0) gone = cycle;
    else if (c % 200 == 199) begin
      probe(index, ctx_gen, p);
      p = mem_word(p);
      grant(index, p, slots);
    end else idle(1);
  end
  idle(4);
  check(gone != 0 && cnt[`MPF_CNT_CHASE_LIFETIME] == 1, $sformatf(
        "lifetime: chase ended by its age (CHASE_LIFETIME %0d)", cnt[`MPF_CNT_CHASE_LIFETIME]));
  check(gone - born >= 63 * 64 && gone - born <= 64 * 64 + 4, $sformatf(
        "lifetime: ended %0d cycles after allocation", gone - born));
  check(read_log.size() < `MPF_CHASE_HOP_LIFE && cnt[`MPF_CNT_DROP_TIMEOUT] == 0,
        "lifetime: not the read limit or a timeout");
endtask

// late events on distinct producers, two a cycle, overflow the event queue
task automatic case_event_loss();
  slots_t slots;
  int late;
  start(8);
  slots.valid = 4'b0001;
  slots.self_link = 4'b0000;
  slots.alpha = '0;
  slots.beta = '0;
  slots.beta[0] = 48'h7000_0000;
  l2_latency_min = 150;
  l2_latency_max = 160;
  for (int c = 0; c < 16; c++) begin
    allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h100 + 9'(2 * c), ctx_gen, 64'h0000_6200_0000 + 64'(c) * 64,
             3'd3, slots);
    allocate(1, `MPF_ALLOC_RUNAHEAD, 9'h101 + 9'(2 * c), ctx_gen, 64'h0000_6200_0008 + 64'(c) * 64,
             3'd3, slots);
    idle(1);
  end
  idle(60);
  for (int c = 0; c < 16; c++) begin
    probe_valid = 2'b11;
    probe_index[0] = 9'h100 + 9'(2 * c);
    probe_line[0] = (64'h0000_6200_0000 + 64'(c) * 64) >> 6;
    probe_gen[0] = ctx_gen;
    probe_index[1] = 9'h101 + 9'(2 * c);
    probe_line[1] = (64'h0000_6200_0000 + 64'(c) * 64) >> 6;
    probe_gen[1] = ctx_gen;
    idle(1);
  end
  idle(40);
  late = 0;
  foreach (event_kind_log[k]) if (event_kind_log[k] == `MPF_CEVT_LATE) late++;
  check(cnt[`MPF_CNT_DROP_CHASE_EVT] > 0, $sformatf(
        "event loss: DROP_CHASE_EVT counted (%0d)", cnt[`MPF_CNT_DROP_CHASE_EVT]));
  check(late + cnt[`MPF_CNT_DROP_CHASE_EVT] == 32, $sformatf(
        "event loss: %0d delivered and %0d lost of 32", late, cnt[`MPF_CNT_DROP_CHASE_EVT]));
endtask

// stride table verdicts of the specification, for the run-ahead stride-change bound
typedef struct {
  bit seen;
  logic [63:0] last;
  logic signed [23:0] stride;
  int q;
} stride_t;

function automatic bit ref_stride_step(ref stride_t st, input logic [63:0] a);
  logic signed [63:0] diff;
  bit match;
  bit conf;
  if (!st.seen) begin
    st.seen = 1;
    st.last = a;
    st.stride = 0;
    st.q = 0;
    return 0;
  end
  diff  = a - st.last;
  match = diff == 64'(st.stride);
  conf  = st.q >= 2 && match && st.stride != 0;
  if (match) st.q = (st.q == 3) ? 3 : st.q + 1;
  else begin
    if (st.q != 3) st.stride = 24'(diff);
    st.q = (st.q == 0) ? 0 : st.q - 1;
  end
  st.last = a;
  return conf;
endfunction

task automatic case_stride_change();
  slots_t slots;
  stride_t st;
  logic [8:0] index = 9'h0c0;
  logic [63:0] a;
  logic [63:0] want[$];
  int first_new[2];
  int stride_of[$];
  int k = 2;
  start(8);
  slots.valid = 4'b0001;
  slots.self_link = 4'b0000;
  slots.alpha = '0;
  slots.beta = '0;
  slots.beta[0] = 48'h0010_0000;
  first_new = '{-1, -1};
  st.seen = 0;

  // stride 64 from op 0, stride 192 from op 16, base moved by 1 MiB at op 32
  a = 64'h0000_5000_0000;
  for (int n = 0; n < 48; n++) begin
    int s = (n < 16) ? 64 : 192;
    if (n > 0) a = a + 64'(s) + ((n == 32) ? 64'h10_0000 : 64'd0);
    if (ref_stride_step(st, a)) begin
      allocate(0, `MPF_ALLOC_RUNAHEAD, index, ctx_gen, a + 64'(k) * 64'(st.stride), 3'd3, slots);
      want.push_back(a + 64'(k) * 64'(st.stride));
      stride_of.push_back(st.stride);
      if (n >= 16 && n < 32 && first_new[0] < 0 && st.stride == 192) first_new[0] = n;
      if (n >= 32 && first_new[1] < 0) first_new[1] = n;
    end
    idle(1);
    idle(6);
  end
  idle(200);
  check(first_new[0] >= 16 && first_new[0] <= 16 + 4, $sformatf(
        "stride change: new stride read by op %0d", first_new[0]));
  check(first_new[1] >= 32 && first_new[1] <= 32 + 4, $sformatf(
        "base change: new base read by op %0d", first_new[1]));
  check(same_reads(read_log, want), $sformatf(
        "stride change: one read per confident op at a + K * stride (%0d, want %0d)",
        read_log.size(),
        want.size()
        ));
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 0 && cnt[`MPF_CNT_CHASE_LIFETIME] == 0,
        "stride change: entries end by their words");
endtask

// three lists; the producer walks one and now and then jumps to an unread node of another
function automatic logic [63:0] walk_node(input int list, input int i);
  return 64'h0000_4000_0000 + 64'(list) * 64'h100_0000 + 64'(i) * 64'hc0 + 64'(i % 4) * 64'h10;
endfunction

// The expected reads come from the walk reference. A jump whose node shares a hash with one of
// the two reads it is compared with is followed, because the walk check sees only hashes.
task automatic case_random_walks();
  slots_t slots = list_slots(48'h10_0000);
  logic [63:0] want[$];
  logic [63:0] p;
  logic [63:0] chase_next;
  logic [8:0] index;
  walk_t w;
  int pos[3];
  int list;
  int jumps;
  int ends;
  int bad = 0;
  for (int run = 0; run < 2; run++) begin
    start(8);
    index = run ? 9'h1c3 : 9'h1c2;
    for (int l = 0; l < 3; l++) begin
      for (int i = 0; i < 1200; i++) begin
        mem[walk_node(l, i)]   = walk_node(l, i + 1);
        mem[walk_node(l, i)+8] = 64'(i);
      end
    end
    want.delete();
    ref_walk_clear(w);
    ends = 0;
    jumps = 0;
    pos = '{0, 0, 0};
    list = 0;

    // the op on node 0 of list 0 starts the chase: eight reads ahead
    p = walk_node(0, 0);
    chase_next = walk_node(0, 1);
    while (w.ahead.size() < 8) begin
      want.push_back(chase_next);
      ref_walk_send(w, chase_next);
      chase_next = mem_word(chase_next);
    end
    allocate(index[0], `MPF_ALLOC_HOP, index, ctx_gen, walk_node(0, 1), 3'd3, slots);
    idle(1);
    for (int op = 0; op < 40; op++) begin
      logic [63:0] x;
      wait_parked(index, 600);
      if ($urandom_range(4) == 0) begin
        // jump 100 nodes past anything read in another list
        list = (list + 1 + $urandom_range(1)) % 3;
        pos[list] = pos[list] + 100;
        x = walk_node(list, pos[list]);
        jumps++;
      end else begin
        x = mem_word(p);
        pos[list] = pos[list] + 1;
      end
      p = x;

      // an off-walk end restarts the chase from the op's self-link candidate
      if (ref_walk_probe(w, x)) begin
        ends++;
        ref_walk_clear(w);
        chase_next = mem_word(x);
      end
      while (w.ahead.size() < 8) begin
        want.push_back(chase_next);
        ref_walk_send(w, chase_next);
        chase_next = mem_word(chase_next);
      end
      probe(index, ctx_gen, x);
      grant(index, mem_word(x), slots);
      idle(2);
    end
    wait_parked(index, 600);
    idle(20);
    if (!same_reads(
            read_log, want
        ) || cnt[`MPF_CNT_CHASE_OFFWALK] != ends || live_hops(
            index, 0
        ) != 1) begin
      bad++;
      foreach (want[k])
      if (k < read_log.size() && read_log[k] != want[k]) begin
        $display("first difference at read %0d: %h, want %h", k, read_log[k], want[k]);
        break;
      end
      $display("random walks %0d: %0d reads (want %0d), CHASE_OFFWALK %0d (want %0d)", run,
               read_log.size(), want.size(), cnt[`MPF_CNT_CHASE_OFFWALK], ends);
    end
    $display("random walks %0d: %0d jumps, %0d off-walk ends", run, jumps, ends);
  end
  check(bad == 0, "random walks: reads and CHASE_OFFWALK follow the walk reference");
endtask

// a follower whose leader leaves WAIT without its word sends its own read
task automatic case_follow_resend();
  slots_t slots = one_slot(48'h40);
  slots_t hop_slots = list_slots(48'h10_0000);
  logic [63:0] a = 64'h0000_6000_0000;
  logic [63:0] b = 64'h0000_6000_1000;
  logic [63:0] c = 64'h0000_6000_2000;

  // leader noticed: the hop follower reads for itself and is not counted as a second hop
  start(8);
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h030, ctx_gen, 64'h8, 3'd3, slots);
  idle(1);
  allocate(1, `MPF_ALLOC_HOP, 9'h031, ctx_gen, 64'h10, 3'd3, hop_slots);
  idle(1);
  idle(40);
  check(read_log.size() == 2, $sformatf(
        "follow resend: both entries send a value read (got %0d)", read_log.size()));
  check(count_notes(`MPF_NOTE_NULL) == 2 && count_notes(`MPF_NOTE_OTHER) == 0,
        "follow resend: a NULL notice for each entry, no local read");
  check(cnt[`MPF_CNT_HOPS] == 1, "follow resend: one hop read");
  check(live_hops(9'h031, 0) == 0, "follow resend: hop chain ended");

  // leader timed out with its read held ahead of the request unit
  start(8);
  l2_ready_mode = 2;
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h040, ctx_gen, a, 3'd3, slots);
  idle(1);
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h041, ctx_gen, b, 3'd3, slots);
  idle(1);
  idle(4);
  check(!xreq_ready, "follow resend: request unit full");
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h042, ctx_gen, c, 3'd3, slots);
  idle(1);

  // joined late, so the leader times out first
  idle(100);
  allocate(0, `MPF_ALLOC_RUNAHEAD, 9'h043, ctx_gen, c + 8, 3'd3, slots);
  idle(1);
  idle(200);
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 3 && count_notes(`MPF_NOTE_OTHER) == 0,
        "follow resend: three reads time out, the follower gets no notice");
  check(read_log.size() == 4, $sformatf(
        "follow resend: the follower sends its own read (got %0d)", read_log.size()));
  idle(300);
  check(cnt[`MPF_CNT_DROP_TIMEOUT] == 4, "follow resend: the follower times out once");
  l2_ready_mode = 0;
  idle(200);
  check(words_seen == 4 && cand_log.size() == 0, "follow resend: late words discarded");
  check(u_chase.drain_reg == '0, "follow resend: every drained entry released");
endtask

// +CASE=<name> runs one case
function automatic bit selected(input string name);
  string only;
  if (!$value$plusargs("CASE=%s", only)) return 1;
  return only == name;
endfunction

task automatic run_cases();
  if (selected("list_walk")) begin
    $display("case list_walk");
    case_list_walk();
  end
  if (selected("list_lead")) begin
    $display("case list_lead");
    case_list_lead();
  end
  if (selected("cyclic_list")) begin
    $display("case cyclic_list");
    case_cyclic_list();
  end
  if (selected("null_list")) begin
    $display("case null_list");
    case_null_list();
  end
  if (selected("runahead_late")) begin
    $display("case runahead_late");
    case_runahead_late();
  end
  if (selected("timeout")) begin
    $display("case timeout");
    case_timeout();
  end
  if (selected("timeout_reuse")) begin
    $display("case timeout_reuse");
    case_timeout_reuse();
  end
  if (selected("event_burst")) begin
    $display("case event_burst");
    case_event_burst();
  end
  if (selected("context_switch")) begin
    $display("case context_switch");
    case_context_switch();
  end
  if (selected("error_backpressure")) begin
    $display("case error_backpressure");
    case_error_backpressure();
  end
  if (selected("full_tracker")) begin
    $display("case full_tracker");
    case_full_tracker();
  end
  if (selected("last_entry")) begin
    $display("case last_entry");
    case_last_entry();
  end
  if (selected("tlb_flush")) begin
    $display("case tlb_flush");
    case_tlb_flush();
  end
  if (selected("reset_mid_traffic")) begin
    $display("case reset_mid_traffic");
    case_reset_mid_traffic();
  end
  if (selected("random_runahead")) begin
    $display("case random_runahead");
    case_random_runahead();
  end
  if (selected("runahead_dup")) begin
    $display("case runahead_dup");
    case_runahead_dup();
  end
  if (selected("cycles")) begin
    $display("case cycles");
    case_cycles();
  end
  if (selected("shared_line_list")) begin
    $display("case shared_line_list");
    case_shared_line_list();
  end
  if (selected("offwalk_restart")) begin
    $display("case offwalk_restart");
    case_offwalk_restart();
  end
  if (selected("self_node_then_list")) begin
    $display("case self_node_then_list");
    case_self_node_then_list();
  end
  if (selected("second_hop")) begin
    $display("case second_hop");
    case_second_hop();
  end
  if (selected("probe_sending")) begin
    $display("case probe_sending");
    case_probe_sending();
  end
  if (selected("producer_burst")) begin
    $display("case producer_burst");
    case_producer_burst();
  end
  if (selected("overtaken")) begin
    $display("case overtaken");
    case_overtaken();
  end
  if (selected("end_at_answer")) begin
    $display("case end_at_answer");
    case_end_at_answer();
  end
  if (selected("end_in_sending")) begin
    $display("case end_in_sending");
    case_end_in_sending();
  end
  if (selected("dropped_op")) begin
    $display("case dropped_op");
    case_dropped_op();
  end
  if (selected("lifetime")) begin
    $display("case lifetime");
    case_lifetime();
  end
  if (selected("event_loss")) begin
    $display("case event_loss");
    case_event_loss();
  end
  if (selected("stride_change")) begin
    $display("case stride_change");
    case_stride_change();
  end
  if (selected("follow_resend")) begin
    $display("case follow_resend");
    case_follow_resend();
  end
  if (selected("random_walks")) begin
    $display("case random_walks");
    case_random_walks();
  end
endtask
