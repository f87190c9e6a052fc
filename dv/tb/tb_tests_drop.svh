// drop, counter and request-path tests

localparam int CtrlRunaheadOnly = CtrlEn | CtrlRunahead;
localparam int ThreshNoDisable = 32'h00a0_4000;
localparam int ThreshSteady = 32'h00ff_0000;
localparam longint unsigned AliasStride = 64'h10_0000;

// One consumer instruction serves every producer, each link with its own beta, which keeps the
// load pcs within the 16-entry stride training cache.
localparam longint unsigned ConsumerPc = CodeBase + 64'h800;

// link prefetches seen at m_l2_req, by link index
longint link_issues[512];

always @(posedge clk)
  if (rst_n && m_l2_req_valid && m_l2_req_ready && m_l2_req_pf_id[11])
    link_issues[m_l2_req_pf_id[10:2]]++;

function automatic int pc_link_index(longint unsigned pc);
  bit [15:0] hash = pc[17:2] ^ pc[33:18] ^ {pc[1], 1'b0, pc[47:34]};
  return int'(hash[8:0]);
endfunction

// producer pcs 0x44 apart, so consecutive producers alternate between the link banks
function automatic longint unsigned producer_pc(int j);
  return CodeBase + 64'h44 * longint'(j);
endfunction

// 0 to n - 1 in random order, so that addresses built from it have no stride
function automatic void shuffled(int n, ref int order[$]);
  order.delete();
  for (int i = 0; i < n; i++) order.push_back(i);
  order.shuffle();
endfunction

function automatic longint counters_except(int skip[]);
  longint total = candidate_drops();
  foreach (skip[i]) total -= counter_value[skip[i]];
  return total;
endfunction

// Pointer link with the consumer at pointer + 16. The consumer waits gap cycles behind its
// producer, so that its demand load comes after the prefetch.
function automatic void pointer_iteration(longint unsigned pc, longint unsigned slot_va,
                                          longint unsigned pointer, int gap, bit consumer = 1'b1);
  push_insn(pc, op_ld(5, 10, 0), 2'b00, slot_va, pointer);
  push_idle(gap);
  if (consumer) begin
    push_insn(pc + 4, op_addi(6, 5, 16));
    push_insn(pc + 8, op_ld(7, 6, 0), 2'b00, pointer + 16, rnd64());
  end
  push_insn(pc + 12, op_addi(10, 10, 8));
endfunction

// prefetch to the L1 through the whole block, then the same link with CTRL.L1_EN clear

task automatic test_drop_pf_l1();
  int count = 48;
  longint l1_expected, l1_issued;
  start();
  configure(CtrlDirectOnly);
  map_region(1, IndexBase, 64'h1000);
  map_region(1, PoolBase, 64'h40000);
  push_insn(CodeBase - 4, op_lui(10, 0));
  for (int i = 0; i < count; i++) begin
    pointer_iteration(CodeBase, IndexBase + 8 * i,
                      PoolBase + 64'h800 * longint'(i) + 64'h40 * longint'(rnd(8)), 30);
    push_idle(4);
  end
  wait_retired();
  tick(100);
  l1_expected = mpf_model_stat(StatExpected + 2);
  l1_issued   = issued[`MPF_REQ_PF_L1];
  expect_eq("prefetches to the L1 against the model", l1_issued, l1_expected);
  expect_ge("prefetches to the L1", l1_issued, count - 8);
  expect_eq("prefetches to the L2 with L1_EN set", issued[`MPF_REQ_PF_L2], 0);
  expect_eq("L1 feedback for every prefetched line", fb_l1_sent, l1_issued);

  configure(CtrlEn | CtrlDirect);
  for (int i = count; i < 2 * count; i++) begin
    pointer_iteration(CodeBase, IndexBase + 8 * i,
                      PoolBase + 64'h800 * longint'(i) + 64'h40 * longint'(rnd(8)), 30);
    push_idle(4);
  end
  check_end();
  expect_eq("prefetches to the L1 with L1_EN clear", issued[`MPF_REQ_PF_L1], l1_issued);
  expect_eq("prefetches to the L2 against the model", issued[`MPF_REQ_PF_L2], mpf_model_stat(
            StatExpected + 2) - l1_expected);
  expect_ge("prefetches to the L2", issued[`MPF_REQ_PF_L2], count);
  expect_eq("ISSUE_PF_L1", counter_value[`MPF_CNT_ISSUE_PF_L1], l1_issued);
  expect_eq("USEFUL_L1 against the prefetched lines", counter_value[`MPF_CNT_USEFUL_L1], l1_issued);
  expect_eq("USEFUL_L2 against the prefetched lines", counter_value[`MPF_CNT_USEFUL_L2],
            issued[`MPF_REQ_PF_L2]);
endtask

// direct candidates into every kind of bad page, with translation off and the block disabled

task automatic test_drop_addr();
  int count = 160;
  int kinds[8] = '{default: 0};
  int order[$];
  longint unsigned bad = TargetBase;
  start();
  shuffled(count + 40, order);
  configure(CtrlDirectOnly);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  map_region(1, IndexBase, 64'h2000);
  map_region(1, PoolBase, 64'h80000);
  // pages 0 to 3 fault, 4 to 7 unmapped, 8 to 11 lack U, 12 to 15 lack C, 16 to 19 lack R
  for (int page = 0; page < 20; page++) begin
    int flags = page < 4 ? PageFault : page < 12 ? PageR | PageC : page < 16 ? PageR | PageU : PageU | PageC;
    if (page < 4 || page >= 8)
      mpf_env_map(1, longint'((bad >> 12) + page), page_ppn(1, longint'((bad >> 12) + page)),
                  flags);
  end
  push_insn(CodeBase - 4, op_lui(10, 0));
  for (int i = 0; i < count; i++) begin
    int kind = i < 12 ? 0 : int'(rnd(8));
    longint unsigned pointer;
    case (kind)
      1: pointer = bad + 64'h1000 * longint'(rnd(4)) + 64'h40 * longint'(rnd(64));
      2: pointer = bad + 64'h4000 + 64'h1000 * longint'(rnd(4)) + 64'h40 * longint'(rnd(64));
      3: pointer = bad + 64'h8000 + 64'h1000 * longint'(rnd(12)) + 64'h40 * longint'(rnd(64));
      4: pointer = 64'h40 * longint'(rnd(60));
      5: pointer = 64'h8000_0000_0000_0000 + 64'h1000 * longint'(rnd(4096));
      6: pointer = 64'h0000_8000_0000_0000 + 64'h1000 * longint'(rnd(4096));
      default: pointer = PoolBase + 64'h400 * longint'(order[i]) + 64'h40 * longint'(rnd(8));
    endcase
    kinds[kind]++;
    // the consumer follows good pointers only, as behind a check, so the link stays trained
    pointer_iteration(CodeBase, IndexBase + 8 * longint'(rnd(1024)), pointer, 8,
                      kind == 0 || kind == 7);
    push_idle(6);
  end

  // translation off, then the block disabled, each change after the traffic has settled
  push_idle(60);
  push_xlat(1'b0);
  for (int i = count; i < count + 20; i++) begin
    pointer_iteration(CodeBase, IndexBase + 8 * longint'(rnd(1024)),
                      PoolBase + 64'h400 * longint'(order[i]), 8);
    push_idle(6);
  end
  push_idle(60);
  push_xlat(1'b1);
  wait_retired();
  tick(60);
  configure(CtrlDirect | CtrlL1);
  for (int i = count + 20; i < count + 40; i++) begin
    pointer_iteration(CodeBase, IndexBase + 8 * longint'(rnd(1024)),
                      PoolBase + 64'h400 * longint'(order[i]), 8);
    push_idle(6);
  end
  check_end();
  if (drop_fates_checked == 0) fail("address and page outcomes were not compared with the model");
  expect_ge("DROP_FAULT", counter_value[`MPF_CNT_DROP_FAULT], kinds[1] + kinds[2] - 4);
  expect_ge("DROP_PERM", counter_value[`MPF_CNT_DROP_PERM], kinds[3] - 4);
  expect_ge("DROP_NULL", counter_value[`MPF_CNT_DROP_NULL], kinds[4] - 4);
  expect_ge("DROP_NONCANON", counter_value[`MPF_CNT_DROP_NONCANON], kinds[5] + kinds[6] - 4);
  expect_ge("DROP_XLAT_OFF", counter_value[`MPF_CNT_DROP_XLAT_OFF], 16);
  expect_ge("DROP_DISABLED", counter_value[`MPF_CNT_DROP_DISABLED], 16);
  expect_ge("walks", walks_seen, 8);
endtask

// Requests waiting in the output queue and at its input when s_ctx_xlat_en falls, with the L2
// not ready until the withdrawal is due. Each must be withdrawn in time and counted.

task automatic test_drop_xlat_wait();
  int count = 24;
  int waiting;
  longint fell = -1;
  longint change;
  start();
  configure(CtrlDirectOnly);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  map_region(1, IndexBase, 64'h1000);
  map_region(1, PoolBase, 64'h40000);
  push_insn(CodeBase - 4, op_lui(10, 0));
  for (int i = 0; i < count; i++) begin
    pointer_iteration(CodeBase, IndexBase + 8 * i, PoolBase + 64'h800 * longint'(i), 8);
    push_idle(4);
  end
  wait_retired();
  tick(60);
  if (issued[`MPF_REQ_PF_L1] == 0) fail("the link did not prefetch before the stall");

  // four producer instances with the L2 not ready fill the output queue and its input
  l2_hold = 1'b1;
  for (int i = count; i < count + 4; i++)
    pointer_iteration(CodeBase, IndexBase + 8 * i, PoolBase + 64'h800 * longint'(i), 0, 1'b0);
  wait_retired();
  tick(20);
  if (!m_l2_req_valid) fail("nothing waiting at m_l2_req");
  waiting = issued[`MPF_REQ_PF_L1];
  push_xlat(1'b0);
  tick();
  change = xlat_change_cycle;
  for (int i = 0; i < 16; i++) begin
    tick();
    if (fell < 0 && !m_l2_req_valid) fell = cycle - change;
    if (cycle > change + XlatOffTransfers + 1) l2_hold = 1'b0;
  end
  expect_eq("requests issued with translation disabled", issued[`MPF_REQ_PF_L1], waiting);
  $display(
      "MEASURE drop_xlat_wait: m_l2_req_valid low %0d cycles after s_ctx_xlat_en fell (bound %0d)",
      fell, XlatOffTransfers + 1);
  if (fell < 0) fail("m_l2_req_valid stayed high with translation disabled");
  else expect_le("cycles to withdraw with translation disabled", fell, XlatOffTransfers + 1);

  // translation back on, and the link prefetches again
  push_idle(20);
  push_xlat(1'b1);
  for (int i = count + 4; i < count + 12; i++) begin
    pointer_iteration(CodeBase, IndexBase + 8 * i, PoolBase + 64'h800 * longint'(i), 8);
    push_idle(4);
  end
  check_end();
  expect_ge("prefetches after translation returned", issued[`MPF_REQ_PF_L1] - waiting, 4);
endtask

// Every op of the burst forms exactly two direct candidates, in distinct lines, so the
// candidates missing equal the counted drops plus two per lost op. Two candidates per cycle
// also overflow the direct candidate buffer.
task automatic test_drop_link_queue();
  int producers = 8;
  int rounds = 24;
  int burst = 40;
  int order[$];
  start();
  shuffled((rounds + burst) * producers, order);
  configure(CtrlDirectOnly);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  map_region(1, IndexBase, 64'h1_0000);
  map_region(1, TargetBase, 64'h20_0000);
  for (int r = 10; r <= 11; r++) push_insn(CodeBase - 64'h40 + 4 * r, op_lui(r, 0));
  // producer j: 8 bytes apart in code, so every op goes to bank 0, own index array
  for (int i = 0; i < rounds; i++) begin
    for (int j = 0; j < producers; j++) begin
      longint unsigned pc = CodeBase + 64'h40 * longint'(j);
      longint unsigned va = IndexBase + 64'h1000 * longint'(j) + 8 * longint'(rnd(512));
      longint unsigned index = longint'(order[i*producers+j] * 8);
      push_insn(pc, op_ld(5, 12, 0), 2'b00, va, index);
      push_insn(pc + 4, op_slli(6, 5, 3));
      push_insn(pc + 8, op_add(6, 6, 11));
      push_insn(pc + 12, op_ld(7, 6, 0), 2'b00, TargetBase + (index << 3), rnd64());
      push_insn(pc + 16, op_ld(8, 6, 1024), 2'b00, TargetBase + (index << 3) + 1024, rnd64());
      push_idle(3);
    end
  end
  wait_retired();
  tick(100);

  // two producer ops per cycle into one bank
  mpf_model_op_window();
  for (int i = rounds; i < rounds + burst; i++)
    for (int j = 0; j < producers; j++) begin
      longint unsigned va = IndexBase + 64'h1000 * longint'(j) + 8 * longint'(rnd(512));
      push_insn(CodeBase + 64'h40 * longint'(j), op_ld(5, 12, 0), 2'b00, va,
                longint'(order[i*producers+j] * 8));
    end
  check_end(1'b0);
  expect_eq("expected candidates per burst op (fewest)", mpf_model_stat(StatOpCandMin), 2);
  expect_eq("expected candidates per burst op (most)", mpf_model_stat(StatOpCandMax), 2);
  expect_ge("DROP_LINK_QUEUE", counter_value[`MPF_CNT_DROP_LINK_QUEUE], 1);
  expect_ge("DROP_QUEUE_DIRECT", counter_value[`MPF_CNT_DROP_QUEUE_DIRECT], 1);
  expect_eq("missing candidates against drops and lost ops", model_missing(),
            candidate_drops() + 2 * counter_value[`MPF_CNT_DROP_LINK_QUEUE]);
endtask

// Eight strided producers over both banks, each with two consumers, then a burst of producer
// ops at two per cycle. Four direct candidates a cycle starve the stride queue. The accuracy
// thresholds are set so that the K and D limits never move, and the model expects every
// stride candidate but the first of each producer.
task automatic test_drop_queue_stride();
  int producers = 8;
  int rounds = 24;
  int burst = 40;
  int order[$];
  start();
  configure(CtrlNoChase);
  apb_write_ok(`MPF_REG_THRESH, ThreshSteady);
  shuffled((rounds + burst) * producers, order);
  map_region(1, TargetBase, 64'h20_0000);
  for (int j = 0; j < producers; j++)
    map_region(1, IndexBase + 64'h10_0000 * longint'(j), 64'h2000);
  push_insn(ConsumerPc - 8, op_lui(11, 0));
  push_insn(ConsumerPc - 4, op_lui(12, 0));
  for (int i = 0; i < rounds + burst; i++)
    for (int j = 0; j < producers; j++) begin
      longint unsigned index = longint'(order[i*producers+j] * 8);
      push_insn(producer_pc(j), op_ld(5, 12, 0), 2'b00,
                IndexBase + 64'h10_0000 * longint'(j) + 8 * longint'(i), index);
      if (i < rounds) begin
        push_insn(ConsumerPc, op_slli(6, 5, 3));
        push_insn(ConsumerPc + 4, op_add(6, 6, 11));
        push_insn(ConsumerPc + 8, op_ld(7, 6, 0), 2'b00, TargetBase + (index << 3), rnd64());
        push_insn(ConsumerPc + 12, op_ld(8, 6, 1024), 2'b00, TargetBase + (index << 3) + 1024,
                  rnd64());
        push_idle(3);
      end
    end
  check_end(1'b0);
  expect_ge("model stride candidates", mpf_model_stat(StatExpected + 3), producers);
  expect_ge("DROP_QUEUE_STRIDE", counter_value[`MPF_CNT_DROP_QUEUE_STRIDE], 1);
  expect_eq("DROP_LINK_QUEUE", counter_value[`MPF_CNT_DROP_LINK_QUEUE], 0);
  // only the first stride candidate of each producer, which has no line before it, is allowed
  expect_le("allowed-only candidates", mpf_model_stat(StatOptional), producers);
  expect_ge("counted drops against the missing candidates", candidate_drops(), model_missing());
  expect_le("counted drops against the missing and allowed candidates", candidate_drops(),
            model_missing() + mpf_model_stat(StatOptional));
endtask

// Five producer instances with eighteen consumers in all, four of each but two of the last,
// overflow the 16-entry observation buffer before the next round's ops apply them.
task automatic test_drop_ob_expire();
  int rounds = 12;
  int producers = 5;
  int consumers = 4;
  start();
  configure(CtrlDirectOnly);
  map_region(1, IndexBase, 64'h1000);
  map_region(1, PoolBase, 64'h40000);
  push_insn(CodeBase - 4, op_lui(10, 0));
  for (int i = 0; i < rounds; i++) begin
    for (int j = 0; j < producers; j++) begin
      longint unsigned pointer = PoolBase + 64'h1000 * longint'(rnd(64));
      push_insn(CodeBase + 64'h40 * longint'(j), op_ld(5, 10, 8 * j), 2'b00,
                IndexBase + 64'h100 * longint'(j) + 8 * longint'(rnd(32)), pointer);
      for (int c = 0; c < (j == producers - 1 ? 2 : consumers); c++)
      push_insn(CodeBase + 64'h400 + 64'h40 * longint'(j) + 4 * longint'(c), op_ld(20, 5, 8 * c),
                2'b00, pointer + 8 * longint'(c), rnd64());
    end
    push_insn(CodeBase + 4, op_addi(10, 10, 8));
    push_idle(6);
  end
  check_end(1'b0);
  expect_eq("DROP_LINK_QUEUE", counter_value[`MPF_CNT_DROP_LINK_QUEUE], 0);
  expect_eq("DROP_OB_EXPIRE against the model", counter_value[`MPF_CNT_DROP_OB_EXPIRE],
            mpf_model_counter(`MPF_CNT_DROP_OB_EXPIRE));
  expect_eq("DROP_OB_PURGE against the model", counter_value[`MPF_CNT_DROP_OB_PURGE],
            mpf_model_counter(`MPF_CNT_DROP_OB_PURGE));
  expect_eq("OB_SUPERSEDED against the model", counter_value[`MPF_CNT_OB_SUPERSEDED],
            mpf_model_counter(`MPF_CNT_OB_SUPERSEDED));
  expect_eq("OBS_RECOGNIZED against the model", counter_value[`MPF_CNT_OBS_RECOGNIZED],
            mpf_model_counter(`MPF_CNT_OBS_RECOGNIZED));
  expect_eq("LINKS_ALLOCATED against the model", counter_value[`MPF_CNT_LINKS_ALLOCATED],
            mpf_model_counter(`MPF_CNT_LINKS_ALLOCATED));
  expect_ge("model DROP_OB_EXPIRE", mpf_model_counter(`MPF_CNT_DROP_OB_EXPIRE), 2 * (rounds - 1));
endtask

// Four producers in one bank, each read by four consumers at unrelated addresses. The
// sixteen observations fill the buffer, and the next four producer ops apply four each in
// consecutive cycles, sixteen flips into one bank's queue of eight. The consumers' base
// registers carry one chain only, so a lost flip changes no observation and training still
// equals the model.
task automatic test_drop_flip();
  int producers = 4;
  int rounds = 40;
  start();
  configure(CtrlNoChase);
  map_region(1, IndexBase, 64'h1_0000);
  map_region(1, PoolBase, 64'h10_0000);
  push_insn(CodeBase - 4, op_lui(12, 0));
  for (int i = 0; i < rounds; i++) begin
    for (int j = 0; j < producers; j++)
    push_insn(CodeBase + 64'h100 * longint'(j), op_ld(5 + j, 12, 0), 2'b00,
              IndexBase + 8 * longint'(rnd(64'h2000)), PoolBase + 8 * longint'(rnd(64'h2_0000)));
    for (int j = 0; j < producers; j++)
    for (int c = 0; c < 4; c++)
    push_insn(CodeBase + 64'h100 * longint'(j) + 8 * longint'(c + 1), op_ld(20, 5 + j, 0), 2'b00,
              PoolBase + 8 * longint'(rnd(64'h2_0000)), rnd64());
    push_idle(4);
  end
  check_end();
  $display("MEASURE drop_flip: %0d of %0d chain-select flips lost",
           counter_value[`MPF_CNT_DROP_FLIP], mpf_model_stat(StatFlips));
  expect_ge("DROP_FLIP", counter_value[`MPF_CNT_DROP_FLIP], 1);
  expect_le("DROP_FLIP against the model's flips", counter_value[`MPF_CNT_DROP_FLIP],
            mpf_model_stat(StatFlips));
  expect_eq("DROP_LINK_QUEUE", counter_value[`MPF_CNT_DROP_LINK_QUEUE], 0);
endtask

// stride-confident index producers run ahead while the L2 answers slowly


function automatic void consumer_step(longint unsigned target);
  push_insn(ConsumerPc, op_slli(6, 5, 3));
  push_insn(ConsumerPc + 4, op_add(6, 6, 11));
  push_insn(ConsumerPc + 8, op_ld(7, 6, 0), 2'b00, target, rnd64());
endfunction

function automatic void runahead_setup(int producers, int count, longint unsigned stride);
  for (int j = 0; j < producers; j++) begin
    map_region(1, IndexBase + 64'h10_0000 * longint'(j), longint'(count) * stride + 64'h1000);
    map_region(1, TargetBase + 64'h10_0000 * longint'(j), longint'(count) * 64 + 64'h1000);
    for (int i = 0; i < count; i++)
    poke(1, IndexBase + 64'h10_0000 * longint'(j) + stride * longint'(i), longint'(i) * 8);
  end
  push_insn(CodeBase - 8, op_lui(11, 0));
  push_insn(CodeBase - 4, op_lui(12, 0));
endfunction

function automatic void runahead_round(int producers, int i, longint unsigned stride,
                                       bit consumers);
  for (int j = 0; j < producers; j++) begin
    longint unsigned pc = producer_pc(j);
    longint unsigned va = IndexBase + 64'h10_0000 * longint'(j) + stride * longint'(i);
    longint unsigned index = peek(1, va);
    longint unsigned target = TargetBase + 64'h10_0000 * longint'(j) + (index << 3);
    push_insn(pc, op_ld(5, 12, 0), 2'b00, va, index);
    if (consumers) consumer_step(target);
  end
endfunction

task automatic test_drop_chase_full();
  int count = 160;
  start();
  configure(CtrlEn | CtrlDirect | CtrlRunahead | CtrlL1, 4, 1);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  runahead_setup(1, count, 8);
  for (int i = 0; i < 24; i++) begin
    runahead_round(1, i, 8, 1'b1);
    push_idle(8);
  end
  wait_retired();
  tick(100);
  // answers take 200 cycles, within CHASE_TIMEOUT, and a run-ahead entry is taken every cycle
  l2_lat_min = 200;
  l2_lat_max = 200;
  for (int i = 24; i < count; i++) runahead_round(1, i, 8, 1'b1);
  check_end(1'b0);
  expect_ge("DROP_CHASE_FULL", counter_value[`MPF_CNT_DROP_CHASE_FULL], 1);
  expect_eq("RUNAHEAD and DROP_CHASE_FULL against the model's run-ahead ops",
            counter_value[`MPF_CNT_RUNAHEAD] + counter_value[`MPF_CNT_DROP_CHASE_FULL],
            mpf_model_counter(`MPF_CNT_RUNAHEAD));
  expect_eq("DROP_TIMEOUT", counter_value[`MPF_CNT_DROP_TIMEOUT], 0);
endtask

// Twelve producers over both banks, run ahead with K held at 1 and slow answers, so that the
// op of every instance finds its own run-ahead read still waiting.
task automatic test_drop_chase_evt();
  int producers = 12;
  int count = 96;
  start();
  configure(CtrlDirectOnly, 4, 1);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  runahead_setup(producers, count, 8);
  for (int i = 0; i < 16; i++) begin
    runahead_round(producers, i, 8, 1'b1);
    push_idle(4);
  end
  wait_retired();
  tick(100);
  configure(CtrlEn | CtrlDirect | CtrlRunahead | CtrlL1, 4, 1);
  l2_lat_min = 36;
  l2_lat_max = 40;
  for (int i = 16; i < count; i++) runahead_round(producers, i, 8, 1'b0);
  check_end(1'b0);
  $display("MEASURE drop_chase_evt: %0d chase events lost, %0d run-ahead entries",
           counter_value[`MPF_CNT_DROP_CHASE_EVT], counter_value[`MPF_CNT_RUNAHEAD]);
  expect_ge("DROP_CHASE_EVT", counter_value[`MPF_CNT_DROP_CHASE_EVT], 1);
endtask

// Producers read one physical array through their own virtual aliases, so their value reads
// differ in virtual line and reach mpf_req with one physical line. Every run-ahead entry then
// ends in exactly one way: a consumer prefetch issued or dropped, a value read dropped, a
// value-buffer notice or a timeout.
function automatic void alias_setup(int producers, int count);
  longint unsigned bytes = longint'(count) * 64 + 64'h1000;
  map_region(1, IndexBase, bytes);
  for (int j = 1; j < producers; j++)
  for (longint unsigned offset = 0; offset < bytes; offset += 64'h1000)
  mpf_env_map(1, longint'((IndexBase + AliasStride * longint'(j) + offset) >> 12), page_ppn(
              1, longint'((IndexBase + offset) >> 12)), PageUser);
  for (int j = 0; j < producers; j++)
  map_region(1, TargetBase + 64'h10_0000 * longint'(j), longint'(count) * 64 + 64'h1000);
  for (int i = 0; i < count; i++) poke(1, IndexBase + 64 * longint'(i), longint'(i) * 8);
  push_insn(CodeBase - 8, op_lui(11, 0));
  push_insn(CodeBase - 4, op_lui(12, 0));
endfunction

function automatic void alias_round(int producers, int i, bit consumers);
  for (int j = 0; j < producers; j++) begin
    longint unsigned pc = producer_pc(j);
    longint unsigned va = IndexBase + AliasStride * longint'(j) + 64 * longint'(i);
    longint unsigned index = longint'(i) * 8;
    push_insn(pc, op_ld(5, 12, 0), 2'b00, va, index);
    if (consumers) consumer_step(TargetBase + 64'h10_0000 * longint'(j) + (index << 3));
  end
endfunction

function automatic void check_runahead_ends(string what);
  int skip[] = '{`MPF_CNT_DROP_DISABLED, `MPF_CNT_DROP_QUEUE_STRIDE};
  longint chase_issued = 0;
  foreach (link_issues[i]) chase_issued += link_issues[i];
  expect_eq({what, ": RUNAHEAD against the ends of its entries"}, counter_value[`MPF_CNT_RUNAHEAD],
            chase_issued + counters_except(skip
            ) + counter_value[`MPF_CNT_DROP_VBUF_FULL] + counter_value[`MPF_CNT_DROP_TIMEOUT] +
                counter_value[`MPF_CNT_DROP_L2_ERR]);
endfunction

task automatic test_drop_ort_wait();
  int count = 64;
  longint first, second;
  start();
  configure(CtrlRunaheadOnly, 4, 1);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  alias_setup(2, count);
  for (int i = 0; i < count - 2; i++) begin
    alias_round(2, i, 1'b1);
    push_idle(6);
  end
  check_end(1'b0);
  first  = link_issues[pc_link_index(producer_pc(0))];
  second = link_issues[pc_link_index(producer_pc(1))];
  $display("MEASURE drop_ort_wait: %0d value reads, %0d and %0d chase prefetches",
           issued[`MPF_REQ_VREAD], first, second);
  expect_ge("chase prefetches of the first alias", first, count - 12);
  expect_ge("chase prefetches of the second alias", second, count - 12);
  expect_le("value reads against the lines read", issued[`MPF_REQ_VREAD], count);
  expect_eq("DROP_FILTER", counter_value[`MPF_CNT_DROP_FILTER], 0);
  expect_eq("DROP_VBUF_FULL", counter_value[`MPF_CNT_DROP_VBUF_FULL], 0);
  check_runahead_ends("drop_ort_wait");
endtask

// Five producers, so that every answered line has five words to deliver. Six lines are held at
// the L2 and then answered in six cycles, while the value buffer keeps four.
task automatic test_drop_vbuf_full();
  int producers = 5;
  int count = 40;
  start();
  configure(CtrlRunaheadOnly, 4, 1);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  alias_setup(producers, count);
  for (int i = 0; i < 16; i++) begin
    alias_round(producers, i, 1'b1);
    push_idle(8);
  end
  wait_retired();
  tick(100);
  l2_lat_min = 1000;
  l2_lat_max = 1000;
  for (int i = 16; i < 22; i++) alias_round(producers, i, 1'b0);
  wait_retired();
  tick(40);
  expect_ge("value reads held at the L2", l2_outstanding(), 5);
  foreach (l2_pending[i]) l2_pending[i].due = cycle;
  l2_lat_min = 20;
  l2_lat_max = 40;
  check_end(1'b0);
  $display("MEASURE drop_vbuf_full: %0d value-buffer notices, %0d run-ahead entries",
           counter_value[`MPF_CNT_DROP_VBUF_FULL], counter_value[`MPF_CNT_RUNAHEAD]);
  expect_ge("DROP_VBUF_FULL", counter_value[`MPF_CNT_DROP_VBUF_FULL], 1);
  check_runahead_ends("drop_vbuf_full");
endtask

// One run-ahead producer, each entry with its own line: the L2 answers with errors, its request
// channel stalls while words return, and answers are held past CHASE_TIMEOUT and beyond the
// read table. Every entry still ends in exactly one counted way.
task automatic test_drop_cand_queue();
  int count = 120;
  int i = 0;
  start();
  configure(CtrlRunaheadOnly, 4, 1);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  alias_setup(1, count);
  for (; i < 16; i++) begin
    alias_round(1, i, 1'b1);
    push_idle(6);
  end
  wait_retired();
  tick(60);

  // errors
  l2_err_pct = 30;
  for (; i < 40; i++) begin
    alias_round(1, i, 1'b1);
    push_idle(6);
  end
  wait_retired();
  tick(100);
  l2_err_pct = 0;

  // request channel stalled while answers return
  for (; i < 56; i++) begin
    alias_round(1, i, 1'b1);
    push_idle(2);
  end
  while (ret_q.size() > 40) tick();
  l2_hold = 1'b1;
  wait_retired();
  tick(120);
  l2_hold = 1'b0;
  tick(100);

  // answers held past the timeout, more reads than the table holds
  l2_lat_min = 400;
  l2_lat_max = 400;
  for (; i < 80; i++) begin
    alias_round(1, i, 1'b1);
    push_idle(2);
  end
  wait_retired();
  tick(20);
  l2_lat_min = 20;
  l2_lat_max = 40;
  for (; i < count - 2; i++) begin
    alias_round(1, i, 1'b1);
    push_idle(6);
  end
  check_end(1'b0);
  expect_eq("DROP_L2_ERR against the error answers", counter_value[`MPF_CNT_DROP_L2_ERR],
            l2_errors_sent);
  expect_ge("DROP_L2_ERR", counter_value[`MPF_CNT_DROP_L2_ERR], 1);
  expect_ge("DROP_QUEUE_CHASE", counter_value[`MPF_CNT_DROP_QUEUE_CHASE], 1);
  expect_ge("DROP_TIMEOUT", counter_value[`MPF_CNT_DROP_TIMEOUT], 1);
  expect_ge("DROP_ORT_FULL", counter_value[`MPF_CNT_DROP_ORT_FULL], 1);
  check_runahead_ends("drop_cand_queue");
endtask

// A misaligned word load (lw at byte 6) run ahead: every value read crosses its 8-byte word.
task automatic test_drop_cross();
  int count = 80;
  start();
  configure(CtrlRunaheadOnly, 4, 1);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  map_region(1, IndexBase, longint'(count) * 64 + 64'h1000);
  map_region(1, TargetBase, longint'(count) * 64 + 64'h1000);
  push_insn(CodeBase - 8, op_lui(11, 0));
  push_insn(CodeBase - 4, op_lui(12, 0));
  for (int i = 0; i < count; i++) begin
    push_insn(CodeBase, op_lw(5, 12, 6), 2'b00, IndexBase + 64 * longint'(i) + 6, longint'(i) * 8);
    consumer_step(TargetBase + 64 * longint'(i));
    push_idle(6);
  end
  check_end(1'b0);
  expect_ge("RUNAHEAD", counter_value[`MPF_CNT_RUNAHEAD], count / 2);
  expect_eq("DROP_CROSS against the run-ahead entries", counter_value[`MPF_CNT_DROP_CROSS],
            counter_value[`MPF_CNT_RUNAHEAD]);
  expect_eq("value reads issued", issued[`MPF_REQ_VREAD], 0);
endtask

// Context switches between two ASIDs of one layout, each right behind producer ops, so their
// candidates are in flight. With direct candidates only, every one of them that does not
// issue must be counted.
task automatic test_drop_stale();
  int rounds = 24;
  int order[$];
  start(1);
  configure(CtrlDirectOnly);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  shuffled(rounds * 8 + 40, order);
  for (int asid = 1; asid <= 2; asid++) begin
    map_region(asid, IndexBase, 64'h2000);
    map_region(asid, PoolBase, 64'h80000);
  end
  push_insn(CodeBase - 4, op_lui(10, 0));
  for (int i = 0; i < 40; i++) begin
    pointer_iteration(CodeBase, IndexBase + 8 * longint'(rnd(1024)),
                      PoolBase + 64'h400 * longint'(order[i]), 8);
    push_idle(4);
  end
  for (int round = 0; round < rounds; round++) begin
    push_switch(2 - round % 2);
    push_insn(CodeBase - 4, op_lui(10, 0));
    for (int i = 0; i < 8; i++)
    pointer_iteration(CodeBase, IndexBase + 8 * longint'(rnd(1024)),
                      PoolBase + 64'h400 * longint'(order[40+round*8+i]), 0, i < 6);
  end
  check_end(1'b0);
  expect_eq("allowed-only candidates", mpf_model_stat(StatOptional), 0);
  expect_ge("DROP_STALE and DROP_WITHDRAW",
            counter_value[`MPF_CNT_DROP_STALE] + counter_value[`MPF_CNT_DROP_WITHDRAW], 1);
  expect_eq("missing candidates against counted drops", model_missing(), candidate_drops());
endtask

// A four-node cyclic list walked by its producer, slowly enough that the chase stays ahead. Each
// hop chase reads the four nodes once and ends on the cycle, and the producer's next op starts
// the next one.
task automatic test_drop_chase_cycle();
  start();
  configure(CtrlHopOnly);
  list_build(1, 4, 1'b1);
  list_walk(1, 120, 100);
  check_end(1'b0);
  $display("MEASURE drop_chase_cycle: %0d chases ended on a cycle, %0d hop reads",
           counter_value[`MPF_CNT_CHASE_CYCLE], counter_value[`MPF_CNT_HOPS]);
  expect_ge("CHASE_CYCLE", counter_value[`MPF_CNT_CHASE_CYCLE], 4);
  expect_eq("HOPS against four reads per chase", counter_value[`MPF_CNT_HOPS],
            4 * counter_value[`MPF_CNT_CHASE_CYCLE]);
  expect_eq("CHASE_OFFWALK", counter_value[`MPF_CNT_CHASE_OFFWALK], 0);
  expect_eq("CHASE_LIFETIME", counter_value[`MPF_CNT_CHASE_LIFETIME], 0);
endtask

// The producer walks 20 nodes of a long list, one node every 150 cycles so that the chase stays
// ahead, then jumps 40 nodes ahead, six times. At every jump its chase is parked ahead on the
// old walk, so exactly one chase ends off the walk.
task automatic test_drop_chase_offwalk();
  int jumps = 6;
  start();
  configure(CtrlHopOnly);
  list_build(1, 60 * (jumps + 1) + 20, 1'b0);
  for (int segment = 0; segment <= jumps; segment++) list_steps(1, 60 * segment, 20, 150);
  check_end(1'b0);
  expect_eq("CHASE_OFFWALK against the jumps", counter_value[`MPF_CNT_CHASE_OFFWALK], jumps);
  // every node line is new, so each hop read is issued or dropped with a count
  expect_eq("HOPS against the value reads", counter_value[`MPF_CNT_HOPS],
            issued[`MPF_REQ_VREAD] + candidate_drops());
  expect_eq("CHASE_CYCLE", counter_value[`MPF_CNT_CHASE_CYCLE], 0);
endtask

// A 70-node walk at one node every 52 cycles. The first chase stays ahead and ends after its
// 64th read, well inside 4,096 cycles. Its restarts meet lines it has read and end at the
// filter or run to the end of the walk.
task automatic test_drop_chase_lifetime();
  start();
  configure(CtrlHopOnly);
  list_build(1, 100, 1'b0);
  list_walk(1, 70, 50);
  check_end(1'b0);
  expect_eq("CHASE_LIFETIME", counter_value[`MPF_CNT_CHASE_LIFETIME], 1);
  expect_ge("HOPS", counter_value[`MPF_CNT_HOPS], 64);
  expect_eq("CHASE_OFFWALK", counter_value[`MPF_CNT_CHASE_OFFWALK], 0);
  expect_eq("CHASE_CYCLE", counter_value[`MPF_CNT_CHASE_CYCLE], 0);
endtask

// From reset, both records of five cycles in a row miss on new PCs in distinct sets, and the
// same PCs then retire eight more rounds at a stride of two lines. Every record trains its
// entry, so the fifth record of each PC is its first confident one and each later one
// prefetches a new line.
task automatic test_drop_stride_train();
  int pcs = 10;
  int rounds = 9;
  longint hand = longint'(pcs * (rounds - 4));
  start();
  configure(CtrlEn | CtrlStride, 4);
  map_region(1, IndexBase, 64'h1_0000);
  for (int r = 0; r < rounds; r++)
  for (int i = 0; i < pcs; i++)
  push_insn(CodeBase + 64'h100 + 4 * longint'(i), op_ld(5, 12, 0), 2'b00,
            IndexBase + 64'h1000 * longint'(i) + 128 * longint'(r), rnd64());
  check_end();
  expect_eq("model stride candidates against the hand count", mpf_model_stat(StatExpected + 3),
            hand);
  expect_eq("stride prefetches issued or dropped", issued[`MPF_REQ_PF_L2] + candidate_drops(),
            hand);
  expect_eq("OB_SUPERSEDED against the model", counter_value[`MPF_CNT_OB_SUPERSEDED],
            mpf_model_counter(`MPF_CNT_OB_SUPERSEDED));
endtask

// A list walked at two self-link ops per cycle fills a bank queue, and each round ends with 16
// context switches in consecutive cycles, the count at which a 4-bit generation would wrap. The
// ops queued before a burst drain after it, and none of their candidates may issue in the
// context the burst ends in.
task automatic test_switch_burst();
  int rounds = 6;
  int steps = 48;
  int pos = 0;
  start(1);
  configure(CtrlDirectOnly);
  apb_write_ok(`MPF_REG_THRESH, ThreshNoDisable);
  list_build(1, rounds * steps + 1, 1'b0);
  map_region(2, PoolBase, longint'(rounds * steps + 1) * 256 + 4096);
  foreach (list_node[i]) poke(2, list_node[i], peek(1, list_node[i]));
  for (int round = 0; round < rounds; round++) begin
    push_insn(CodeBase + 64'h3fc, op_lui(10, 0));
    for (int i = 0; i < steps; i++) begin
      push_insn(CodeBase + 64'h400, op_ld(10, 10, 0), 2'b00, list_node[pos], list_node[pos+1]);
      pos++;
    end
    for (int k = 0; k < 16; k++) begin
      push_switch(k < 15 ? 3 : 2 - round % 2);
      push_idle(1);
    end
  end
  check_end(1'b0);
  expect_ge("context events", ctx_events, rounds * 16);
  expect_ge("DROP_LINK_QUEUE, a bank queue full before a burst",
            counter_value[`MPF_CNT_DROP_LINK_QUEUE], 1);
  expect_ge("DROP_STALE", counter_value[`MPF_CNT_DROP_STALE], 1);
endtask

string drop_test_names[$] = '{
    "drop_pf_l1",
    "drop_addr",
    "drop_xlat_wait",
    "drop_link_queue",
    "drop_ob_expire",
    "drop_flip",
    "drop_chase_full",
    "drop_chase_evt",
    "drop_ort_wait",
    "drop_vbuf_full",
    "drop_stride_train",
    "drop_cand_queue",
    "drop_cross",
    "drop_stale",
    "drop_chase_cycle",
    "drop_chase_offwalk",
    "drop_chase_lifetime",
    "drop_queue_stride",
    "switch_burst"
};

function automatic int drop_test_number(string name);
  foreach (drop_test_names[i]) if (drop_test_names[i] == name) return 200 + i;
  return -1;
endfunction

initial begin
  wait (selected == 200);
  test_drop_pf_l1();
  finish_test();
end

initial begin
  wait (selected == 201);
  test_drop_addr();
  finish_test();
end

initial begin
  wait (selected == 202);
  test_drop_xlat_wait();
  finish_test();
end

initial begin
  wait (selected == 203);
  test_drop_link_queue();
  finish_test();
end

initial begin
  wait (selected == 204);
  test_drop_ob_expire();
  finish_test();
end

initial begin
  wait (selected == 205);
  test_drop_flip();
  finish_test();
end

initial begin
  wait (selected == 206);
  test_drop_chase_full();
  finish_test();
end

initial begin
  wait (selected == 207);
  test_drop_chase_evt();
  finish_test();
end

initial begin
  wait (selected == 208);
  test_drop_ort_wait();
  finish_test();
end

initial begin
  wait (selected == 209);
  test_drop_vbuf_full();
  finish_test();
end

initial begin
  wait (selected == 210);
  test_drop_stride_train();
  finish_test();
end

initial begin
  wait (selected == 211);
  test_drop_cand_queue();
  finish_test();
end

initial begin
  wait (selected == 212);
  test_drop_cross();
  finish_test();
end

initial begin
  wait (selected == 213);
  test_drop_stale();
  finish_test();
end

initial begin
  wait (selected == 214);
  test_drop_chase_cycle();
  finish_test();
end

initial begin
  wait (selected == 215);
  test_drop_chase_offwalk();
  finish_test();
end

initial begin
  wait (selected == 216);
  test_drop_chase_lifetime();
  finish_test();
end

initial begin
  wait (selected == 217);
  test_drop_queue_stride();
  finish_test();
end

initial begin
  wait (selected == 218);
  test_switch_burst();
  finish_test();
end
