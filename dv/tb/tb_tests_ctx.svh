// context switch, accuracy monitor and reset tests

localparam int SwitchAsidA = 2378;
localparam int SwitchAsidB = 42146;
localparam longint unsigned SwitchStride = 64'h3000;
localparam int SwitchRounds = 16;
localparam int SwitchWatch = 60;
localparam longint HeldLatency = 1_000_000;
localparam int SwitchHeld = 15;
localparam int ResetHeld = 8;
localparam longint unsigned ResetPage = 64'h0000_0100_9301_e000;

// one stride load per round, each target on a new page mapped in both ASIDs
function automatic void switch_stride_setup(longint unsigned base, int records);
  map_region(SwitchAsidA, base, longint'(records + 8) * SwitchStride);
  map_region(SwitchAsidB, base, longint'(records + 8) * SwitchStride);
endfunction

function automatic void switch_record(longint unsigned pc, longint unsigned base, int index);
  longint unsigned va = base + longint'(index) * SwitchStride;
  push_insn(pc, op_ld(5, 10, 0), 2'b00, va, 64'h0);
  push_break();
endfunction

// counts old-context requests and walks seen after the switch while nothing retires
int old_after_switch = 0;
int old_at_switch = 0;
int walks_after_switch = 0;

task automatic watch_after_switch(int cycles);
  repeat (cycles) begin
    tick();
    if (rst_n && m_l2_req_valid && cycle > switch_cycle && old_context_line(m_l2_req_line))
      old_after_switch++;
    if (rst_n && m_tlb_req_valid && cycle > switch_cycle) walks_after_switch++;
  end
endtask

task automatic wait_switch_seen(longint last_switch);
  for (int i = 0; i < 100 && switch_cycle == last_switch; i++) tick();
  if (switch_cycle == last_switch) fail("switch not driven");
  if (m_l2_req_valid && m_l2_req_ready && old_context_line(m_l2_req_line)) old_at_switch++;
endtask

// The switch follows the walk answer of a confident record by 1 to 8 cycles, so the
// translated prefetch meets it on every cycle of its way into the output queue.
task automatic test_switch_head();
  longint unsigned pc = 64'h5200;
  longint unsigned base = 64'h0000_0300_2201_e000 - 8 * SwitchStride;
  longint answers, last_switch;
  int asid = SwitchAsidA;
  int missed = 0;
  start(SwitchAsidA);
  configure(CtrlEn | CtrlStride);
  tlb_lat_min = 7;
  tlb_lat_max = 7;
  switch_stride_setup(base, SwitchRounds + 4);
  for (int i = 0; i < 4; i++) begin
    switch_record(pc, base, i);
    push_idle(30);
  end
  wait_retired();
  tick(40);
  for (int round = 0; round < SwitchRounds; round++) begin
    answers = tlb_answers;
    switch_record(pc, base, 4 + round);
    for (int i = 0; i < 200 && tlb_answers == answers; i++) tick();
    if (tlb_answers == answers) begin
      missed++;
      continue;
    end
    tick(round % 8);
    asid = asid == SwitchAsidA ? SwitchAsidB : SwitchAsidA;
    last_switch = switch_cycle;
    push_switch(asid);
    wait_switch_seen(last_switch);
    watch_after_switch(SwitchWatch);
  end
  check_end(1'b0);
  expect_eq("rounds without a walk answer", missed, 0);
  expect_eq("requests of the old context presented after the switch cycle", old_after_switch, 0);
  expect_ge("context switches", ctx_events, SwitchRounds);
  $display("RESULT switch_head: %0d old-context heads transferred in the switch cycle",
           old_at_switch);
endtask

// The switch follows a confident record by 1 to 16 cycles while its candidate waits for a
// walk, and nothing retires in the new context before the next record.
task automatic test_switch_walk();
  longint unsigned pc = 64'h9200;
  longint unsigned base = 64'h0000_0300_2201_e000 - 8 * SwitchStride;
  longint last_switch;
  int asid = SwitchAsidA;
  start(SwitchAsidA);
  configure(CtrlEn | CtrlStride);
  tlb_lat_min = 7;
  tlb_lat_max = 7;
  switch_stride_setup(base, SwitchRounds + 4);
  for (int i = 0; i < 4; i++) begin
    switch_record(pc, base, i);
    push_idle(30);
  end
  wait_retired();
  tick(40);
  for (int round = 0; round < SwitchRounds; round++) begin
    asid = asid == SwitchAsidA ? SwitchAsidB : SwitchAsidA;
    last_switch = switch_cycle;
    switch_record(pc, base, 4 + round);
    push_idle(round);
    push_switch(asid);
    wait_switch_seen(last_switch);
    watch_after_switch(SwitchWatch);
  end
  check_end(1'b0);
  expect_eq("walks presented after the switch with nothing retired", walks_after_switch, 0);
  expect_eq("requests of the old context presented after the switch cycle", old_after_switch, 0);
  expect_ge("walks", walks_seen, 1);
endtask

// run-ahead loop: the producer steps one line per instance, so every op reads a new line
localparam longint unsigned RunaheadPc = CodeBase + 64'h1000;
localparam int RunaheadSpan = 4096;
localparam int CtrlRunaheadLinks = CtrlEn | CtrlDirect | CtrlRunahead | CtrlL1;

function automatic void line_runahead_setup(int asid, int count);
  map_region(asid, IndexBase, longint'(count + 32) * 64 + 4096);
  map_region(asid, TargetBase, longint'(RunaheadSpan) * 8 + 4096);
  for (int i = 0; i < count + 32; i++) poke(asid, IndexBase + 64 * i, longint'(rnd(RunaheadSpan)));
  push_insn(RunaheadPc - 8, op_lui(10, 0));
  push_insn(RunaheadPc - 4, op_lui(11, 0));
endfunction

function automatic void runahead_step(int asid, int i);
  index_iteration(asid, RunaheadPc, IndexBase + 64 * longint'(i), TargetBase, 3);
endfunction

function automatic int held_reads();
  int held = 0;
  foreach (l2_pending[i])
  if (!l2_pending[i].bogus && l2_pending[i].due > cycle + HeldLatency / 2) held++;
  return held;
endfunction

// Trains the loop with answers returned, then holds the answers of new value reads until
// the given number is held and stops the L2 from taking more.
task automatic hold_value_reads(int asid, inout int next, input int target);
  for (int i = 0; i < 40; i++) runahead_step(asid, next++);
  wait_retired();
  tick(60);
  l2_lat_min = int'(HeldLatency);
  l2_lat_max = int'(HeldLatency);
  for (int i = 0; i < 120 && held_reads() < target; i++) begin
    runahead_step(asid, next++);
    while (ret_q.size() > 0 && held_reads() < target) tick();
  end
  if (held_reads() >= target) l2_hold = 1'b1;
  for (int i = 0; i < 80 && l2_outstanding() > held_reads(); i++) tick();
  l2_lat_min = 20;
  l2_lat_max = 40;
endtask

task automatic release_held(longint due);
  foreach (l2_pending[i]) if (l2_pending[i].due > cycle + HeldLatency / 2) l2_pending[i].due = due;
endtask

// Value reads accepted before a switch are answered from the cycle after it, one a cycle.
task automatic test_switch_answers();
  int next = 0;
  int held;
  longint unmatched_before;
  longint answers, first_answer;
  longint last_switch;
  start(1);
  configure(CtrlRunaheadLinks);
  line_runahead_setup(1, 200);
  hold_value_reads(1, next, SwitchHeld);
  held = held_reads();
  expect_eq("value reads held at the switch", held, SwitchHeld);
  expect_eq("answers outstanding besides the held ones", l2_outstanding() - held, 0);
  counter_now(`MPF_CNT_DROP_RSP_UNMATCHED, unmatched_before);

  last_switch = switch_cycle;
  push_switch(2);
  wait_switch_seen(last_switch);
  release_held(cycle + 1);
  answers = l2_answers;
  first_answer = -1;
  repeat (2 * SwitchHeld) begin
    tick();
    if (first_answer < 0 && l2_answers != answers) first_answer = cycle;
    // no new read is taken while the old queue is withdrawn, so only the held answers come
    if (cycle == switch_cycle + 3) l2_hold = 1'b0;
  end
  expect_eq("first held answer, cycles after the switch", first_answer - switch_cycle, 1);
  check_end(1'b0);
  expect_eq("DROP_RSP_UNMATCHED of the held answers",
            counter_value[`MPF_CNT_DROP_RSP_UNMATCHED] - unmatched_before, held);
endtask

// producers with four consumers each, every link useless
localparam longint unsigned ManyPc = CodeBase + 64'h2000;
localparam int ManyRounds = 40;
localparam int ManyPages = 256;
localparam int ManyLastRounds = 5;
// a candidate checked before its link was disabled can still wait for its walk
localparam int ManyCheckCycles = 128;
localparam int ThreshOneLink = 32'h00a0_4001;

longint many_link_issues[int];
longint many_link_last[int];
int many_page = 0;

function automatic void many_links_instance(int producer);
  longint unsigned pc = ManyPc + 64 * longint'(producer);
  longint unsigned value = PoolBase + 4096 * longint'(many_page);
  many_page = (many_page + 1) % ManyPages;
  push_insn(pc, op_ld(5, 10, 0), 2'b00, IndexBase + 8 * longint'(producer), value);
  push_insn(pc + 4, op_ld(0, 5, 0), 2'b00, value, rnd64());
  push_break();
  push_idle(1);
  push_insn(pc + 8, op_ld(0, 5, 128), 2'b00, value + 128, rnd64());
  push_insn(pc + 12, op_ld(0, 5, 256), 2'b00, value + 256, rnd64());
  push_break();
  push_idle(1);
  push_insn(pc + 16, op_ld(0, 5, 384), 2'b00, value + 384, rnd64());
  push_break();
  push_idle(1);
endfunction

task automatic watch_link_issues();
  if (rst_n && m_l2_req_valid && m_l2_req_ready && m_l2_req_pf_id[11]) begin
    int pf_id = int'(m_l2_req_pf_id);
    many_link_issues[pf_id] = many_link_issues.exists(pf_id) ? many_link_issues[pf_id] + 1 : 1;
    many_link_last[pf_id]   = cycle;
    if (mpf_acc_disabled_within(
            pf_id, cycle - ManyCheckCycles, cycle - ManyCheckCycles
        ) != 0 && mpf_acc_disabled_within(
            pf_id, cycle, cycle
        ) != 0)
      fail($sformatf("link 0x%03h issued while the model has it disabled", pf_id));
  end
endtask

// Runs the rounds and checks every link against the monitor of the model: a link it
// disables issues nothing from ManyCheckCycles after that, and the others issue to the end.
task automatic many_links_phase(int producers, output int links, output int stopped,
                                output longint disabled_drops);
  longint last_rounds = -1;
  longint end_cycle;
  int model_disabled = 0;
  many_link_issues.delete();
  many_link_last.delete();
  configure(CtrlDirectOnly);
  apb_write_ok(`MPF_REG_THRESH, ThreshOneLink);
  apb_write_ok(`MPF_REG_REENABLE, 32'h000f_ffff);
  push_insn(ManyPc - 4, op_lui(10, 0));
  for (int round = 0; round < ManyRounds; round++) begin
    for (int p = 0; p < producers; p++) repeat (3) many_links_instance(p);
    while (ret_q.size() > 0) begin
      tick();
      watch_link_issues();
    end
    if (round == ManyRounds - ManyLastRounds - 1) last_rounds = cycle;
  end
  repeat (100) begin
    tick();
    watch_link_issues();
  end
  end_cycle = cycle;
  links = 0;
  stopped = 0;
  foreach (many_link_issues[pf_id]) begin
    bit off = mpf_acc_disabled_within(pf_id, end_cycle, end_cycle) != 0;
    links++;
    if (many_link_last[pf_id] < last_rounds) stopped++;
    if (off) model_disabled++;
    if (!off && many_link_last[pf_id] < last_rounds)
      fail($sformatf("link 0x%03h stopped issuing but the model keeps it enabled", pf_id));
  end
  counter_now(`MPF_CNT_DROP_DISABLED, disabled_drops);
  $display(
      "RESULT acc_many_links: %0d producers, %0d links issued, %0d stopped, %0d disabled by the model, DROP_DISABLED %0d",
      producers, links, stopped, model_disabled, disabled_drops);
endtask

task automatic test_acc_many_links();
  int links, stopped;
  longint drops;
  start(1);
  fb_enable = 1'b0;
  map_region(1, PoolBase, 4096 * ManyPages);

  many_links_phase(32, links, stopped, drops);
  expect_eq("links issued with 32 producers", links, 128);
  expect_ge("links disabled with 128 links", stopped, 64);
  expect_ge("DROP_DISABLED with 128 links", drops, 1);
  check_end(1'b0);

  reset_request = 3;
  tick(6);
  many_links_phase(8, links, stopped, drops);
  expect_eq("links issued with 8 producers", links, 32);
  expect_eq("links disabled with 32 links", stopped, 32);
  expect_ge("DROP_DISABLED with 32 links", drops, 1);
  check_end(1'b0);
endtask

// A walk accepted before a reset of the block alone and answered with the translation read
// before a flush changed the page. A new miss to the page waits for that answer.
task automatic test_reset_walk_reserved();
  longint unsigned a_pc = CodeBase + 64'h3000;
  longint unsigned b_pc = CodeBase + 64'h3100;
  longint unsigned a_base = ResetPage - 8 * SwitchStride;
  longint unsigned b_base = ResetPage - 64'h200;
  longint vpn = longint'(ResetPage >> 12);
  longint old_ppn = page_ppn(0, vpn);
  longint new_ppn = old_ppn ^ 64'h5a5;
  longint walks_before;
  int old_lines = 0;
  int new_lines = 0;
  bit held = 1'b0;
  start(0);
  configure(CtrlEn | CtrlStride);
  map_region(0, a_base, 9 * SwitchStride);
  map_region(0, b_base, 64'h2000);
  tlb_read_at_accept = 1'b1;
  tlb_lat_min = int'(HeldLatency);
  tlb_lat_max = int'(HeldLatency);
  for (int i = 0; i < 5; i++) begin
    push_insn(a_pc, op_ld(5, 10, 0), 2'b00, a_base + longint'(i) * SwitchStride, 64'h0);
    push_break();
    push_idle(3);
  end
  walks_before = walks_seen;
  for (int i = 0; i < 200 && walks_seen == walks_before; i++) tick();
  foreach (tlb_pending[i]) if (tlb_pending[i].vpn == 36'(vpn)) held = 1'b1;
  if (!held) fail($sformatf("no walk for vpn 0x%0h held before the reset", vpn));
  tick(2);

  // the page moves, then the block alone is reset
  mpf_env_map(0, vpn, new_ppn, PageUser);
  push_flush();
  wait_retired();
  tick(2);
  reset_request = 3;
  tick(5);
  tlb_lat_min = 4;
  tlb_lat_max = 12;
  configure(CtrlEn | CtrlStride);

  // the first target of the new stride load lies on the moved page
  for (int i = 0; i < 20; i++) begin
    push_insn(b_pc, op_ld(6, 11, 0), 2'b00, b_base + 128 * longint'(i), 64'h0);
    push_break();
  end
  // a miss to the page of the reserved walk waits for that walk's answer
  tick(300);
  expect_eq("walks while the pre-reset walk of the page is held", walks_seen, 0);
  foreach (tlb_pending[i]) if (tlb_pending[i].before_reset) tlb_pending[i].due = cycle;
  for (int i = 0; i < 400 && walks_seen == 0; i++) tick();
  if (walks_seen == 0) fail("no walk after the pre-reset answer");
  repeat (100) begin
    tick();
    if (rst_n && m_l2_req_valid && m_l2_req_ready) begin
      if (longint'(m_l2_req_line[49:6]) == old_ppn) old_lines++;
      if (longint'(m_l2_req_line[49:6]) == new_ppn) new_lines++;
    end
  end
  check_end(1'b0);
  expect_eq("walk answers from before the reset", tlb_prereset_sent, 1);
  expect_eq("DROP_TLB_UNMATCHED", counter_value[`MPF_CNT_DROP_TLB_UNMATCHED], tlb_prereset_sent);
  expect_eq("prefetches to the page before the flush", old_lines, 0);
  expect_ge("prefetches to the page after the flush", new_lines, 1);
endtask

// Value reads accepted before a reset of the block alone stay held while new reads issue.
task automatic test_reset_read_reserved();
  int next = 0;
  int held;
  longint reads_after;
  start(1);
  configure(CtrlRunaheadLinks);
  line_runahead_setup(1, 300);
  hold_value_reads(1, next, ResetHeld);
  held = held_reads();
  expect_eq("value reads held at the reset", held, ResetHeld);

  reset_request = 3;
  tick(5);
  l2_hold = 1'b0;
  configure(CtrlRunaheadLinks);
  push_insn(RunaheadPc - 8, op_lui(10, 0));
  push_insn(RunaheadPc - 4, op_lui(11, 0));
  for (int i = 0; i < 60; i++) runahead_step(1, next++);
  wait_retired();
  tick(20);
  reads_after = issued[`MPF_REQ_VREAD];
  release_held(cycle);
  check_end(1'b0);
  expect_ge("value reads after the reset while older reads were held", reads_after, 1);
  expect_eq("read answers from before the reset", l2_prereset_sent, held);
  expect_eq("DROP_RSP_UNMATCHED", counter_value[`MPF_CNT_DROP_RSP_UNMATCHED], l2_prereset_sent);
endtask

string ctx_test_names[$] = '{
    "switch_head",
    "switch_walk",
    "switch_answers",
    "acc_many_links",
    "reset_walk_reserved",
    "reset_read_reserved"
};

function automatic int ctx_test_number(string name);
  foreach (ctx_test_names[i]) if (ctx_test_names[i] == name) return 800 + i;
  return -1;
endfunction

initial begin
  wait (selected == 800);
  test_switch_head();
  finish_test();
end

initial begin
  wait (selected == 801);
  test_switch_walk();
  finish_test();
end

initial begin
  wait (selected == 802);
  test_switch_answers();
  finish_test();
end

initial begin
  wait (selected == 803);
  test_acc_many_links();
  finish_test();
end

initial begin
  wait (selected == 804);
  test_reset_walk_reserved();
  finish_test();
end

initial begin
  wait (selected == 805);
  test_reset_read_reserved();
  finish_test();
end
