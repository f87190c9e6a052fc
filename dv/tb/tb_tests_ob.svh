// observation buffer limits, losses at a context switch and short strides

localparam longint unsigned ObProducerPc = CodeBase + 64'h2000;
localparam longint unsigned ObWalkPc = CodeBase + 64'h2400;
localparam longint unsigned ObFreshPc = CodeBase + 64'h2804;

function automatic longint training_drops_now();
  return counter_value[`MPF_CNT_DROP_RECORD] + counter_value[`MPF_CNT_DROP_LINK_QUEUE] +
      counter_value[`MPF_CNT_DROP_OB_EXPIRE];
endfunction

// Eight consumers of each producer instance. The buffer keeps the newest four of them, which
// are the four that the next instance's op applies, so nothing is lost to training.
task automatic test_ob_supersede();
  int rounds = 12;
  int consumers = 8;
  start();
  configure(CtrlDirectOnly);
  map_region(1, IndexBase, 64'h1000);
  map_region(1, PoolBase, 64'h40000);
  push_insn(ObProducerPc - 4, op_lui(10, 0));
  for (int i = 0; i < rounds; i++) begin
    longint unsigned pointer = PoolBase + 64'h1000 * longint'(i) + 64'h40 * longint'(rnd(16));
    push_insn(ObProducerPc, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * longint'(i), pointer);
    for (int c = 0; c < consumers; c++)
    push_insn(ObProducerPc + 64'h100 + 4 * longint'(c), op_ld(20, 5, 8 * c), 2'b00,
              pointer + 8 * longint'(c), rnd64());
    push_insn(ObProducerPc + 4, op_addi(10, 10, 8));
    push_idle(6);
  end
  check_end();
  $display("MEASURE ob_supersede: OB_SUPERSEDED %0d (model %0d), DROP_OB_PURGE %0d (model %0d)",
           counter_value[`MPF_CNT_OB_SUPERSEDED], mpf_model_counter(`MPF_CNT_OB_SUPERSEDED),
           counter_value[`MPF_CNT_DROP_OB_PURGE], mpf_model_counter(`MPF_CNT_DROP_OB_PURGE));
  expect_eq("OB_SUPERSEDED against the model", counter_value[`MPF_CNT_OB_SUPERSEDED],
            mpf_model_counter(`MPF_CNT_OB_SUPERSEDED));
  expect_eq("model OB_SUPERSEDED", mpf_model_counter(`MPF_CNT_OB_SUPERSEDED),
            (consumers - 4) * rounds);
  expect_eq("training drops", training_drops_now(), 0);
  expect_eq("DROP_OB_PURGE against the model", counter_value[`MPF_CNT_DROP_OB_PURGE],
            mpf_model_counter(`MPF_CNT_DROP_OB_PURGE));
  expect_eq("OBS_RECOGNIZED against the model", counter_value[`MPF_CNT_OBS_RECOGNIZED],
            mpf_model_counter(`MPF_CNT_OBS_RECOGNIZED));
endtask

// A producer instance and four consumers retire behind a burst of self-link ops at two per
// cycle into the same bank, then the next instance, whose op waits in the queue for about 20
// cycles. The observations are written before the context switch that follows, which leaves
// them stale.
function automatic void ob_queued_instance(int steps, ref int position);
  longint unsigned pointer = PoolBase + 64'h8_0000 + 64'h100 * longint'(rnd(256));
  push_insn(ObWalkPc - 4, op_lui(10, 0));
  push_break();
  for (int i = 0; i < steps; i++) begin
    push_insn(ObWalkPc, op_ld(10, 10, 0), 2'b00, list_node[position], list_node[position+1]);
    position++;
  end
  push_insn(ObProducerPc, op_ld(5, 12, 0), 2'b00, IndexBase + 8 * longint'(rnd(256)), pointer);
  for (int c = 0; c < 4; c++)
  push_insn(ObProducerPc + 64'h100 + 8 * longint'(c), op_ld(20, 5, 8 * c), 2'b00,
            pointer + 8 * longint'(c), rnd64());
  push_insn(ObProducerPc, op_ld(5, 12, 0), 2'b00, IndexBase + 8 * longint'(rnd(256)), pointer);
  push_idle(3);
endfunction

// Losses of stale observations (one written before a switch) whose op is still queued: first
// freed by a second switch, then given way to sixteen new observations of four fresh producer
// instances in the eight cycles after the switch.
task automatic test_ob_switch_loss();
  int position = 0;
  longint expire_seen;
  longint expire_model;
  longint unsigned fresh_pointer;
  start(1);
  configure(CtrlEn);
  list_build(1, 120, 1'b0);
  for (int asid = 1; asid <= 2; asid++) begin
    map_region(asid, IndexBase, 64'h1000);
    map_region(asid, PoolBase + 64'h8_0000, 64'h2_0000);
  end
  push_insn(ObProducerPc - 4, op_lui(12, 0));
  for (int i = 0; i < 6; i++) begin
    longint unsigned pointer = PoolBase + 64'h8_0000 + 64'h100 * longint'(rnd(256));
    push_insn(ObProducerPc, op_ld(5, 12, 0), 2'b00, IndexBase + 8 * longint'(rnd(256)), pointer);
    for (int c = 0; c < 4; c++)
    push_insn(ObProducerPc + 64'h100 + 8 * longint'(c), op_ld(20, 5, 8 * c), 2'b00,
              pointer + 8 * longint'(c), rnd64());
    push_idle(8);
  end
  push_insn(ObProducerPc, op_ld(5, 12, 0), 2'b00, IndexBase + 8 * longint'(rnd(256)), PoolBase);
  push_idle(8);

  // freed by a later switch
  ob_queued_instance(44, position);
  push_switch(2);
  push_idle(1);
  push_switch(1);
  push_idle(100);
  wait_retired();
  tick(100);
  counter_now(`MPF_CNT_DROP_OB_EXPIRE, expire_seen);
  expire_model = mpf_model_counter(`MPF_CNT_DROP_OB_EXPIRE);
  $display("MEASURE ob_switch_loss: freed by a later switch, DROP_OB_EXPIRE %0d (model %0d)",
           expire_seen, expire_model);
  expect_eq("DROP_OB_EXPIRE after a second switch, against the model", expire_seen, expire_model);
  expect_eq("model DROP_OB_EXPIRE after a second switch", expire_model, 4);

  // given way to new observations
  ob_queued_instance(44, position);
  push_switch(2);
  push_insn(ObFreshPc - 4, op_lui(13, 0));
  for (int j = 0; j < 4; j++) begin
    fresh_pointer = PoolBase + 64'h8_0000 + 64'h100 * longint'(rnd(256));
    push_insn(ObFreshPc + 64'h40 * longint'(j), op_ld(6, 13, 8 * j), 2'b00,
              IndexBase + 8 * longint'(j), fresh_pointer);
    for (int c = 0; c < 4; c++)
    push_insn(ObFreshPc + 64'h200 + 64'h40 * longint'(j) + 8 * longint'(c), op_ld(21, 6, 8 * c),
              2'b00, fresh_pointer + 8 * longint'(c), rnd64());
  end
  check_end(1'b0);
  $display("MEASURE ob_switch_loss: DROP_OB_EXPIRE %0d (model %0d), DROP_LINK_QUEUE %0d",
           counter_value[`MPF_CNT_DROP_OB_EXPIRE], mpf_model_counter(`MPF_CNT_DROP_OB_EXPIRE),
           counter_value[`MPF_CNT_DROP_LINK_QUEUE]);
  expect_eq("DROP_OB_EXPIRE against the model", counter_value[`MPF_CNT_DROP_OB_EXPIRE],
            mpf_model_counter(`MPF_CNT_DROP_OB_EXPIRE));
  expect_eq("model DROP_OB_EXPIRE", mpf_model_counter(`MPF_CNT_DROP_OB_EXPIRE), 8);
  expect_eq("DROP_LINK_QUEUE", counter_value[`MPF_CNT_DROP_LINK_QUEUE], 0);
  expect_eq("OB_SUPERSEDED against the model", counter_value[`MPF_CNT_OB_SUPERSEDED],
            mpf_model_counter(`MPF_CNT_OB_SUPERSEDED));
endtask

// Two self-link walks whose PCs share a link entry with different tags. Each op that misses
// its tag carries its own self-observation, which is lost whether the op clears the
// hysteresis bit or allocates the entry.
task automatic test_self_obs_tag_miss();
  longint unsigned first_pc = ObWalkPc;
  longint unsigned second_pc = ObWalkPc + 64'h800;
  longint unsigned first[$];
  longint unsigned second[$];
  int a = 0;
  int b = 0;
  start();
  configure(CtrlEn);
  list_build(1, 80, 1'b0, PoolBase);
  first = list_node;
  list_build(1, 80, 1'b0, PoolBase + 64'h4_0000);
  second = list_node;
  push_insn(first_pc - 4, op_lui(10, 0));
  push_insn(second_pc - 4, op_lui(11, 0));
  for (int i = 0; i < 20; i++) begin
    push_insn(first_pc, op_ld(10, 10, 0), 2'b00, first[a], first[a+1]);
    a++;
    push_idle(8);
  end
  for (int i = 0; i < 20; i++) begin
    push_insn(first_pc, op_ld(10, 10, 0), 2'b00, first[a], first[a+1]);
    a++;
    push_idle(8);
    push_insn(second_pc, op_ld(11, 11, 0), 2'b00, second[b], second[b+1]);
    b++;
    push_idle(8);
  end
  for (int i = 0; i < 12; i++) begin
    push_insn(second_pc, op_ld(11, 11, 0), 2'b00, second[b], second[b+1]);
    b++;
    push_idle(8);
  end
  for (int i = 0; i < 6; i++) begin
    push_insn(first_pc, op_ld(10, 10, 0), 2'b00, first[a], first[a+1]);
    a++;
    push_idle(8);
  end
  check_end();
  $display(
      "MEASURE self_obs_tag_miss: DROP_OB_PURGE %0d (model %0d), LINKS_ALLOCATED %0d (model %0d)",
      counter_value[`MPF_CNT_DROP_OB_PURGE], mpf_model_counter(`MPF_CNT_DROP_OB_PURGE),
      counter_value[`MPF_CNT_LINKS_ALLOCATED], mpf_model_counter(`MPF_CNT_LINKS_ALLOCATED));
  expect_eq("DROP_OB_PURGE against the model", counter_value[`MPF_CNT_DROP_OB_PURGE],
            mpf_model_counter(`MPF_CNT_DROP_OB_PURGE));
  expect_ge("model DROP_OB_PURGE", mpf_model_counter(`MPF_CNT_DROP_OB_PURGE), 20);
  expect_eq("LINKS_ALLOCATED against the model", counter_value[`MPF_CNT_LINKS_ALLOCATED],
            mpf_model_counter(`MPF_CNT_LINKS_ALLOCATED));
endtask

// Strides of +8, -8 and +24 bytes over many lines. Each PC prefetches every new line its
// addresses enter once, D lines ahead in its direction, under its own pf_id, or the
// candidate is dropped with a count.
longint unsigned short_lines[int][$];

always @(posedge clk)
  if (rst_n && m_l2_req_valid && m_l2_req_ready && m_l2_req_type == `MPF_REQ_PF_L2 &&
      !m_l2_req_pf_id[11]) begin
    longint vpn;
    int flags;
    longint unsigned va;
    if (mpf_env_reverse(cur_asid, longint'(m_l2_req_line[49:6]), vpn, flags) != 0) begin
      va = sext48({vpn[35:0], m_l2_req_line[5:0], 6'h0});
      short_lines[int'(m_l2_req_pf_id)].push_back(va >> 6);
    end
  end

task automatic test_stride_short();
  int d = 4;
  int records = 240;
  longint strides[3] = '{8, -8, 24};
  stride_load_t loads[3];
  longint wanted = 0;
  longint prefetched = 0;
  start();
  configure(CtrlEn | CtrlStride, d);
  short_lines.delete();
  for (int k = 0; k < 3; k++) begin
    loads[k].pc = StrideCode + 64'(4 * k);
    loads[k].stride = strides[k];
    loads[k].base = StrideData + 64'(k) * 64'h0010_0000 + 64'h0008_0000;
    loads[k].records = records;
    map_region(1, loads[k].base - 64'h2_0000, 64'h4_0000);
  end
  for (int r = 0; r < records; r++)
    for (int k = 0; k < 3; k++)
      push_insn(loads[k].pc, op_ld(5, 10, 0), 2'b00, stride_va(loads[k], r), rnd64());
  check_end();
  for (int k = 0; k < 3; k++) begin
    longint unsigned want[$];
    longint unsigned got[$];
    int pf_id = int'(loads[k].pc[7:2]) << 2;
    int index = -1;
    int next = 0;
    for (int r = 4; r < records; r++) begin
      longint unsigned target = stride_hand_target(stride_va(loads[k], r), loads[k].stride, d);
      if (r == 4 || target >> 6 != (target - 64'(loads[k].stride)) >> 6)
        want.push_back(target >> 6);
    end
    for (int i = 0; i < mpf_model_pc_count(); i++)
    if (mpf_model_pc_stat(i, PcStatPc) == longint'(loads[k].pc)) index = i;
    if (!short_lines.exists(pf_id)) short_lines[pf_id] = {};
    $display("MEASURE stride_short: stride %0d, %0d new lines by hand, %0d prefetched, model %0d",
             loads[k].stride, want.size(), short_lines[pf_id].size(),
             index < 0 ? -1 : mpf_model_pc_stat(index, PcStatExpected));
    expect_eq($sformatf("stride %0d model candidates against the new lines", loads[k].stride),
              index < 0 ? -1 : mpf_model_pc_stat(index, PcStatExpected), want.size());
    got = short_lines[pf_id];
    // issued lines in order, each a new line of the hand count, none twice
    foreach (got[i]) begin
      while (next < want.size() && want[next] != got[i]) next++;
      if (next == want.size()) begin
        fail($sformatf(
             "stride %0d prefetch %0d: line 0x%0h is no new line %0d lines ahead",
             loads[k].stride,
             i,
             got[i],
             d
             ));
        break;
      end
      next++;
    end
    wanted += want.size();
    prefetched += got.size();
  end
  expect_eq("stride prefetches issued or dropped against the new lines",
            prefetched + candidate_drops(), wanted);
endtask

// prefetches to the L1 by virtual line, for tests that check which ops predict
int l1_prefetch_lines[longint];

always @(posedge clk)
  if (rst_n && m_l2_req_valid && m_l2_req_ready && m_l2_req_type == `MPF_REQ_PF_L1) begin
    longint vpn;
    int flags;
    if (mpf_env_reverse(cur_asid, longint'(m_l2_req_line[49:6]), vpn, flags) != 0)
      l1_prefetch_lines[longint'(sext48({vpn[35:0], m_l2_req_line[5:0], 6'h0})>>6)]++;
  end

import "DPI-C" function longint mpf_model_slot(
  input longint producer_pc,
  input longint consumer_pc,
  input int alpha_index,
  input int which
);

// A link of alpha 1 and beta 16 trained to Q = 3, then one producer value far outside the
// 48-bit range of beta_i. The consumer's rs1 also carries a chain of an older load, so that a
// chain-select flip would pair its later observations with that load instead.

localparam longint unsigned BetaProducerPc = CodeBase + 64'h3000;
localparam longint unsigned BetaConsumerPc = CodeBase + 64'h3104;
localparam longint unsigned BetaGarbage = 64'hf1bb_cdcb_a182_093d;
localparam int BetaTrain = 20;
localparam int BetaInstances = 30;
localparam int BetaGap = 12;

task automatic test_beta_out_of_range();
  longint q_seen[$];
  longint unsigned values[$];
  int want_q[4] = '{3, 2, 1, 2};
  int want_usable[4] = '{1, 0, 1, 1};
  int recognized = 0;
  start();
  configure(CtrlDirectOnly);
  l1_prefetch_lines.delete();
  map_region(1, IndexBase, 64'h1000);
  map_region(1, PoolBase, longint'(BetaInstances) * 4096 + 4096);
  push_insn(BetaProducerPc - 12, op_lui(10, 0));
  push_insn(BetaProducerPc - 8, op_lui(13, 0));
  push_insn(BetaProducerPc - 4, op_ld(9, 13, 0), 2'b00, IndexBase + 64'h800, 0);
  push_idle(BetaGap);
  for (int i = 0; i < BetaInstances; i++) begin
    longint unsigned value = PoolBase + 64'h1000 * longint'(i);
    values.push_back(value);
    push_insn(BetaProducerPc, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * longint'(i),
              i == BetaTrain ? BetaGarbage : value);
    push_insn(BetaProducerPc + 4, op_add(5, 5, 9));
    push_idle(BetaGap - 1);
    if (i >= BetaTrain && i <= BetaTrain + 3) begin
      wait_retired();
      q_seen.push_back(mpf_model_slot(BetaProducerPc, BetaConsumerPc, 0, 0));
      if (mpf_model_slot(BetaProducerPc, BetaConsumerPc, 0, 1) != want_usable[i-BetaTrain])
        fail($sformatf(
             "model beta of alpha 1 after op %0d: usable %0d, expected %0d",
             i,
             mpf_model_slot(
                 BetaProducerPc, BetaConsumerPc, 0, 1
             ),
             want_usable[i-BetaTrain]
             ));
    end
    push_insn(BetaConsumerPc, op_ld(6, 5, 16), 2'b00, value + 16, rnd64());
    push_idle(BetaGap - 1);
  end
  check_end();

  // the op of instance i applies the consumer of instance i - 1
  $display("MEASURE beta_out_of_range: model Q of alpha 1 from op %0d: %0d %0d %0d %0d, flips %0d",
           BetaTrain, q_seen[0], q_seen[1], q_seen[2], q_seen[3], mpf_model_stat(StatFlips));
  foreach (want_q[k])
    expect_eq($sformatf("model Q after op %0d", BetaTrain + k), q_seen[k], want_q[k]);
  expect_eq("model beta of alpha 1 at the end", mpf_model_slot(BetaProducerPc, BetaConsumerPc, 0, 2
            ), 16);
  expect_eq("model chain-select flips", mpf_model_stat(StatFlips), 0);

  // ops 5 to 20 and from 24 on see Q of 2 or more and a matching observation
  for (int i = 5; i < BetaInstances; i++) if (i <= BetaTrain || i >= BetaTrain + 4) recognized++;
  expect_eq("OBS_RECOGNIZED against hand count", counter_value[`MPF_CNT_OBS_RECOGNIZED],
            recognized);
  for (int i = 0; i < BetaInstances; i++) begin
    longint line = longint'((values[i] + 16) >> 6);
    bit want = i >= 5 && i < BetaTrain || i >= BetaTrain + 4;
    if (l1_prefetch_lines.exists(line) != want)
      fail($sformatf("op %0d: prefetch to the L1 of its consumer %s", i, want ? "missing" : "issued"
           ));
  end
endtask

// An op applies the observations of the instance its entry last saw, whatever newer ones of
// the producer wait. Each newer instance is the third user load of its group, so its record
// is dropped while the dependence table still tracks it.

localparam longint unsigned StampProducerPc = CodeBase + 64'h3400;
localparam longint unsigned StampConsumerPc = CodeBase + 64'h3504;
localparam longint unsigned StampFillerPc = CodeBase + 64'h3608;
localparam int StampTrain = 8;

task automatic stamp_select_part(longint unsigned pc, int newer, bit self_observation, int part);
  longint recognized_before, purge_before, recognized_after, purge_after;
  longint model_recognized, model_purge;
  longint unsigned base = PoolBase + 64'h10_0000 * longint'(part);
  longint unsigned index = IndexBase + 64'h1000 * longint'(part);
  longint unsigned first_value = base;
  map_region(1, index, 64'h1000);
  map_region(1, base, longint'(StampTrain + newer + 2) * 4096 + 4096);
  push_insn(pc - 4, op_lui(6, 0));
  push_idle(BetaGap);
  for (int i = 0; i <= StampTrain + newer; i++) begin
    longint unsigned value = base + 64'h1000 * longint'(i);
    bit dropped = i > StampTrain;
    if (dropped) begin
      push_insn(StampFillerPc, op_ld(20, 13, 0), 2'b00, index + 64'h800, rnd64());
      push_insn(StampFillerPc + 4, op_ld(21, 13, 8), 2'b00, index + 64'h808, rnd64());
    end
    push_insn(pc, op_ld(5, 6, 0), 2'b00,
              self_observation && dropped ? first_value : index + 8 * longint'(i), value);
    push_idle(BetaGap - 1);
    push_insn(pc + 64'h104, op_ld(7, 5, 16), 2'b00, value + 16, rnd64());
    push_idle(BetaGap - 1);
    if (i == StampTrain) begin
      first_value = value;
      if (self_observation) push_insn(pc + 8, op_addi(6, 5, 0));
    end
  end
  wait_retired();
  tick(BetaGap);
  counter_now(`MPF_CNT_OBS_RECOGNIZED, recognized_before);
  counter_now(`MPF_CNT_DROP_OB_PURGE, purge_before);
  model_recognized = mpf_model_counter(`MPF_CNT_OBS_RECOGNIZED);
  model_purge = mpf_model_counter(`MPF_CNT_DROP_OB_PURGE);

  // the producer alone: its entry's last stamp is that of instance StampTrain
  push_insn(pc, op_ld(5, 6, 0), 2'b00, self_observation ? first_value : index + 64'h400,
            base + 64'h1000 * longint'(StampTrain + newer + 1));
  push_idle(BetaGap);
  wait_retired();
  tick(BetaGap);
  counter_now(`MPF_CNT_OBS_RECOGNIZED, recognized_after);
  counter_now(`MPF_CNT_DROP_OB_PURGE, purge_after);
  model_recognized = mpf_model_counter(`MPF_CNT_OBS_RECOGNIZED) - model_recognized;
  model_purge = mpf_model_counter(`MPF_CNT_DROP_OB_PURGE) - model_purge;
  $display(
      "MEASURE ob_stamp_select: %0d newer instances%s, OBS_RECOGNIZED +%0d (model +%0d), DROP_OB_PURGE +%0d (model +%0d)",
      newer, self_observation ? " and a self-observation" : "",
      recognized_after - recognized_before, model_recognized, purge_after - purge_before,
      model_purge);
  expect_eq($sformatf("model OBS_RECOGNIZED step, %0d newer", newer), model_recognized, 1);
  expect_eq($sformatf("model DROP_OB_PURGE step, %0d newer", newer), model_purge, newer);
  expect_eq($sformatf("OBS_RECOGNIZED step, %0d newer", newer),
            recognized_after - recognized_before, model_recognized);
  expect_eq($sformatf("DROP_OB_PURGE step, %0d newer", newer), purge_after - purge_before,
            model_purge);
endtask

task automatic test_ob_stamp_select();
  start();
  configure(CtrlDirectOnly);
  pack_loads = 4;
  push_insn(StampFillerPc - 4, op_lui(13, 0));
  stamp_select_part(StampProducerPc, 4, 1'b0, 0);
  stamp_select_part(StampProducerPc + 64'h40, 3, 1'b1, 1);
  check_end();
  pack_loads = 2;
endtask

string ob_test_names[$] = '{
    "ob_supersede",
    "ob_switch_loss",
    "self_obs_tag_miss",
    "stride_short",
    "beta_out_of_range",
    "ob_stamp_select"
};

function automatic int ob_test_number(string name);
  foreach (ob_test_names[i]) if (ob_test_names[i] == name) return 600 + i;
  return -1;
endfunction

initial begin
  wait (selected == 600);
  test_ob_supersede();
  finish_test();
end

initial begin
  wait (selected == 601);
  test_ob_switch_loss();
  finish_test();
end

initial begin
  wait (selected == 602);
  test_self_obs_tag_miss();
  finish_test();
end

initial begin
  wait (selected == 603);
  test_stride_short();
  finish_test();
end

initial begin
  wait (selected == 604);
  test_beta_out_of_range();
  finish_test();
end

initial begin
  wait (selected == 605);
  test_ob_stamp_select();
  finish_test();
end
