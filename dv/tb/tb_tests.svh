// test library

localparam int CtrlEn = 1 << `MPF_CTRL_EN;
localparam int CtrlStride = 1 << `MPF_CTRL_STRIDE_EN;
localparam int CtrlDirect = 1 << `MPF_CTRL_DIRECT_EN;
localparam int CtrlRunahead = 1 << `MPF_CTRL_RUNAHEAD_EN;
localparam int CtrlHop = 1 << `MPF_CTRL_HOP_EN;
localparam int CtrlL1 = 1 << `MPF_CTRL_L1_EN;
localparam int CtrlDirectOnly = CtrlEn | CtrlDirect | CtrlL1;
localparam int CtrlNoChase = CtrlEn | CtrlStride | CtrlDirect | CtrlL1;

localparam longint unsigned IndexBase = 64'h0000_0010_0000_0000;
localparam longint unsigned TargetBase = 64'h0000_0010_4000_0000;
localparam longint unsigned PoolBase = 64'h0000_0010_8000_0000;
localparam longint unsigned CodeBase = 64'h0000_0000_0001_0000;

// setup

task automatic start(int asid = 1);
  cur_asid = asid;
  prev_asid = asid;
  cur_xlat_en = 1'b1;
  reset_request = 4;
  tick(8);
endtask

task automatic configure(int ctrl, int d = 4, int k_max = 16, int hop_limit = 8,
                         bit strict_stride = 1'b1);
  apb_write_ok(`MPF_REG_CTRL, 32'(ctrl));
  apb_write_ok(`MPF_REG_LIMITS, 32'((hop_limit << 16) | (d << 8) | k_max));
  mpf_model_config(ctrl, d, int'(strict_stride));
  mpf_model_limits(k_max);
endtask

function automatic void map_region(int asid, longint unsigned va, longint unsigned bytes,
                                   int flags = PageUser);
  for (longint unsigned vpn = va >> 12; vpn <= (va + bytes - 1) >> 12; vpn++)
  mpf_env_map(asid, longint'(vpn), page_ppn(asid, longint'(vpn)), flags);
endfunction

function automatic void poke(int asid, longint unsigned va, longint unsigned data);
  void'(mpf_env_write_va(asid, longint'(va), longint'(data)));
endfunction

function automatic longint unsigned peek(int asid, longint unsigned va);
  longint ppn;
  int flags;
  if (mpf_env_walk(asid, longint'(va[47:12]), ppn, flags) == 0) return 0;
  return longint'(mpf_env_read64((ppn << 12) | longint'(va[11:0] & 12'hff8)));
endfunction

function automatic longint pa_line_of(int asid, longint unsigned va);
  longint ppn;
  int flags;
  void'(mpf_env_walk(asid, longint'(va[47:12]), ppn, flags));
  return (ppn << 6) | longint'(va[11:6]);
endfunction

// index loop: ld x5 <- index[i]; x6 = (x5 << shift) + x11; ld x7 <- target[x6]
longint unsigned loop_pc = CodeBase;

function automatic void index_iteration(int asid, longint unsigned pc, longint unsigned index_va,
                                        longint unsigned base, int shift, bit one_group = 1'b0);
  longint unsigned index = peek(asid, index_va);
  longint unsigned target = base + (index << shift);
  push_insn(pc, op_ld(5, 10, 0), 2'b00, index_va, index);
  push_insn(pc + 4, op_slli(6, 5, shift));
  push_insn(pc + 8, op_add(6, 6, 11));
  push_insn(pc + 12, op_ld(7, 6, 0), 2'b00, target, peek(asid, target));
  if (one_group) push_break();
  push_insn(pc + 16, op_addi(10, 10, 8));
  push_insn(pc + 20, op_bne(10, 12));
endfunction

function automatic void index_setup(int asid, longint unsigned pc, int count, int span,
                                    int shift = 3, longint unsigned index_base = IndexBase,
                                    longint unsigned target_base = TargetBase);
  map_region(asid, index_base, longint'(count) * 8 + 4096);
  map_region(asid, target_base, (longint'(span) << shift) + 4096);
  for (int i = 0; i < count; i++) poke(asid, index_base + 8 * i, longint'(rnd(span)));
  push_insn(pc - 8, op_lui(10, 0));
  push_insn(pc - 4, op_lui(11, 0));
endfunction

function automatic void index_loop(int asid, longint unsigned pc, int first, int count,
                                   int idle = 0, longint unsigned index_base = IndexBase,
                                   longint unsigned target_base = TargetBase, int shift = 3);
  for (int i = first; i < first + count; i++) begin
    index_iteration(asid, pc, index_base + 8 * i, target_base, shift);
    push_idle(idle);
  end
endfunction

// linked list: 16-byte nodes, next at +0 and value at +8, one node per line
longint unsigned list_node[$];

function automatic void list_build(int asid, int nodes, bit cyclic,
                                   longint unsigned base = PoolBase);
  int order[$];
  map_region(asid, base, longint'(nodes) * 256 + 4096);
  for (int i = 0; i < nodes; i++) order.push_back(i);
  order.shuffle();
  list_node.delete();
  for (int i = 0; i < nodes; i++)
  list_node.push_back(base + 256 * longint'(order[i]) + 64 * longint'(rnd(4)));
  for (int i = 0; i < nodes; i++) begin
    longint unsigned next = i + 1 < nodes ? list_node[i+1] : (cyclic ? list_node[0] : 0);
    poke(asid, list_node[i], next);
    poke(asid, list_node[i] + 8, rnd64());
  end
endfunction

function automatic void list_walk(int asid, int steps, int idle,
                                  longint unsigned pc = CodeBase + 64'h400);
  int nodes = list_node.size();
  push_insn(pc - 4, op_lui(10, 0));
  for (int i = 0; i < steps; i++) begin
    longint unsigned node = list_node[i%nodes];
    longint unsigned next = peek(asid, node);
    push_insn(pc, op_ld(11, 10, 8), 2'b00, node + 8, peek(asid, node + 8));
    push_insn(pc + 4, op_ld(10, 10, 0), 2'b00, node, next);
    push_insn(pc + 8, op_bne(10, 0));
    push_idle(idle);
    if (next == 0) break;
  end
endfunction

function automatic int list_index(longint unsigned va_line);
  foreach (list_node[i]) if (list_node[i] >> 6 == va_line) return i;
  return -1;
endfunction

task automatic wait_retired();
  while (ret_q.size() > 0) tick();
endtask

// directed tests

task automatic test_same_cycle_raw();
  int count = 40;
  start();
  configure(CtrlNoChase);
  map_region(1, PoolBase, 64'h40000);
  map_region(1, IndexBase, 64'h1000);
  push_insn(CodeBase - 4, op_lui(10, 0));
  for (int i = 0; i < count; i++) begin
    longint unsigned pointer = PoolBase + 64'h400 * longint'(i) + 64'h40 * longint'(rnd(8));
    push_insn(CodeBase, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * i, pointer);
    push_insn(CodeBase + 4, op_addi(6, 5, 16));
    push_insn(CodeBase + 8, op_ld(7, 6, 0), 2'b00, pointer + 16, rnd64());
    push_insn(CodeBase + 12, op_addi(10, 10, 8));
    push_break();
    push_idle(3);
  end
  check_end();
  expect_eq("lanes per group (four)", lane_histogram[4], count);
  expect_eq("OBS_RECOGNIZED against hand count", counter_value[`MPF_CNT_OBS_RECOGNIZED], count - 5);
  expect_eq("model direct candidates against hand count", mpf_model_stat(StatExpected + 2),
            count - 5);
endtask

task automatic test_four_lane_chain();
  int count = 60;
  start();
  configure(CtrlNoChase);
  index_setup(1, CodeBase, count, 4096);
  map_region(1, PoolBase, 4096);
  push_insn(CodeBase - 12, op_ld(11, 13, 0), 2'b00, PoolBase, TargetBase);
  for (int i = 0; i < count; i++) begin
    index_iteration(1, CodeBase, IndexBase + 8 * i, TargetBase, 3, 1'b1);
    push_idle(2);
  end
  check_end();
  expect_ge("four-lane groups", lane_histogram[4], count);
  expect_eq("OBS_RECOGNIZED against hand count", counter_value[`MPF_CNT_OBS_RECOGNIZED], count - 5);
endtask

task automatic test_beta_wrap();
  int count = 40;
  longint unsigned c1 = 64'h0000_0000_4000_0000;
  longint unsigned c2 = 64'h0000_0000_4010_0000;
  longint unsigned c3 = 64'h0000_7fff_f000_0000;
  start();
  configure(CtrlDirectOnly);
  map_region(1, IndexBase, 64'h3000);
  map_region(1, c1, count * 4096 + 4096);
  map_region(1, c2, count * 4096 + 4096);
  map_region(1, c3 - count * 4096, count * 4096 + 4096);
  push_insn(CodeBase - 16, op_lui(10, 0));
  push_insn(CodeBase - 12, op_lui(11, 0));
  push_insn(CodeBase - 8, op_lui(12, 0));
  push_insn(CodeBase - 4, op_lui(17, 0));
  for (int i = 0; i < count; i++) begin
    longint unsigned step = 64'h1000 * longint'(i);
    // beta of c1 is 2^30 - 2^47, inside 48 bits; c2 and c3 fall just outside on either side
    longint unsigned v1 = 64'h0000_8000_0000_0000 + step;
    longint unsigned v2 = 64'h0000_8000_8000_0000 + step;
    longint unsigned v3 = -64'h2000_0000 - step;
    push_insn(CodeBase, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * i, v1);
    push_insn(CodeBase + 4, op_add(6, 5, 11));
    push_insn(CodeBase + 8, op_ld(7, 6, 0), 2'b00, c1 + step, rnd64());
    push_insn(CodeBase + 12, op_ld(8, 10, 64'h1000), 2'b00, IndexBase + 64'h1000 + 8 * i, v2);
    push_insn(CodeBase + 16, op_add(9, 8, 12));
    push_insn(CodeBase + 20, op_ld(14, 9, 0), 2'b00, c2 + step, rnd64());
    push_insn(CodeBase + 24, op_ld(15, 10, 64'h800), 2'b00, IndexBase + 64'h2000 + 8 * i, v3);
    push_insn(CodeBase + 28, op_add(16, 15, 17));
    push_insn(CodeBase + 32, op_ld(18, 16, 0), 2'b00, c3 - step, rnd64());
    push_insn(CodeBase + 36, op_addi(10, 10, 8));
    push_idle(4);
  end
  check_end();
  expect_eq("OBS_RECOGNIZED against hand count", counter_value[`MPF_CNT_OBS_RECOGNIZED], count - 5);
  expect_eq("LINKS_ALLOCATED against hand count", counter_value[`MPF_CNT_LINKS_ALLOCATED], 3);
endtask

task automatic test_page_cross();
  int count = 400;
  longint unsigned misaligned = IndexBase + 64'h10_0000;
  start();
  configure(CtrlAll);
  index_setup(1, CodeBase, count, 8192);
  // one page each: fault, no U, not cacheable, unmapped
  mpf_env_map(1, longint'((TargetBase >> 12) + 3), page_ppn(1, longint'((TargetBase >> 12) + 3)),
              PageFault);
  mpf_env_map(1, longint'((TargetBase >> 12) + 5), page_ppn(1, longint'((TargetBase >> 12) + 5)),
              PageR | PageC);
  mpf_env_map(1, longint'((TargetBase >> 12) + 7), page_ppn(1, longint'((TargetBase >> 12) + 7)),
              PageR | PageU);
  mpf_env_map(1, longint'((TargetBase >> 12) + 9), page_ppn(1, longint'((TargetBase >> 12) + 9)),
              PageFault);
  // run-ahead of a misaligned word crosses its 8-byte word
  map_region(1, misaligned, 64'h2000);
  for (int i = 0; i < count; i++) begin
    index_iteration(1, CodeBase, IndexBase + 8 * i, TargetBase, 3);
    if (i < 200) begin
      longint unsigned value = longint'(rnd(512));
      push_insn(CodeBase + 64'h100, op_lw(20, 21, 6), 2'b00, misaligned + 6 + 8 * i, value);
      push_insn(CodeBase + 64'h104, op_slli(22, 20, 3));
      push_insn(CodeBase + 64'h108, op_add(22, 22, 11));
      push_insn(CodeBase + 64'h10c, op_ld(23, 22, 0), 2'b00, TargetBase + (value << 3), rnd64());
    end
    push_idle(1);
  end
  check_end(1'b0);
  expect_ge("DROP_FAULT", counter_value[`MPF_CNT_DROP_FAULT], 1);
  expect_ge("DROP_PERM", counter_value[`MPF_CNT_DROP_PERM], 1);
  expect_ge("DROP_CROSS", counter_value[`MPF_CNT_DROP_CROSS], 1);
  expect_ge("walks", walks_seen, 10);
endtask

task automatic test_noncanon_null();
  longint unsigned values[$];
  start();
  configure(CtrlDirectOnly);
  map_region(1, IndexBase, 64'h1000);
  map_region(1, PoolBase, 64'h40000);
  for (int i = 0; i < 20; i++) values.push_back(PoolBase + 64'h400 * longint'(i));
  for (int i = 0; i < 10; i++) values.push_back(0);
  for (int i = 0; i < 10; i++) values.push_back(64'h8000_0000_0000_0000 + 64'h1000 * longint'(i));
  for (int i = 0; i < 10; i++) values.push_back(64'h7fff_ffff_ffff_fff8 - longint'(i));
  push_insn(CodeBase - 4, op_lui(10, 0));
  foreach (values[i]) begin
    push_insn(CodeBase, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * i, values[i]);
    // the consumer is skipped when the pointer is bad, as behind a null check
    if (i < 20) begin
      push_insn(CodeBase + 4, op_addi(6, 5, 16));
      push_insn(CodeBase + 8, op_ld(7, 6, 0), 2'b00, values[i] + 16, rnd64());
    end
    push_insn(CodeBase + 12, op_addi(10, 10, 8));
    push_idle(4);
  end
  check_end();
  expect_eq("DROP_NULL against hand count", counter_value[`MPF_CNT_DROP_NULL], 10);
  expect_eq("DROP_NONCANON against hand count", counter_value[`MPF_CNT_DROP_NONCANON], 20);
endtask

task automatic test_dropped_producer();
  int count = 60;
  longint unsigned pc_b = CodeBase + 64'h200;
  start();
  configure(CtrlDirectOnly);
  map_region(1, IndexBase, 64'h4000);
  map_region(1, PoolBase, 64'h80000);
  pack_loads = 4;
  push_insn(CodeBase - 4, op_lui(10, 0));
  // producer record dropped as the third load of its group on every other instance
  for (int i = 0; i < count; i++) begin
    longint unsigned pointer = PoolBase + 64'h400 * longint'(i);
    if (i % 2 == 0) begin
      push_insn(CodeBase + 64'h80, op_ld(20, 21, 0), 2'b00, IndexBase + 64'h2000, 1);
      push_insn(CodeBase + 64'h84, op_ld(22, 21, 8), 2'b00, IndexBase + 64'h2008, 2);
    end
    push_insn(CodeBase, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * i, pointer);
    push_break();
    push_insn(CodeBase + 4, op_addi(6, 5, 16));
    push_insn(CodeBase + 8, op_ld(7, 6, 0), 2'b00, pointer + 16, rnd64());
    push_insn(CodeBase + 12, op_addi(10, 10, 8));
    push_break();
    push_idle(4);
  end
  // consumer of instance i retires after instance i + 1 has trained
  push_insn(pc_b - 4, op_lui(12, 0));
  for (int i = 0; i < count; i++) begin
    longint unsigned pointer = PoolBase + 64'h4_0000 + 64'h400 * longint'(i);
    push_insn(pc_b, op_ld(5, 12, 0), 2'b00, IndexBase + 64'h1000 + 8 * i, pointer);
    push_idle(12);
    if (i > 0)
      push_insn(pc_b + 4, op_ld(7, 8, 16), 2'b00,
                PoolBase + 64'h4_0000 + 64'h400 * longint'(i - 1) + 16, rnd64());
    push_insn(pc_b + 8, op_addi(8, 5, 0));
    push_insn(pc_b + 12, op_addi(12, 12, 8));
    push_idle(4);
  end
  check_end();
  expect_eq("DROP_RECORD against hand count", counter_value[`MPF_CNT_DROP_RECORD], count / 2);
  pack_loads = 2;
endtask

task automatic test_one_pc_loop();
  int count = 3000;
  start();
  configure(CtrlAll);
  map_region(1, IndexBase, longint'(count) * 8 + 64'h2000);
  push_insn(CodeBase - 4, op_lui(10, 0));
  for (int i = 0; i < count; i++) begin
    push_insn(CodeBase, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * i, rnd64());
    push_insn(CodeBase + 4, op_addi(10, 10, 8));
    push_insn(CodeBase + 8, op_bne(10, 11));
  end
  check_end();
  expect_eq("OB_SUPERSEDED against the model", counter_value[`MPF_CNT_OB_SUPERSEDED],
            mpf_model_counter(`MPF_CNT_OB_SUPERSEDED));
  expect_eq("DROP_LINK_QUEUE", counter_value[`MPF_CNT_DROP_LINK_QUEUE], 0);
  expect_ge("stride prefetches", issued[`MPF_REQ_PF_L2], count / 8 - 8);
  $display("MEASURE one_pc_loop: %0d loads in %0d groups", user_loads_driven, groups_driven);
endtask

task automatic test_one_bank_loop();
  int count = 1000;
  longint unsigned second = IndexBase + 64'h8000;
  start();
  configure(CtrlAll);
  index_setup(1, CodeBase, count, 4096);
  map_region(1, second, longint'(count) * 8 + 4096);
  for (int i = 0; i < count; i++) poke(1, second + 8 * i, longint'(rnd(4096)));
  for (int i = 0; i < count; i++) begin
    longint unsigned first_index = peek(1, IndexBase + 8 * i);
    longint unsigned second_index = peek(1, second + 8 * i);
    // load pcs are 8 apart, so hash bit 0 (bank) is the same for all four
    push_insn(CodeBase, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * i, first_index);
    push_insn(CodeBase + 4, op_slli(6, 5, 3));
    push_insn(CodeBase + 8, op_ld(8, 13, 0), 2'b00, second + 8 * i, second_index);
    push_insn(CodeBase + 12, op_add(6, 6, 11));
    push_insn(CodeBase + 16, op_ld(7, 6, 0), 2'b00, TargetBase + (first_index << 3), rnd64());
    push_insn(CodeBase + 20, op_slli(9, 8, 3));
    push_insn(CodeBase + 28, op_add(9, 9, 11));
    push_insn(CodeBase + 24, op_ld(14, 9, 0), 2'b00, TargetBase + (second_index << 3), rnd64());
    push_insn(CodeBase + 32, op_addi(10, 10, 8));
    push_insn(CodeBase + 36, op_addi(13, 13, 8));
  end
  check_end();
  expect_eq("DROP_LINK_QUEUE", counter_value[`MPF_CNT_DROP_LINK_QUEUE], 0);
  expect_eq("OB_SUPERSEDED against the model", counter_value[`MPF_CNT_OB_SUPERSEDED],
            mpf_model_counter(`MPF_CNT_OB_SUPERSEDED));
  $display("MEASURE one_bank_loop: %0d loads in %0d groups", user_loads_driven, groups_driven);
endtask

function automatic void map_context(int asid, int count, int span);
  map_region(asid, IndexBase, longint'(count) * 8 + 4096);
  map_region(asid, TargetBase, longint'(span) * 8 + 4096);
  for (int i = 0; i < count; i++) poke(asid, IndexBase + 8 * i, longint'(rnd(span)));
endfunction

task automatic test_switch_traffic();
  int count = 1200;
  start(1);
  configure(CtrlAll);
  tlb_lat_min = 10;
  tlb_lat_max = 40;
  for (int asid = 1; asid <= 4; asid++) map_context(asid, count, 4096);
  push_insn(CodeBase - 8, op_lui(10, 0));
  push_insn(CodeBase - 4, op_lui(11, 0));
  for (int i = 0; i < count; i++) begin
    int asid = 1 + i / 300;
    if (i > 0 && i % 300 == 0) push_switch(asid);
    if (i == 450 || i == 1000) push_flush();
    index_iteration(asid, CodeBase, IndexBase + 8 * i, TargetBase, 3);
  end
  check_end(1'b0);
  expect_ge("requests after the last switch", issued_after_switch, 1);
  expect_ge("context events", ctx_events, 5);
endtask

task automatic test_reset_traffic();
  int count = 900;
  start(5);
  tlb_lat_min = 30;
  tlb_lat_max = 60;
  map_context(5, count, 8192);
  push_insn(CodeBase - 8, op_lui(10, 0));
  push_insn(CodeBase - 4, op_lui(11, 0));
  index_loop(5, CodeBase, 0, count);
  while (ret_q.size() > count * 6 / 2) tick();
  if (tlb_outstanding() == 0 && l2_outstanding() == 0)
    fail("nothing in flight when reset was applied");
  reset_request = 2;
  tick();
  // old answers are presented from the first cycle after reset
  foreach (l2_pending[i]) l2_pending[i].due = cycle;
  foreach (tlb_pending[i]) tlb_pending[i].due = cycle;
  check_end(1'b0);
  expect_ge("DROP_RSP_UNMATCHED after reset", counter_value[`MPF_CNT_DROP_RSP_UNMATCHED],
            l2_prereset_sent);
  expect_ge("DROP_TLB_UNMATCHED after reset", counter_value[`MPF_CNT_DROP_TLB_UNMATCHED],
            tlb_prereset_sent);
  expect_ge("walks after reset", walks_seen, 1);
  $display("MEASURE reset_traffic: %0d l2 and %0d tlb answers from before reset", l2_prereset_sent,
           tlb_prereset_sent);
endtask

task automatic test_first_cycle();
  bit [31:0] data;
  bit err;
  start(3);
  map_context(3, 64, 512);
  map_context(4, 64, 512);
  reset_request = 3;
  l2_inject_bogus(4'h3, 50'h1234);
  tlb_inject_bogus(1'b1, 36'h55, 16'd3);
  while (reset_request > 0) tick();
  // rst_n rises at the next falling edge, so everything queued now is seen at the first
  // rising edge with rst_n high
  push_switch(4);
  push_flush();
  push_insn(CodeBase, op_ld(5, 10, 0), 2'b00, IndexBase, 7);
  push_insn(CodeBase + 4, op_ld(6, 10, 8), 2'b00, IndexBase + 8, 9);
  fb_l1_q.push_back(12'h801);
  fb_l2_q.push_back(12'h004);
  tick();
  if (!rst_n) fail("reset still asserted");
  apb_read(`MPF_REG_ID, data, err);
  expect_eq("ID read in the first cycle", longint'(data), 32'h4d50_0100);
  expect_eq("PSLVERR of the first read", longint'(err), 0);
  check_end();
  apb_read_ok(`MPF_REG_STATUS, data);
  expect_eq("STATUS context generation", longint'(data[19:16]), 1);
  expect_eq("STATUS TLB generation", longint'(data[27:24]), 1);
  expect_eq("USEFUL_L1", counter_value[`MPF_CNT_USEFUL_L1], 1);
  expect_eq("USEFUL_L2", counter_value[`MPF_CNT_USEFUL_L2], 1);
  expect_eq("DROP_RSP_UNMATCHED", counter_value[`MPF_CNT_DROP_RSP_UNMATCHED], 1);
  expect_eq("DROP_TLB_UNMATCHED", counter_value[`MPF_CNT_DROP_TLB_UNMATCHED], 1);
  expect_eq("LOADS", counter_value[`MPF_CNT_LOADS], 2);
endtask

task automatic test_priv_perm();
  int count = 200;
  longint unsigned no_user = TargetBase;
  longint unsigned uncached = TargetBase + 64'h10_0000;
  start();
  configure(CtrlDirectOnly);
  map_region(1, IndexBase, 64'h4000);
  map_region(1, PoolBase, 64'h40000);
  map_region(1, no_user, 64'h4000, PageR | PageC);
  map_region(1, uncached, 64'h4000, PageR | PageU);
  for (int i = 0; i < count; i++) poke(1, IndexBase + 8 * i, longint'(rnd(2048)));
  push_insn(CodeBase - 4, op_lui(10, 0));
  push_insn(CodeBase - 8, op_lui(11, 0));
  // supervisor producer with user pointers, user consumer
  for (int i = 0; i < count; i++) begin
    longint unsigned pointer = PoolBase + 64'h400 * longint'(i % 64);
    push_insn(CodeBase, op_ld(5, 10, 0), 2'b01, IndexBase + 8 * i, pointer);
    push_insn(CodeBase + 4, op_addi(6, 5, 16));
    push_insn(CodeBase + 8, op_ld(7, 6, 0), 2'b00, pointer + 16, rnd64());
    push_insn(CodeBase + 12, op_addi(10, 10, 8), 2'b01);
  end
  // user links into pages without U and without C
  index_loop(1, CodeBase + 64'h100, 0, count, 1, IndexBase, no_user);
  index_loop(1, CodeBase + 64'h200, 0, count, 1, IndexBase, uncached);
  // translation disabled
  push_xlat(1'b0);
  index_loop(1, CodeBase + 64'h300, 0, count, 1, IndexBase, PoolBase);
  wait_retired();
  tick(100);
  push_xlat(1'b1);
  check_end();
  expect_eq("requests issued", issued[0] + issued[1] + issued[2], 0);
  expect_ge("DROP_PERM", counter_value[`MPF_CNT_DROP_PERM], count);
  expect_ge("DROP_XLAT_OFF", counter_value[`MPF_CNT_DROP_XLAT_OFF], count / 2);
endtask

task automatic test_backpressure();
  int count = 1500;
  start();
  configure(CtrlAll);
  l2_ready_pct = 40;
  tlb_ready_pct = 30;
  l2_err_pct = 10;
  tlb_lat_min = 5;
  tlb_lat_max = 60;
  index_setup(1, CodeBase, count, 16384);
  for (int page = 2; page < 32; page += 5)
    mpf_env_map(1, longint'((TargetBase >> 12) + page), page_ppn(
                1, longint'((TargetBase >> 12) + page)), PageFault);
  list_build(1, 60, 1'b0);
  for (int i = 0; i < count; i++) begin
    index_iteration(1, CodeBase, IndexBase + 8 * i, TargetBase, 3);
    if (i % 25 == 10) begin
      l2_inject_bogus(4'(rnd(16)), 50'(rnd64()));
      tlb_inject_bogus(1'(rnd(2)), 36'(rnd64()), 16'd1);
    end
  end
  list_walk(1, 60, 6);
  check_end(1'b0);
  expect_ge("DROP_L2_ERR", counter_value[`MPF_CNT_DROP_L2_ERR], 1);
  expect_ge("fault answers", tlb_faults_sent, 1);
  expect_ge("DROP_FAULT", counter_value[`MPF_CNT_DROP_FAULT], 1);
  expect_ge("bogus L2 answers", l2_bogus_sent, 1);
endtask

task automatic test_switch_inflight();
  int count = 600;
  start(1);
  configure(CtrlAll);
  l2_lat_min = 36;
  l2_lat_max = 40;
  map_context(1, count, 8192);
  map_context(2, count, 8192);
  push_insn(CodeBase - 8, op_lui(10, 0));
  push_insn(CodeBase - 4, op_lui(11, 0));
  index_loop(1, CodeBase, 0, count / 2);
  wait_retired();
  if (l2_outstanding() == 0) fail("no value read in flight at the switch");
  push_switch(2);
  index_loop(2, CodeBase, count / 2, count / 2);
  check_end(1'b0);
  expect_ge("answers returned after the switch", l2_late_sent, 1);
  expect_ge("requests after the switch", issued_after_switch, 1);
endtask

task automatic test_chase_timeout();
  int count = 600;
  start();
  configure(CtrlAll);
  index_setup(1, CodeBase, count, 8192);
  list_build(1, 80, 1'b0);
  index_loop(1, CodeBase, 0, count / 2);
  while (ret_q.size() > count * 6 / 4) tick();
  l2_hold  = 1'b1;
  tlb_hold = 1'b1;
  list_walk(1, 40, 2);
  index_loop(1, CodeBase, count / 2, count / 2);
  wait_retired();
  tick(700);
  l2_hold  = 1'b0;
  tlb_hold = 1'b0;
  check_end(1'b0);
  expect_ge("DROP_TIMEOUT", counter_value[`MPF_CNT_DROP_TIMEOUT], 1);
endtask

task automatic list_test(int nodes, int steps, bit cyclic, int idle);
  int max_ahead = -1000;
  int retired_node = -1;
  start();
  configure(CtrlAll);
  list_build(1, nodes, cyclic);
  list_walk(1, steps, idle);
  vread_lines.delete();
  // follow how far value reads run ahead of the retiring producer
  while (ret_q.size() > 0) begin
    tick();
    if (s_ret_valid != 0)
      for (int lane = 0; lane < 4; lane++)
      if (s_ret_valid[lane] && s_ret_insn[lane*32+:32] == op_ld(10, 10, 0))
        retired_node = list_index(s_ret_va[lane*64+:64] >> 6);
    while (vread_lines.size() > 0) begin
      int node = list_index(vread_lines.pop_front());
      if (verbose) $display("VREAD node %0d, producer at node %0d", node, retired_node);
      if (node >= 0 && retired_node >= 0 && !cyclic && node - retired_node > max_ahead)
        max_ahead = node - retired_node;
    end
  end
  check_end();
  if (!cyclic) $display("MEASURE %s: value reads ran %0d nodes ahead", test_name, max_ahead);
  expect_ge("HOPS", counter_value[`MPF_CNT_HOPS], 1);
  if (!cyclic && nodes > 20) begin
    // one hop of slack for where the producer is counted as retired
    expect_ge("hops ahead of the producer", max_ahead, 7);
    expect_le("hops ahead of the producer", max_ahead, 9);
  end
endtask

task automatic test_list_walk();
  list_test(100, 100, 1'b0, 150);
endtask

task automatic test_list_cyclic();
  list_test(24, 150, 1'b1, 20);
  expect_ge("DROP_FILTER", counter_value[`MPF_CNT_DROP_FILTER], 1);
endtask

task automatic test_list_null();
  list_test(40, 40, 1'b0, 150);
  expect_ge("DROP_NULL", counter_value[`MPF_CNT_DROP_NULL], 1);
endtask

// A value is a pointer into mapped pages, a small index, a value next to a recent load's
// address or, rarely, raw bits. Addresses are drawn on their own, so no consumer address is a
// linear function of any value.
function automatic longint unsigned noise_value(longint unsigned region, longint unsigned recent[$],
                                                output int kind);
  int pick = int'(rnd(100));
  kind = pick < 35 ? 0 : pick < 65 ? 1 : (pick < 95 && recent.size() > 0) ? 2 : 3;
  case (kind)
    0: return region + 8 * longint'(rnd(64'h2_0000));
    1: return longint'(rnd(1024));
    2: return recent[rnd(recent.size())] + 8 * longint'(rnd(65)) - 64'd256;
    default: return rnd64();
  endcase
endfunction

task automatic test_noise();
  int loads = 0;
  int kinds[4] = '{default: 0};
  longint unsigned region = PoolBase;
  longint unsigned recent[$];
  longint prefetches;
  start();
  configure(CtrlAll);
  map_region(1, region, 64'h10_0000);
  for (int r = 5; r <= 12; r++) push_insn(CodeBase - 64'h100 + 4 * r, op_lui(r, 0));
  while (loads < 10000) begin
    int pick = int'(rnd(100));
    longint unsigned pc = CodeBase + 4 * longint'(rnd(64));
    int rd = 5 + int'(rnd(8));
    int rs = 5 + int'(rnd(8));
    if (pick < 60) begin
      longint unsigned va = region + 8 * longint'(rnd(64'h2_0000));
      int kind;
      longint unsigned value = noise_value(region, recent, kind);
      kinds[kind]++;
      push_insn(pc, op_ld(rd, rs, 0), 2'b00, va, value);
      recent.push_back(va);
      if (recent.size() > 32) void'(recent.pop_front());
      loads++;
    end else if (pick < 80) begin
      push_insn(pc, op_add(rd, rs, 5 + int'(rnd(8))));
    end else begin
      push_insn(pc, op_slli(rd, rs, int'(rnd(4))));
    end
  end
  check_end();
  prefetches = issued[`MPF_REQ_PF_L2] + issued[`MPF_REQ_PF_L1];
  $display("MEASURE noise: %0d loads (values: %0d mapped pointers, %0d small, %0d near, %0d raw)",
           loads, kinds[0], kinds[1], kinds[2], kinds[3]);
  $display(
      "MEASURE noise: %0.2f prefetches per 1,000 loads, %0d prefetches and %0d value reads (target under 1)",
      1000.0 * real'(prefetches) / real'(loads), prefetches, issued[`MPF_REQ_VREAD]);
  if (prefetches * 1000 >= longint'(loads))
    fail("noise target missed: 1 or more prefetches per 1,000 loads");
endtask

task automatic test_latency();
  int count = 40;
  longint unsigned index;
  longint unsigned target;
  start();
  configure(CtrlDirectOnly);
  map_region(1, IndexBase, 64'h1000);
  map_region(1, TargetBase, 64'h1000);
  // training indices stay in lines 0 to 31 of one page, the probe uses line 48
  for (int i = 0; i < count; i++) poke(1, IndexBase + 8 * i, longint'(rnd(256)));
  poke(1, IndexBase + 8 * count, 48 * 8);
  push_insn(CodeBase - 8, op_lui(10, 0));
  push_insn(CodeBase - 4, op_lui(11, 0));
  index_loop(1, CodeBase, 0, count, 3);
  push_idle(100);
  wait_retired();
  tick(120);
  index = peek(1, IndexBase + 8 * count);
  target = TargetBase + (index << 3);
  probe_line = pa_line_of(1, target);
  probe_va = longint'(IndexBase + 8 * count);
  push_insn(CodeBase, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * count, index);
  tick(40);
  push_insn(CodeBase + 4, op_slli(6, 5, 3));
  push_insn(CodeBase + 8, op_add(6, 6, 11));
  push_insn(CodeBase + 12, op_ld(7, 6, 0), 2'b00, target, 0);
  check_end();
  $display("MEASURE latency: %0d cycles from s_ret_valid to m_l2_req_valid (target 6)",
           probe_latency);
  if (probe_latency < 0) fail("probe candidate never reached m_l2_req");
  else expect_le("direct-path latency", probe_latency, 6);
endtask

task automatic test_apb_regs();
  bit [31:0] data;
  bit err;
  start();
  apb_read_ok(`MPF_REG_ID, data);
  expect_eq("ID", longint'(data), 32'h4d50_0100);
  apb_read_ok(`MPF_REG_CTRL, data);
  expect_eq("CTRL reset", longint'(data), 32'h3f);
  apb_read_ok(`MPF_REG_LIMITS, data);
  expect_eq("LIMITS reset", longint'(data), 32'h0008_0410);
  apb_read_ok(`MPF_REG_THRESH, data);
  expect_eq("THRESH reset", longint'(data), 32'h00a0_4002);
  apb_read_ok(`MPF_REG_REENABLE, data);
  expect_eq("REENABLE reset", longint'(data), 65535);
  apb_write_ok(`MPF_REG_LIMITS, 32'h000f_001f);
  apb_read_ok(`MPF_REG_LIMITS, data);
  expect_eq("LIMITS clamped", longint'(data), 32'h0008_0110);
  apb_write_ok(`MPF_REG_LIMITS, 32'h0000_1100);
  apb_read_ok(`MPF_REG_LIMITS, data);
  expect_eq("LIMITS clamped low", longint'(data), 32'h0001_1001);
  apb_write(`MPF_REG_STATUS, 0, err);
  expect_eq("PSLVERR on STATUS write", longint'(err), 1);
  apb_write(`MPF_REG_ID, 0, err);
  expect_eq("PSLVERR on ID write", longint'(err), 1);
  apb_write(12'(`MPF_REG_CNT_BASE + 4), 0, err);
  expect_eq("PSLVERR on counter write", longint'(err), 1);
  apb_read(12'h018, data, err);
  expect_eq("PSLVERR on unmapped read", longint'(err), 1);
  apb_read(12'(`MPF_REG_CNT_BASE + 4 * `MPF_NUM_CNT), data, err);
  expect_eq("PSLVERR past the last counter", longint'(err), 1);
  // counters count and clear
  map_region(1, IndexBase, 64'h1000);
  push_insn(CodeBase, op_ld(5, 10, 0), 2'b00, IndexBase, 1);
  push_insn(CodeBase + 4, op_ld(6, 10, 0), 2'b00, IndexBase, 1);
  push_insn(CodeBase + 8, op_ld(7, 10, 0), 2'b00, IndexBase, 1);
  wait_retired();
  tick(10);
  apb_read_ok(12'(`MPF_REG_CNT_BASE + 4 * `MPF_CNT_LOADS), data);
  expect_eq("LOADS", longint'(data), 3);
  apb_write_ok(`MPF_REG_CTRL, 32'h13f);
  apb_read_ok(`MPF_REG_CTRL, data);
  expect_eq("CTRL after clear", longint'(data), 32'h3f);
  apb_read_ok(12'(`MPF_REG_CNT_BASE + 4 * `MPF_CNT_LOADS), data);
  expect_eq("LOADS after clear", longint'(data), 0);
endtask

// four user loads in a group

longint four_load_groups = 0;

always @(posedge clk) if (rst_n && group_user_loads() == 4) four_load_groups++;

task automatic test_four_loads();
  int count = 64;
  int user_loads = 0;
  int dropped = 0;
  longint unsigned r_value = 0;
  longint unsigned pool_r = PoolBase + 64'h8_0000;
  start();
  configure(CtrlDirectOnly);
  map_region(1, IndexBase, 64'ha000);
  map_region(1, TargetBase, 64'h9000);
  map_region(1, PoolBase, 64'h8_0000 + longint'(count) * 64'h400 + 64'h1000);
  for (int r = 10; r <= 16; r++) push_insn(CodeBase - 64'h40 + 4 * r, op_lui(r, 0));
  pack_loads = 4;

  // P (x5) feeds C, S (x21) feeds D, R (x20) feeds E. S is the second user load of odd
  // iterations and the fourth of even ones, R is the second user load every fourth iteration.
  for (int i = 0; i < count; i++) begin
    int mode = i % 4;
    longint unsigned index = longint'(rnd(4096));
    longint unsigned s_value = PoolBase + 64'h400 * longint'(i) + 64'h40 * longint'(rnd(8));
    longint unsigned r_next = pool_r + 64'h400 * longint'(i) + 64'h40 * longint'(rnd(8));
    bit [31:0] load_p = op_ld(5, 10, 0);
    bit [31:0] load_q = op_ld(8, 15, 0);
    bit [31:0] load_r = op_ld(20, 14, 0);
    bit [31:0] load_s = op_ld(21, 13, 0);
    longint unsigned va_p = IndexBase + 8 * i;
    longint unsigned va_q = IndexBase + 64'h2000 + 8 * i;
    longint unsigned va_r = IndexBase + 64'h4000 + 8 * i;
    longint unsigned va_s = IndexBase + 64'h6000 + 8 * i;

    push_break();
    case (mode)
      0: begin
        push_insn(CodeBase, load_p, 2'b00, va_p, index);
        push_insn(CodeBase + 4, load_q, 2'b00, va_q, rnd64());
        push_insn(CodeBase + 8, load_r, 2'b00, va_r, r_next);
        push_insn(CodeBase + 12, load_s, 2'b00, va_s, s_value);
        r_value = r_next;
        user_loads += 4;
        dropped += 2;
      end
      1: begin
        push_insn(CodeBase, load_p, 2'b00, va_p, index);
        push_insn(CodeBase + 12, load_s, 2'b00, va_s, s_value);
        push_insn(CodeBase + 8, load_r, 2'b00, va_r, r_next);
        r_value = r_next;
        user_loads += 3;
        dropped += 1;
      end
      2: begin
        push_insn(CodeBase, load_p, 2'b00, va_p, index);
        push_insn(CodeBase + 8, load_r, 2'b00, va_r, r_next);
        push_insn(CodeBase + 4, load_q, 2'b00, va_q, rnd64());
        push_insn(CodeBase + 12, load_s, 2'b00, va_s, s_value);
        r_value = r_next;
        user_loads += 4;
        dropped += 2;
      end
      default: begin
        // a supervisor load in lane 0 takes no record, so lanes 1 and 2 are the two oldest
        push_insn(CodeBase + 16, op_ld(24, 16, 0), 2'b01, IndexBase + 64'h8000 + 8 * i, rnd64());
        push_insn(CodeBase, load_p, 2'b00, va_p, index);
        push_insn(CodeBase + 12, load_s, 2'b00, va_s, s_value);
        push_insn(CodeBase + 8, load_r, 2'b00, va_r, r_next);
        r_value = r_next;
        user_loads += 3;
        dropped += 1;
      end
    endcase
    push_break();

    push_insn(CodeBase + 20, op_slli(6, 5, 3));
    push_insn(CodeBase + 24, op_add(6, 6, 11));
    push_insn(CodeBase + 28, op_ld(7, 6, 0), 2'b00, TargetBase + (index << 3), rnd64());
    push_insn(CodeBase + 32, op_addi(22, 21, 16));
    push_insn(CodeBase + 36, op_ld(23, 22, 0), 2'b00, s_value + 16, rnd64());
    push_insn(CodeBase + 40, op_ld(25, 20, 8), 2'b00, r_value + 8, rnd64());
    user_loads += 3;
    push_break();
    push_idle(3);
  end
  check_end();
  pack_loads = 2;

  expect_eq("four-load groups seen at the tap", four_load_groups, count / 2);
  expect_eq("LOADS against hand count", counter_value[`MPF_CNT_LOADS], user_loads);
  expect_eq("DROP_RECORD against hand count", counter_value[`MPF_CNT_DROP_RECORD], dropped);
  expect_eq("RECORDS against hand count", counter_value[`MPF_CNT_RECORDS], user_loads - dropped);
  expect_eq("DROP_OB_PURGE", counter_value[`MPF_CNT_DROP_OB_PURGE], mpf_model_counter(
            `MPF_CNT_DROP_OB_PURGE));
  // every observation naming a dropped S instance is purged at the next S op
  expect_ge("model DROP_OB_PURGE", mpf_model_counter(`MPF_CNT_DROP_OB_PURGE), count / 2 - 2);
  // P alone can be recognized at most once per iteration
  expect_ge("OBS_RECOGNIZED beyond the P link", counter_value[`MPF_CNT_OBS_RECOGNIZED], count + 8);
  expect_ge("direct prefetches", issued[`MPF_REQ_PF_L1], count);
endtask

// output queue withdrawal

localparam int CtrlHopOnly = CtrlEn | CtrlHop;
localparam int SegmentNodes = 24;
localparam int SegmentSteps = 12;
localparam longint unsigned PointerBase = 64'h0000_0010_c000_0000;
localparam longint unsigned ListCode = CodeBase + 64'h400;

task automatic counter_now(int index, output longint value);
  bit [31:0] data;
  apb_read_ok(12'(`MPF_REG_CNT_BASE + 4 * index), data);
  value = longint'(data);
endtask

function automatic void list_copy(int from_asid, int to_asid, longint unsigned base);
  map_region(to_asid, base, longint'(list_node.size()) * 256 + 4096);
  foreach (list_node[i]) begin
    poke(to_asid, list_node[i], peek(from_asid, list_node[i]));
    poke(to_asid, list_node[i] + 8, peek(from_asid, list_node[i] + 8));
  end
endfunction

// The lui makes x10 not load-dependent, so a walk can start anywhere in the list and the
// producer's first op predicts without an observation.
function automatic void list_steps(int asid, int first, int steps, int idle, bit restart = 1'b1);
  if (restart) push_insn(ListCode - 4, op_lui(10, 0));
  for (int i = first; i < first + steps; i++) begin
    longint unsigned node = list_node[i];
    push_insn(ListCode, op_ld(11, 10, 8), 2'b00, node + 8, peek(asid, node + 8));
    push_insn(ListCode + 4, op_ld(10, 10, 0), 2'b00, node, peek(asid, node));
    push_insn(ListCode + 8, op_bne(10, 0));
    push_idle(idle);
  end
endfunction

function automatic longint unsigned pointer_step(int i);
  longint unsigned pointer = PointerBase + 64'h400 * longint'(i) + 64'h40 * longint'(rnd(8));
  push_insn(CodeBase, op_ld(5, 12, 0), 2'b00, IndexBase + 8 * i, pointer);
  push_insn(CodeBase + 4, op_addi(6, 5, 16));
  push_insn(CodeBase + 8, op_ld(7, 6, 0), 2'b00, pointer + 16, rnd64());
  return pointer;
endfunction

task automatic wait_request(int limit, output bit seen);
  seen = 1'b0;
  for (int i = 0; i < limit && !seen; i++) begin
    tick();
    seen = m_l2_req_valid && rst_n;
  end
endtask

// Walks a fresh segment with the L2 ready, then stalls the producer's next value read at
// m_l2_req. Returns the value reads issued by the segment.
longint segment_cycle;
longint held_cycle;
longint held_line;

task automatic stall_value_read(int asid, int segment, output longint reads, output bit stalled);
  longint reads_before = issued[`MPF_REQ_VREAD];
  bit seen;
  segment_cycle = cycle;
  list_steps(asid, segment * SegmentNodes, SegmentSteps, 20);
  wait_retired();
  tick(60);
  reads   = issued[`MPF_REQ_VREAD] - reads_before;
  l2_hold = 1'b1;
  list_steps(asid, segment * SegmentNodes + SegmentSteps, 1, 0, 1'b0);
  wait_request(200, seen);
  held_cycle = cycle;
  held_line  = seen ? longint'(m_l2_req_line) : -1;
  // accepted reads are answered while the head waits
  tick(60);
  stalled = m_l2_req_valid && m_l2_req_type == `MPF_REQ_VREAD;
endtask

// reference walk check of one segment
// The send cycle of a read is not seen. It is bounded by the answer to the chase's previous
// read and by its arrival at m_l2_req, and every order of reads and probes within the bounds
// is followed.
localparam int WithdrawHopLimit = 4;
localparam int ProbeEarly = 3;
localparam int ProbeLate = 6;
localparam int SendLate = 2;
localparam int WordEarly = 2;
localparam int WordLate = 12;

typedef struct {
  bit live;
  int start;
  int reads;
  int hops;
  int behind;
  int behind_first;
  int behind_second;
  bit held_done;
  int outcome_low;
  int outcome_high;
} walk_state_t;

int walk_op_node[$];
longint walk_probe_early[$];
longint walk_probe_late[$];
int walk_read_node[$];
longint walk_read_late[$];
longint walk_answer[int];
bit walk_outcome[int];
bit walk_visited[string];
int withdraw_sure = 0;
int withdraw_unsure = 0;

// earliest cycle in which the current chase can send the read of its next node
function automatic longint walk_send_early(walk_state_t state);
  int last;
  if (state.reads == 0) begin
    foreach (walk_op_node[i]) if (walk_op_node[i] == state.start) return walk_probe_early[i] + 1;
    return 0;
  end
  last = state.start + state.reads;
  if (!walk_answer.exists(last)) return longint'(1) << 40;
  return walk_answer[last] + WordEarly;
endfunction

// whether a chase ended by the last op can have sent a read that was never accepted
function automatic void walk_pending(walk_state_t state, longint probe_early, longint probe_late,
                                     output bit none, output bit one);
  longint early = walk_send_early(state);
  longint late = state.reads == 0 ? early + WordLate : early - WordEarly + WordLate;
  none = 1'b1;
  one  = 1'b0;
  if (state.held_done) begin
    none = 1'b0;
    one  = 1'b1;
  end else if (state.hops < WithdrawHopLimit) begin
    one  = early <= probe_late;
    none = late >= probe_early;
  end
endfunction

// Reads are taken in the order they were sent, which is not always the order in which they
// reach m_l2_req, because a read that misses in the micro-TLB waits for its walk.
function automatic void walk_explore(longint unsigned done, int op, walk_state_t state);
  string key = $sformatf(
      "%0h %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
      done,
      op,
      state.live,
      state.start,
      state.reads,
      state.hops,
      state.behind,
      state.behind_first,
      state.behind_second,
      state.held_done,
      state.outcome_low,
      state.outcome_high
  );
  int reads = walk_read_node.size();
  int ops = walk_op_node.size();
  longint early = walk_send_early(state);
  int read = -1;
  bit probe_ok = op < ops;
  if (walk_visited.exists(key)) return;
  walk_visited[key] = 1'b1;
  for (int i = 0; i < reads; i++) begin
    if (done[i]) continue;
    if (read < 0 && state.live && walk_read_node[i] == state.start + state.reads + 1) read = i;
    if (op < ops && walk_read_late[i] <= walk_probe_early[op]) probe_ok = 1'b0;
  end
  if (done == (longint'(1) << reads) - 1 && op == ops) begin
    for (int count = state.outcome_low; count <= state.outcome_high; count++)
    walk_outcome[count] = 1'b1;
    return;
  end

  // read first, also when it left in the cycle of the next probe
  if (read >= 0 && (op == ops || early <= walk_probe_late[op])) begin
    walk_state_t next = state;
    next.reads++;
    if (state.behind == 0) next.hops++;
    else if (walk_read_node[read] == state.behind_first) begin
      next.behind--;
      next.behind_first = state.behind_second;
    end else begin
      next.live   = 1'b0;
      next.behind = 0;
    end
    if (read == reads - 1 && held_line >= 0) next.held_done = 1'b1;
    walk_explore(done | (longint'(1) << read), op, next);
  end

  // probe first, unless a read not yet taken left in its cycle or before
  if (probe_ok) begin
    walk_state_t next = state;
    int node = walk_op_node[op];
    bit ended = 1'b0;
    if (!state.live) begin
      next.live   = 1'b1;
      next.start  = node;
      next.reads  = 0;
      next.hops   = 0;
      next.behind = 0;
    end else if (state.hops >= 1 && state.start + state.reads - state.hops + 1 == node) begin
      next.hops--;
    end else if (state.hops >= 2 && state.start + state.reads - state.hops + 2 == node) begin
      next.hops -= 2;
    end else if (state.hops == 0 && state.reads == 0 && state.behind < 2) begin
      if (state.behind == 0) next.behind_first = node;
      else next.behind_second = node;
      next.behind++;
    end else begin
      ended          = 1'b1;
      next.start     = node;
      next.reads     = 0;
      next.hops      = 0;
      next.behind    = 0;
      next.held_done = 1'b0;
    end
    if (op == ops - 1) begin
      next.outcome_low  = 1;
      next.outcome_high = 1;
      if (ended) begin
        bit none, one;
        walk_pending(state, walk_probe_early[op], walk_probe_late[op], none, one);
        next.outcome_low  = none ? 1 : 2;
        next.outcome_high = one ? 2 : 1;
      end
    end
    walk_explore(done, op + 1, next);
  end
endfunction

// Fills the lowest and highest number of requests the stalled op can leave in the output
// queue, or -1 when the reads seen cannot be explained by the chase rules.
function automatic void withdraw_expected(int asid, int first, output int low, output int high);
  walk_state_t state = '{default: 0};
  int node_of[longint];
  walk_op_node.delete();
  walk_probe_early.delete();
  walk_probe_late.delete();
  walk_read_node.delete();
  walk_read_late.delete();
  walk_answer.delete();
  walk_outcome.delete();
  walk_visited.delete();
  for (int k = 0; k < SegmentNodes; k++) node_of[pa_line_of(asid, list_node[first+k])] = k;

  foreach (hop_op_cycle[i]) begin
    if (hop_op_cycle[i] < segment_cycle) continue;
    for (int k = 1; k < SegmentNodes; k++)
    if (hop_op_next[i] == list_node[first+k]) begin
      walk_op_node.push_back(k - 1);
      walk_probe_early.push_back(hop_op_cycle[i] + ProbeEarly);
      walk_probe_late.push_back(hop_op_cycle[i] + ProbeLate);
    end
  end
  foreach (vread_cycle[i]) begin
    if (vread_cycle[i] < segment_cycle) continue;
    walk_read_node.push_back(node_of.exists(vread_line[i]) ? node_of[vread_line[i]] : -1);
    walk_read_late.push_back(vread_cycle[i] - SendLate);
  end
  if (held_line >= 0) begin
    walk_read_node.push_back(node_of.exists(held_line) ? node_of[held_line] : -1);
    walk_read_late.push_back(held_cycle - SendLate);
  end
  foreach (answer_cycle[i]) begin
    int node = node_of.exists(answer_line[i]) ? node_of[answer_line[i]] : -1;
    if (answer_cycle[i] >= segment_cycle && node >= 0 && !walk_answer.exists(node))
      walk_answer[node] = answer_cycle[i];
  end

  if (walk_read_node.size() < 64) walk_explore(0, 0, state);
  low  = -1;
  high = -1;
  foreach (walk_outcome[count]) begin
    if (low < 0) low = count;
    high = count;
  end
  if (verbose || low < 0 || low != high)
    $display(
        "NOTE @%0d %s: segment at node %0d, ops %0d, reads %0d, stalled op leaves %0d to %0d",
        cycle,
        test_name,
        first,
        walk_op_node.size(),
        walk_read_node.size(),
        low,
        high
    );
  if (verbose || low < 0) begin
    foreach (walk_op_node[i])
    $display(
        "  op node %0d probe %0d to %0d", walk_op_node[i], walk_probe_early[i], walk_probe_late[i]
    );
    foreach (walk_read_node[i])
    $display("  read node %0d seen %0d", walk_read_node[i], walk_read_late[i] + SendLate);
  end
endfunction

longint unsigned old_lines[$];

task automatic watch_old_lines(int cycles);
  repeat (cycles) begin
    tick();
    if (rst_n && m_l2_req_valid && m_l2_req_ready)
      foreach (old_lines[i])
      if (longint'(m_l2_req_line) == old_lines[i])
        fail($sformatf("line 0x%0h from before the event issued after it", m_l2_req_line));
  end
endtask

task automatic context_event(bit flush, int asid, output longint withdrawn,
                             output longint tlb_stale);
  longint withdraw_before, stale_before, withdraw_after, stale_after;
  longint seen_before = withdrawals;
  counter_now(`MPF_CNT_DROP_WITHDRAW, withdraw_before);
  counter_now(`MPF_CNT_DROP_TLB_STALE, stale_before);
  old_lines.delete();
  if (m_l2_req_valid) old_lines.push_back(longint'(m_l2_req_line));
  if (flush) push_flush();
  else push_switch(asid);
  wait_retired();
  tick(10);
  if (withdrawals == seen_before) fail("m_l2_req_valid did not fall at the event");
  if (m_l2_req_valid) fail("request valid with the old queue withdrawn and nothing retired");
  l2_hold = 1'b0;
  watch_old_lines(40);
  counter_now(`MPF_CNT_DROP_WITHDRAW, withdraw_after);
  counter_now(`MPF_CNT_DROP_TLB_STALE, stale_after);
  withdrawn = withdraw_after - withdraw_before;
  tlb_stale = stale_after - stale_before;
endtask

function automatic void expect_stalled(string what, longint seen, int low, int high);
  if (low < 0) begin
    fail($sformatf("%s: value reads of the segment do not follow the chase rules", what));
    return;
  end
  if (low == high) withdraw_sure++;
  else withdraw_unsure++;
  if (seen < low || seen > high)
    fail($sformatf("%s: seen %0d, expected %0d to %0d", what, seen, low, high));
endfunction

task automatic test_withdraw();
  int rounds = 18;
  int low, high;
  int segment = 0;
  int asid = 1;
  longint withdrawn, tlb_stale, reads, timeouts;
  bit stalled, seen;
  start(1);
  configure(CtrlDirectOnly | CtrlHop, 4, 16, 4);
  list_build(1, SegmentNodes * (2 * rounds + 4), 1'b0);
  list_copy(1, 2, PoolBase);
  map_region(1, IndexBase, 64'h1000);
  map_region(1, PointerBase, 64'h10000);
  push_insn(CodeBase - 4, op_lui(12, 0));

  // prefetch and value read waiting together
  for (int i = 0; i < 16; i++) begin
    void'(pointer_step(i));
    push_idle(4);
  end
  list_steps(1, 0, SegmentSteps, 20);
  wait_retired();
  tick(60);
  if (issued[`MPF_REQ_VREAD] == 0) fail("no value read before the stall");
  l2_hold = 1'b1;
  list_steps(1, SegmentSteps, 1, 0, 1'b0);
  void'(pointer_step(16));
  wait_request(200, seen);
  if (!seen) fail("nothing waiting at m_l2_req");
  tick(60);
  context_event(1'b0, 2, withdrawn, tlb_stale);
  expect_eq("DROP_WITHDRAW with a full output queue", withdrawn, `MPF_OUTQ_DEPTH);
  segment = 1;
  asid = 2;

  // switches with a value read waiting, more than the read table holds
  configure(CtrlHopOnly, 4, 16, WithdrawHopLimit);
  for (int round = 0; round < rounds; round++) begin
    stall_value_read(asid, segment, reads, stalled);
    if (reads == 0) fail($sformatf("switch round %0d: no value read in ASID %0d", round, asid));
    if (!stalled) fail($sformatf("switch round %0d: no value read waiting", round));
    withdraw_expected(asid, segment * SegmentNodes, low, high);
    asid = 3 - asid;
    context_event(1'b0, asid, withdrawn, tlb_stale);
    expect_stalled("DROP_WITHDRAW of the stalled op", withdrawn, low, high);
    segment++;
  end

  // flushes with a value read waiting, whose chain must end
  for (int round = 0; round < rounds; round++) begin
    stall_value_read(asid, segment, reads, stalled);
    if (reads == 0) fail($sformatf("flush round %0d: no value read", round));
    if (!stalled) fail($sformatf("flush round %0d: no value read waiting", round));
    withdraw_expected(asid, segment * SegmentNodes, low, high);
    context_event(1'b1, asid, withdrawn, tlb_stale);
    expect_eq("DROP_WITHDRAW at a flush", withdrawn, 0);
    expect_stalled("DROP_TLB_STALE of the stalled op", tlb_stale, low, high);
    segment++;
  end

  // A chase left waiting on the withdrawn read would time out here. The last walk parks its
  // chase at the end of the test, so its timeout is not counted.
  tick(2 * `MPF_CHASE_TIMEOUT);
  counter_now(`MPF_CNT_DROP_TIMEOUT, timeouts);
  expect_eq("DROP_TIMEOUT after the flushes", timeouts, 0);

  // value reads still issue
  reads = issued[`MPF_REQ_VREAD];
  list_steps(asid, segment * SegmentNodes, SegmentSteps, 20);
  check_end();
  expect_ge("value reads after the last flush", issued[`MPF_REQ_VREAD] - reads, 1);
  expect_eq("DROP_ORT_FULL", counter_value[`MPF_CNT_DROP_ORT_FULL], 0);
  expect_ge("withdrawals seen at m_l2_req", withdrawals, 2 * rounds + 1);
  $display("RESULT withdraw: stalled ops with one outcome %0d, two possible outcomes %0d",
           withdraw_sure, withdraw_unsure);
endtask

// reset with a request waiting

task automatic test_reset_request();
  longint unsigned reset_lines[$];
  int reset_cycles = 0;
  longint reads;
  bit [31:0] data;
  bit err;
  bit seen;
  start(1);
  configure(CtrlDirectOnly | CtrlHop, 4, 16, 4);
  list_build(1, 64, 1'b0);
  map_region(1, IndexBase, 64'h1000);
  map_region(1, PointerBase, 64'h20000);
  push_insn(CodeBase - 4, op_lui(12, 0));
  for (int i = 0; i < 16; i++) begin
    void'(pointer_step(i));
    push_idle(4);
  end
  list_steps(1, 0, SegmentSteps, 20);
  wait_retired();
  tick(60);

  // one value read accepted and answered only after the reset
  l2_lat_min = 400;
  l2_lat_max = 400;
  reads = issued[`MPF_REQ_VREAD];
  list_steps(1, SegmentSteps, 1, 0, 1'b0);
  for (int i = 0; i < 200 && issued[`MPF_REQ_VREAD] == reads; i++) tick();
  if (issued[`MPF_REQ_VREAD] == reads) fail("no value read accepted before the reset");

  // a prefetch waiting at m_l2_req
  l2_hold = 1'b1;
  void'(pointer_step(16));
  wait_request(200, seen);
  if (!seen) fail("nothing waiting at m_l2_req before the reset");
  tick(4);
  if (!m_l2_req_valid) fail("request withdrawn before the reset");
  foreach (filter_history[i]) if (filter_history[i] >= 0) reset_lines.push_back(filter_history[i]);
  reset_lines.push_back(longint'(m_l2_req_line));
  foreach (l2_pending[i]) reset_lines.push_back(longint'(l2_pending[i].line));

  reset_request = 2;
  tick();
  while (!rst_n) begin
    reset_cycles++;
    if (m_l2_req_valid !== 1'b0 || m_tlb_req_valid !== 1'b0) fail("valid output high in reset");
    if (reset_request == 0) begin
      // queued now, seen at the first rising edge with rst_n high
      l2_hold = 1'b0;
      l2_lat_min = 20;
      l2_lat_max = 40;
      push_insn(CodeBase + 64'h800, op_ld(5, 12, 0), 2'b00, IndexBase + 64'h800, 3);
      push_insn(CodeBase + 64'h804, op_ld(6, 12, 8), 2'b00, IndexBase + 64'h808, 5);
    end
    tick();
  end
  expect_ge("cycles checked in reset", reset_cycles, 1);
  apb_read(`MPF_REG_ID, data, err);
  expect_eq("ID read in the first cycle", longint'(data), 32'h4d50_0100);
  expect_eq("PSLVERR of the first read", longint'(err), 0);

  // the old answer arrives while new traffic trains
  foreach (l2_pending[i]) l2_pending[i].due = cycle + 30;
  old_lines = reset_lines;
  configure(CtrlDirectOnly | CtrlHop);
  for (int i = 32; i < 56; i++) begin
    void'(pointer_step(i));
    push_idle(4);
  end
  watch_old_lines(300);
  check_end();
  expect_ge("answers from before the reset", l2_prereset_sent, 1);
  expect_ge("DROP_RSP_UNMATCHED", counter_value[`MPF_CNT_DROP_RSP_UNMATCHED], l2_prereset_sent);
  expect_eq("value reads after the reset", issued[`MPF_REQ_VREAD], 0);
  expect_ge("prefetches after the reset", issued[`MPF_REQ_PF_L1], 1);
  expect_eq("LOADS", counter_value[`MPF_CNT_LOADS], 2 + 24 * 2);
endtask

// trace-driven kernels

function automatic void map_trace_pages(int asid);
  // every page a load touches, and the next pages for prefetches beyond the end
  longint unsigned seen[longint unsigned];
  foreach (ret_q[i]) begin
    if (ret_q[i].kind != ItemInsn || !is_load_insn(ret_q[i].insn)) continue;
    if (seen.exists(ret_q[i].va >> 12)) continue;
    seen[ret_q[i].va>>12] = 1;
    map_region(asid, ret_q[i].va & ~64'hfff, 64'h4000);
  end
  // the memory image holds what every load read
  foreach (ret_q[i]) begin
    bit [31:0] insn = ret_q[i].insn;
    longint unsigned va = ret_q[i].va;
    if (ret_q[i].kind != ItemInsn || insn[6:0] != 7'h03) continue;
    if (insn[14:12] == 3'd3 && va[2:0] == 0) begin
      poke(asid, va, ret_q[i].value);
    end else if ((insn[14:12] == 3'd2 || insn[14:12] == 3'd6) && va[1:0] == 0) begin
      longint unsigned word = peek(asid, va);
      if (va[2]) word[63:32] = ret_q[i].value[31:0];
      else word[31:0] = ret_q[i].value[31:0];
      poke(asid, va, word);
    end
  end
endfunction

// The model also trains two link tables with an unbounded observation buffer, one of them
// keeping four observations per producer instance. They must agree after every op.
function automatic void kernel_ob_check(string kernel);
  longint ops = mpf_model_ob_check_stat(0);
  longint taken = mpf_model_ob_check_stat(1);
  longint after_op = mpf_model_ob_check_stat(2);
  longint at_end = mpf_model_ob_check_stat(3);
  longint superseded = mpf_model_ob_check_stat(4);
  if (ops < 0) begin
    fail("unbounded buffer check of the model is off");
    return;
  end
  $display(
      "MEASURE kernel %s: unbounded buffer with and without four per instance, %0d ops, %0d superseded, %0d ops applying other observations, %0d ops leaving other entries, %0d entries differing at the end",
      kernel, ops, superseded, taken, after_op, at_end);
  expect_eq("ops applying other observations with four per instance", taken, 0);
  expect_eq("ops leaving other entries with four per instance", after_op, 0);
  expect_eq("entries differing at the end with four per instance", at_end, 0);
endfunction

// share of the unlimited model's L set that a table of four consumers per producer cannot hold
function automatic void kernel_four_consumers(string kernel);
  longint l_set = mpf_model_unl_stat(0);
  longint kept = mpf_model_unl_stat(1);
  longint producers = mpf_model_unl_stat(2);
  longint links = mpf_model_unl_stat(3);
  real beyond = l_set == 0 ? 0.0 : 100.0 * real'(l_set - kept) / real'(l_set);
  $display(
      "MEASURE kernel %s: L set %0d, %0d within the best four consumers of each producer, %0d (%0.1f%%) beyond, %0d producers with more than four consumers, %0d consumer links beyond four",
      kernel, l_set, kept, l_set - kept, beyond, producers, links);
endfunction

task automatic test_kernel(string kernel);
  string path;
  int lines;
  longint training_drops;
  real coverage;
  longint l_set;
  start();
  if (!$value$plusargs("TRACE=%s", path)) path = {"build/traces/", kernel, ".trace"};
  lines = load_trace(path);
  if (lines <= 0) begin
    fail($sformatf("trace %s is missing or empty", path));
    return;
  end
  map_trace_pages(1);
  mpf_model_ob_check();
  watchdog_limit = 20000;
  check_end(1'b0);
  l_set = mpf_model_stat(StatLSet);
  coverage = l_set == 0 ? 0.0 : 100.0 * real'(counter_value[`MPF_CNT_OBS_RECOGNIZED]) / real'(l_set);
  training_drops = counter_value[`MPF_CNT_DROP_RECORD] + counter_value[`MPF_CNT_DROP_LINK_QUEUE] +
        counter_value[`MPF_CNT_DROP_OB_EXPIRE];
  $display(
      "MEASURE kernel %s: %0d instructions, %0d loads, retire stalls 0, training drops %0d, OB_SUPERSEDED %0d (model %0d), coverage %0d / %0d = %0.1f%%",
      kernel, insns_driven, user_loads_driven, training_drops,
      counter_value[`MPF_CNT_OB_SUPERSEDED], mpf_model_counter(`MPF_CNT_OB_SUPERSEDED),
      counter_value[`MPF_CNT_OBS_RECOGNIZED], l_set, coverage);
  expect_eq("training drops", training_drops, 0);
  expect_eq("OB_SUPERSEDED against the model", counter_value[`MPF_CNT_OB_SUPERSEDED],
            mpf_model_counter(`MPF_CNT_OB_SUPERSEDED));
  kernel_ob_check(kernel);
  kernel_four_consumers(kernel);
  // a kernel without linear links (dense stride) has no coverage figure and must prefetch by stride
  if (l_set == 0) expect_ge("stride prefetches", counter_value[`MPF_CNT_ISSUE_PF_L2], 1);
  else if (coverage < 85.0) fail($sformatf("coverage %0.1f%% under the 85%% target", coverage));
endtask

task automatic test_trace(string name);
  string path;
  int lines;
  start();
  if (!$value$plusargs("TRACE=%s", path)) path = {"build/traces/", name, ".trace"};
  lines = load_trace(path);
  if (lines <= 0) begin
    fail($sformatf("trace %s is missing or empty", path));
    return;
  end
  map_trace_pages(1);
  trace_chase_prepare(name);
  watchdog_limit = 20000;
  check_end(1'b0);
  $display("MEASURE trace %s: %0d instructions, %0d user loads, %0d requests", name, insns_driven,
           user_loads_driven, issued[0] + issued[1] + issued[2]);
  if (name == "rand_values") trace_accuracy(name);
  trace_chase_finish(name);
endtask

// requests per 1,000 loads and the share of prefetches that a later demand load hit
function automatic void trace_accuracy(string name);
  longint requests = issued[0] + issued[1] + issued[2];
  longint prefetches = issued[`MPF_REQ_PF_L2] + issued[`MPF_REQ_PF_L1];
  longint useful = fb_l1_sent + fb_l2_sent;
  if (user_loads_driven == 0) begin
    fail("no user loads retired");
    return;
  end
  $display(
      "MEASURE trace %s: %0.2f requests and %0.2f prefetches per 1,000 loads (%0d, %0d, %0d value reads)",
      name, 1000.0 * real'(requests) / real'(user_loads_driven),
      1000.0 * real'(prefetches) / real'(user_loads_driven), requests, prefetches,
      issued[`MPF_REQ_VREAD]);
  $display("MEASURE trace %s: %0d of %0d prefetches useful (%0.1f%%)", name, useful, prefetches,
           prefetches == 0 ? 0.0 : 100.0 * real'(useful) / real'(prefetches));
endfunction

task automatic test_smoke();
  start();
  configure(CtrlAll);
  index_setup(1, CodeBase, 100, 1024);
  index_loop(1, CodeBase, 0, 100);
  check_end();
endtask

// Every test runs from its own initial block, which keeps each generated coroutine small
// enough to compile quickly.
string test_names[$] = '{
    "smoke",
    "same_cycle_raw",
    "four_lane_chain",
    "beta_wrap",
    "page_cross",
    "noncanon_null",
    "dropped_producer",
    "one_pc_loop",
    "one_bank_loop",
    "switch_traffic",
    "reset_traffic",
    "first_cycle",
    "priv_perm",
    "backpressure",
    "switch_inflight",
    "chase_timeout",
    "list_walk",
    "list_cyclic",
    "list_null",
    "noise",
    "latency",
    "apb_regs",
    "four_loads",
    "withdraw",
    "reset_request"
};
int selected = -1;

function automatic int test_number(string name);
  foreach (test_names[i]) if (test_names[i] == name) return i;
  if (stride_test_number(name) > 0) return stride_test_number(name);
  if (name.len() > 7 && name.substr(0, 6) == "kernel_") return 100;
  if (name.len() > 6 && name.substr(0, 5) == "trace_") return 101;
  if (name.len() > 7 && name.substr(0, 6) == "timing_") return 110;
  if (chase_test_number(name) >= 0) return chase_test_number(name);
  if (ob_test_number(name) >= 0) return ob_test_number(name);
  return drop_test_number(name);
endfunction

initial begin
  wait (selected == 0);
  test_smoke();
  finish_test();
end

initial begin
  wait (selected == 1);
  test_same_cycle_raw();
  finish_test();
end

initial begin
  wait (selected == 2);
  test_four_lane_chain();
  finish_test();
end

initial begin
  wait (selected == 3);
  test_beta_wrap();
  finish_test();
end

initial begin
  wait (selected == 4);
  test_page_cross();
  finish_test();
end

initial begin
  wait (selected == 5);
  test_noncanon_null();
  finish_test();
end

initial begin
  wait (selected == 6);
  test_dropped_producer();
  finish_test();
end

initial begin
  wait (selected == 7);
  test_one_pc_loop();
  finish_test();
end

initial begin
  wait (selected == 8);
  test_one_bank_loop();
  finish_test();
end

initial begin
  wait (selected == 9);
  test_switch_traffic();
  finish_test();
end

initial begin
  wait (selected == 10);
  test_reset_traffic();
  finish_test();
end

initial begin
  wait (selected == 11);
  test_first_cycle();
  finish_test();
end

initial begin
  wait (selected == 12);
  test_priv_perm();
  finish_test();
end

initial begin
  wait (selected == 13);
  test_backpressure();
  finish_test();
end

initial begin
  wait (selected == 14);
  test_switch_inflight();
  finish_test();
end

initial begin
  wait (selected == 15);
  test_chase_timeout();
  finish_test();
end

initial begin
  wait (selected == 16);
  test_list_walk();
  finish_test();
end

initial begin
  wait (selected == 17);
  test_list_cyclic();
  finish_test();
end

initial begin
  wait (selected == 18);
  test_list_null();
  finish_test();
end

initial begin
  wait (selected == 19);
  test_noise();
  finish_test();
end

initial begin
  wait (selected == 20);
  test_latency();
  finish_test();
end

initial begin
  wait (selected == 21);
  test_apb_regs();
  finish_test();
end

initial begin
  wait (selected == 22);
  test_four_loads();
  finish_test();
end

initial begin
  wait (selected == 23);
  test_withdraw();
  finish_test();
end

initial begin
  wait (selected == 24);
  test_reset_request();
  finish_test();
end

initial begin
  wait (selected == 100);
  test_kernel(test_name.substr(7, test_name.len() - 1));
  finish_test();
end

initial begin
  wait (selected == 101);
  test_trace(test_name.substr(6, test_name.len() - 1));
  finish_test();
end
