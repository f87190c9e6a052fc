// chase tests and memory-timing replay

function automatic real percent(longint part, longint whole);
  return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
endfunction

function automatic void timing_measure(string name);
  longint prefetches = issued[`MPF_REQ_PF_L2] + issued[`MPF_REQ_PF_L1];
  longint useful = fb_l1_sent + fb_l2_sent;
  longint requests = prefetches + issued[`MPF_REQ_VREAD];
  $display(
      "MEASURE timing %s: loads %0d, cycles %0d, L1 misses %0d, covered %0d = %0.1f%% (%0d by value reads), prefetches %0d, useful %0d = %0.1f%%, value reads %0d, requests per 1,000 loads %0.1f",
      name, user_loads_driven, tm_last_retire - tm_first_retire, tm_misses, tm_covered, percent(
      tm_covered, tm_misses), tm_covered_vread, prefetches, useful, percent(useful, prefetches),
      issued[`MPF_REQ_VREAD],
      user_loads_driven == 0 ? 0.0 : 1000.0 * real'(requests) / real'(user_loads_driven));
  $display(
      "MEASURE timing %s: covered by stride %0d, direct %0d, run-ahead %0d, hop %0d, value read %0d; timely %0d, late %0d",
      name, tm_covered_by[SourceStride], tm_covered_by[SourceDirect], tm_covered_by[SourceRunahead],
      tm_covered_by[SourceHop], tm_covered_by[SourceValueRead], tm_timely, tm_late);
  if (tm_covered_by[SourceUnknown] > 0)
    fail($sformatf(
         "%0d covered misses by chase prefetches of producers the model never chased",
         tm_covered_by[SourceUnknown]
         ));
  expect_eq("covered misses by source", tm_covered_by.sum(), tm_covered);
  expect_eq("covered misses timely or late", tm_timely + tm_late, tm_covered);
endfunction

import "DPI-C" function real mpf_timing_floor(
  input string trace,
  input int which
);

// Regression floors of the timing replay (dv/model/mpf_floors.c). A negative useful floor is
// not checked, because the trace has no prefetch to be useful.
function automatic void timing_check_floors(string name);
  real covered = percent(tm_covered, tm_misses);
  real useful = percent(fb_l1_sent + fb_l2_sent, issued[`MPF_REQ_PF_L2] + issued[`MPF_REQ_PF_L1]);
  real covered_floor = mpf_timing_floor(name, 0);
  real useful_floor = mpf_timing_floor(name, 1);
  if (covered_floor < 0.0) begin
    fail($sformatf("no timing floor for trace %s", name));
    return;
  end
  $display(
      "RESULT %s: covered misses %0.1f%% (floor %0.1f%%), useful prefetches %0.1f%% (floor %0.1f%%)",
      test_name, covered, covered_floor, useful, useful_floor);
  if (covered < covered_floor)
    fail($sformatf("covered misses %0.1f%% under the floor of %0.1f%%", covered, covered_floor));
  if (useful_floor >= 0.0 && useful < useful_floor)
    fail($sformatf("useful prefetches %0.1f%% under the floor of %0.1f%%", useful, useful_floor));
endfunction

task automatic test_timing(string name);
  string path;
  int lines;
  start();
  timing_reset();
  timing_mode = 1'b1;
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
  timing_measure(name);
  timing_check_floors(name);
  trace_chase_finish(name);
endtask

// list walks: list A, then list B with the same code

localparam longint unsigned ListBBase = PoolBase + 64'h0010_0000;
localparam int ListSwitchNodes = 100;
localparam int ListSwitchSteps = 60;

function automatic int lines_read(longint unsigned nodes[$], int first, int count);
  bit read_line[longint];
  int hits = 0;
  foreach (vread_lines[i]) read_line[vread_lines[i]] = 1'b1;
  for (int i = first; i < first + count && i < nodes.size(); i++)
  if (read_line.exists(longint'(nodes[i] >> 6))) hits++;
  return hits;
endfunction

task automatic test_list_switch();
  longint unsigned list_a[$];
  longint unsigned list_b[$];
  int read_a, read_b;
  start();
  configure(CtrlAll, 4, 1);
  list_build(1, ListSwitchNodes, 1'b0);
  list_a = list_node;
  list_walk(1, ListSwitchSteps, 150);
  list_build(1, ListSwitchNodes, 1'b0, ListBBase);
  list_b = list_node;
  list_walk(1, ListSwitchSteps, 150);
  vread_lines.delete();
  wait_retired();
  check_end();

  // the first two nodes of each walk come before the self-link predicts for it
  read_a = lines_read(list_a, 2, ListSwitchSteps - 2);
  read_b = lines_read(list_b, 2, ListSwitchSteps - 2);
  $display("MEASURE %s: value reads of walked nodes 2 to %0d, list A %0d, list B %0d", test_name,
           ListSwitchSteps - 1, read_a, read_b);
  expect_ge("list A nodes value-read", read_a, ListSwitchSteps - 2 - 4);
  expect_ge("list B nodes value-read", read_b, ListSwitchSteps - 2 - 4);
  expect_le("list A nodes past the walk value-read", lines_read(
            list_a, ListSwitchSteps + 1 + `MPF_HOP_MAX, ListSwitchNodes), 0);
endtask

// stride change under run-ahead with K held at 1

localparam int StrideOld = 64;
localparam int StrideNew = 192;
localparam int StrideSteps = 100;
localparam int StrideFollowOps = 4;

task automatic test_stride_change();
  longint unsigned producer_va[$];
  bit read_line[longint];
  int on_new = 0;
  int on_old = 0;
  int span = 4096;
  longint unsigned va = IndexBase;
  start();
  configure(CtrlAll, 4, 1);
  map_region(1, IndexBase, longint'(StrideSteps) * (StrideOld + StrideNew) + 8192);
  map_region(1, TargetBase, longint'(span) * 8 + 4096);
  push_insn(CodeBase - 8, op_lui(10, 0));
  push_insn(CodeBase - 4, op_lui(11, 0));
  for (int i = 0; i < 2 * StrideSteps + 1; i++) begin
    producer_va.push_back(va);
    poke(1, va, longint'(rnd(span)));
    va += i < StrideSteps ? StrideOld : StrideNew;
  end
  for (int i = 0; i < 2 * StrideSteps; i++) begin
    index_iteration(1, CodeBase, producer_va[i], TargetBase, 3);
    push_idle(60);
  end
  vread_lines.delete();
  wait_retired();
  check_end();

  // producer_va[StrideSteps + 1] is the first instance reached by the new stride
  foreach (vread_lines[i]) read_line[vread_lines[i]] = 1'b1;
  for (int i = StrideSteps + 1 + StrideFollowOps; i < 2 * StrideSteps; i++) begin
    if (read_line.exists(longint'((producer_va[i] + StrideNew) >> 6))) on_new++;
    if (read_line.exists(longint'((producer_va[i] + StrideOld) >> 6))) on_old++;
  end
  $display(
      "MEASURE %s: from op %0d after the change, run-ahead reads at the new stride %0d of %0d, at the old stride %0d",
      test_name, StrideFollowOps, on_new, StrideSteps - 1 - StrideFollowOps, on_old);
  expect_ge("run-ahead reads at the new stride", on_new, StrideSteps - 1 - StrideFollowOps);
  expect_eq("run-ahead reads at the old stride", on_old, 0);
endtask

// list walk whose consumer loads a field in the node's second line, so that a hop chase ahead
// of its producer sends that slot's prefetch on every word

localparam int PayloadNodes = 200;
localparam int PayloadOffset = 64;
localparam int PayloadIdle = 120;
localparam int PayloadMinNeeds = 5;

task automatic test_list_payload();
  longint unsigned pc = CodeBase + 64'h400;
  start();
  configure(CtrlAll, 4, 1);
  list_build(1, PayloadNodes, 1'b0);
  foreach (list_node[i]) poke(1, list_node[i] + PayloadOffset, rnd64());
  push_insn(pc - 4, op_lui(10, 0));
  foreach (list_node[i]) begin
    longint unsigned node = list_node[i];
    longint unsigned next = peek(1, node);
    push_insn(pc, op_ld(11, 10, PayloadOffset), 2'b00, node + PayloadOffset, peek(
              1, node + PayloadOffset));
    push_insn(pc + 4, op_ld(10, 10, 0), 2'b00, node, next);
    push_insn(pc + 8, op_bne(10, 0));
    push_idle(PayloadIdle);
  end
  wait_retired();
  check_end();
  $display("MEASURE %s: hop consumer needs %0d, met before %0d, issued %0d, unmet %0d", test_name,
           need_total[NeedHopConsumer], need_before[NeedHopConsumer], need_issued[NeedHopConsumer],
           need_unmet[NeedHopConsumer]);
  // the L2 is always ready and nothing errs, switches or flushes here, so no untied ending can
  // excuse a hop consumer prefetch
  expect_ge("hop consumer needs", need_total[NeedHopConsumer], PayloadMinNeeds);
  expect_eq("unmet hop consumer needs", need_unmet[NeedHopConsumer], 0);
endtask

// index walks of stride 8, each with its own code and array, whose first run-ahead reads
// fall in the lines that the walk's stride prefetches reached before its link predicted.
// The targets fit in the micro-TLB so that no consumer prefetch is lost to the miss queue.

localparam int StrideLineWalks = 4;
localparam int StrideLineSteps = 150;
localparam int StrideLineSpan = 2048;
localparam int StrideLineIdle = 6;
localparam int StrideLineMinNeeds = 400;

function automatic longint runahead_consumer_prefetches();
  longint count = 0;
  foreach (need_last_prefetch[key]) if (key[11]) count++;
  return count;
endfunction

task automatic test_runahead_stride_line();
  longint read_met, consumer_met, consumer_prefetches;
  start();
  configure(CtrlAll, 4, 16);
  for (int walk = 0; walk < StrideLineWalks; walk++) begin
    longint unsigned pc = CodeBase + 64'h100 * longint'(walk);
    longint unsigned base = IndexBase + 64'h1_0000 * longint'(walk);
    index_setup(1, pc, StrideLineSteps, StrideLineSpan, 3, base);
    index_loop(1, pc, 0, StrideLineSteps, StrideLineIdle, base);
  end
  wait_retired();
  check_end();

  read_met = need_before[NeedRunaheadRead] + need_issued[NeedRunaheadRead];
  consumer_met = need_before[NeedRunaheadConsumer] + need_issued[NeedRunaheadConsumer];
  consumer_prefetches = runahead_consumer_prefetches();
  $display(
      "MEASURE %s: run-ahead read needs %0d, met by value reads %0d, consumer needs %0d, met %0d, consumer prefetches from run-ahead words %0d, stride prefetches %0d, value reads %0d, DROP_FILTER %0d",
      test_name, need_total[NeedRunaheadRead], read_met, need_total[NeedRunaheadConsumer],
      consumer_met, consumer_prefetches, issued[`MPF_REQ_PF_L2] - consumer_prefetches,
      issued[`MPF_REQ_VREAD], counter_value[`MPF_CNT_DROP_FILTER]);

  // the scoreboard fails a repeat within the filter window by its kind
  expect_ge("run-ahead read needs", need_total[NeedRunaheadRead], StrideLineMinNeeds);
  expect_eq("run-ahead read needs met by a value read", read_met, need_total[NeedRunaheadRead]);
  // a consumer need may also end with its read dropped as a value read of a line still in
  // the filter window (tied to DROP_FILTER), or be an instance skipped when K steps up
  expect_eq("run-ahead consumer needs met, filtered or skipped in a K step",
            consumer_met + need_filtered[NeedRunaheadConsumer] + run_skips_used,
            need_total[NeedRunaheadConsumer]);
endtask

// run-ahead on records whose line another stride stream reaches first: Q loads +8 of the
// record whose +0 the producer P loads, so Q's stride prefetches request the lines that P's
// run-ahead reads need. The split variant walks Q over an array of its own.

localparam longint unsigned SharedCodePc = CodeBase + 64'h4000;
localparam longint unsigned SharedRecords = IndexBase + 64'h20_0000;
localparam longint unsigned SplitRecords = IndexBase + 64'h40_0000;
localparam int SharedIterations = 3000;
localparam int SharedCounted = 1999;
localparam int SharedIndices = 16384;
localparam int SharedMinCovered = 1900;
// a request of the consumer's line this long before it retires counts as made for it
localparam int SharedLookback = 512;

longint shared_consumer_retire[$];
longint unsigned shared_consumer_va[$];
longint shared_requested[longint][$];

always @(posedge clk)
  if (rst_n && (selected == 304 || selected == 305)) begin
    if (m_l2_req_valid && m_l2_req_ready)
      shared_requested[longint'(m_l2_req_line)].push_back(cycle);
    for (int lane = 0; lane < 4; lane++)
    if (s_ret_valid[lane] && s_ret_pc[lane*64+:64] == SharedCodePc + 16) begin
      shared_consumer_retire.push_back(cycle);
      shared_consumer_va.push_back(s_ret_va[lane*64+:64]);
    end
  end

function automatic bit shared_covered(longint line, longint retire);
  if (!shared_requested.exists(line)) return 1'b0;
  foreach (shared_requested[line][i])
  if (shared_requested[line][i] < retire && shared_requested[line][i] >= retire - SharedLookback)
    return 1'b1;
  return 1'b0;
endfunction

task automatic test_runahead_shared_line(bit shared);
  longint unsigned q_records = shared ? SharedRecords : SplitRecords;
  int covered = 0;
  int first;
  start();
  configure(CtrlEn | CtrlStride | CtrlDirect | CtrlRunahead | CtrlL1, 4, 16);
  shared_consumer_retire.delete();
  shared_consumer_va.delete();
  shared_requested.delete();
  map_region(1, SharedRecords, longint'(SharedIterations) * 16 + 8192);
  map_region(1, SplitRecords, longint'(SharedIterations) * 16 + 8192);
  map_region(1, TargetBase, longint'(SharedIndices) * 8 + 4096);
  for (int i = 0; i < SharedIterations + 64; i++) begin
    poke(1, SharedRecords + 16 * longint'(i), longint'(rnd(SharedIndices)));
    poke(1, q_records + 16 * longint'(i) + 8, rnd64());
  end
  push_insn(SharedCodePc - 12, op_lui(10, 0));
  push_insn(SharedCodePc - 8, op_lui(11, 0));
  push_insn(SharedCodePc - 4, op_lui(12, 0));
  push_break();
  for (int i = 0; i < SharedIterations; i++) begin
    longint unsigned record = SharedRecords + 16 * longint'(i);
    longint unsigned index = peek(1, record);
    longint unsigned target = TargetBase + (index << 3);
    longint unsigned q_record = q_records + 16 * longint'(i);
    push_insn(SharedCodePc, op_ld(9, 12, 8), 2'b00, q_record + 8, peek(1, q_record + 8));
    push_insn(SharedCodePc + 4, op_ld(5, 10, 0), 2'b00, record, index);
    push_insn(SharedCodePc + 8, op_slli(6, 5, 3));
    push_insn(SharedCodePc + 12, op_add(6, 6, 11));
    push_insn(SharedCodePc + 16, op_ld(7, 6, 0), 2'b00, target, peek(1, target));
    push_insn(SharedCodePc + 20, op_addi(10, 10, 16));
    push_insn(SharedCodePc + 24, op_addi(12, 12, 16));
    push_idle(3 + int'(rnd(6)));
  end
  wait_retired();
  check_end(1'b0);

  first = shared_consumer_retire.size() - SharedCounted;
  for (int i = first; i >= 0 && i < shared_consumer_retire.size(); i++)
    if (shared_covered(pa_line_of(1, shared_consumer_va[i]), shared_consumer_retire[i])) covered++;
  $display(
      "MEASURE %s: consumer lines requested within %0d cycles before the consumer retires, %0d of the last %0d; value reads %0d, run-ahead read needs %0d, unmet %0d, DROP_FILTER %0d",
      test_name, SharedLookback, covered, SharedCounted, issued[`MPF_REQ_VREAD],
      need_total[NeedRunaheadRead], need_unmet[NeedRunaheadRead],
      counter_value[`MPF_CNT_DROP_FILTER]);
  expect_eq("consumers retired", shared_consumer_retire.size(), SharedIterations);
  expect_ge("consumer lines requested before the consumer retires", covered, SharedMinCovered);
  expect_eq("filter window repeats by kind", filter_kind_repeats, 0);
endtask

// cyclic-lists trace: value reads must reach the 64- and 1,500-node lists while they are walked

localparam int CyclicWalkSteps = 2500;
localparam int CyclicLists = 5;
longint cyclic_walk_start[CyclicLists];
bit cyclic_walk_line[CyclicLists][longint];

function automatic void trace_chase_prepare(string name);
  int walk_step = 0;
  bit [31:0] producer = op_ld(10, 10, 0);
  if (name != "cyclic_lists") return;
  foreach (cyclic_walk_line[list]) cyclic_walk_line[list].delete();
  foreach (ret_q[i]) begin
    int list;
    if (ret_q[i].kind != ItemInsn || ret_q[i].insn != producer) continue;
    list = walk_step++ / CyclicWalkSteps;
    if (list >= CyclicLists) break;
    if (walk_step % CyclicWalkSteps == 1) cyclic_walk_start[list] = longint'(i);
    cyclic_walk_line[list][physical_line(ret_q[i].va)] = 1'b1;
  end
endfunction

function automatic void trace_chase_finish(string name);
  bit counted[CyclicLists][longint];
  int read[CyclicLists] = '{default: 0};
  if (name != "cyclic_lists") return;
  foreach (vread_log_line[i]) begin
    int list = -1;
    longint line = vread_log_line[i];
    for (int k = 0; k < CyclicLists; k++) if (vread_log_insns[i] >= cyclic_walk_start[k]) list = k;
    if (list < 0 || !cyclic_walk_line[list].exists(line) || counted[list].exists(line)) continue;
    counted[list][line] = 1'b1;
    read[list]++;
  end
  $display(
      "MEASURE trace %s: node lines value-read while walked, 64-node list %0d of %0d, 1,500-node list %0d of %0d",
      name, read[3], cyclic_walk_line[3].num(), read[4], cyclic_walk_line[4].num());
  // In the back-to-back replay the producer passes about 16 nodes during one value read, and
  // a chase behind it reads one node per read, so only a sixteenth is asked there.
  expect_ge("node lines of the 64-node list value-read", read[3],
            cyclic_walk_line[3].num() / (timing_mode ? 2 : 16));
  expect_ge("node lines of the 1,500-node list value-read", read[4],
            cyclic_walk_line[4].num() / (timing_mode ? 2 : 16));
endfunction

string chase_test_names[$] = '{
    "list_switch",
    "stride_change",
    "list_payload",
    "runahead_stride_line",
    "runahead_shared_line",
    "runahead_split_line"
};

function automatic int chase_test_number(string name);
  foreach (chase_test_names[i]) if (chase_test_names[i] == name) return 300 + i;
  return -1;
endfunction

initial begin
  wait (selected == 110);
  test_timing(test_name.substr(7, test_name.len() - 1));
  finish_test();
end

initial begin
  wait (selected == 300);
  test_list_switch();
  finish_test();
end

initial begin
  wait (selected == 301);
  test_stride_change();
  finish_test();
end

initial begin
  wait (selected == 302);
  test_list_payload();
  finish_test();
end

initial begin
  wait (selected == 303);
  test_runahead_stride_line();
  finish_test();
end

initial begin
  wait (selected == 304);
  test_runahead_shared_line(1'b1);
  finish_test();
end

initial begin
  wait (selected == 305);
  test_runahead_shared_line(1'b0);
  finish_test();
end
