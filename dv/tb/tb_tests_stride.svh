// stride table tests

import "DPI-C" function int mpf_model_pc_count();
import "DPI-C" function longint mpf_model_pc_stat(
  input int index,
  input int which
);

localparam int PcStatPc = 0;
localparam int PcStatRecords = 1;
localparam int PcStatConfident = 2;
localparam int PcStatExpected = 3;
localparam int PcStatMatched = 4;
localparam int PcStatAllowedMatched = 5;
localparam int PcStatRunahead = 6;
localparam int PcStatOwnLinkMatched = 7;
localparam int PcStatDuplicate = 8;
localparam int PcStatAhead = 9;

// A load PC is strided when at least half of its records, and at least this many, were
// stride-confident in the model.
localparam int StridedMinRecords = 64;

typedef struct {
  string name;
  int strided_pcs;
} stride_kernel_t;

// strided load PCs of each kernel's source: eight col_idx and eight val loads per step, one
// or two row_ptr loads and y in the SpMV loop and y and y_ref in its result check, and one
// load per column in colscan
stride_kernel_t stride_kernels[3] = '{'{"spmv8", 20}, '{"spmv8_rows", 21}, '{"colscan", 12}};

function automatic int stride_test_number(string name);
  if (name == "stride_table") return 103;
  if (name == "stride_reset") return 104;
  if (name == "stride_switch") return 105;
  foreach (stride_kernels[i]) if (name == {"kernel_", stride_kernels[i].name}) return 102;
  return -1;
endfunction

function automatic int stride_kernel_pcs(string kernel);
  foreach (stride_kernels[i])
  if (kernel == stride_kernels[i].name) return stride_kernels[i].strided_pcs;
  return 0;
endfunction

// Every strided load PC must have prefetches with its own pf_id. A stride candidate of one PC
// that met another request of its line at the filter is a duplicate, so it is explained, and
// what is left unexplained for any one PC cannot exceed the drops of other reasons. A producer
// that the model runs ahead on at least half of its confident records has its stride
// candidates held back, so link prefetches with its own link index count instead.
task automatic check_stride_pcs(string kernel, int minimum);
  int strided = 0;
  int covered = 0;
  int run_ahead = 0;
  longint other_drops = candidate_drops() - counter_value[`MPF_CNT_DROP_FILTER];
  for (int i = 0; i < mpf_model_pc_count(); i++) begin
    longint pc = mpf_model_pc_stat(i, PcStatPc);
    longint records = mpf_model_pc_stat(i, PcStatRecords);
    longint confident = mpf_model_pc_stat(i, PcStatConfident);
    longint expected = mpf_model_pc_stat(i, PcStatExpected);
    longint matched = mpf_model_pc_stat(i, PcStatMatched);
    longint allowed = mpf_model_pc_stat(i, PcStatAllowedMatched);
    longint runahead = mpf_model_pc_stat(i, PcStatRunahead);
    longint own_link = mpf_model_pc_stat(i, PcStatOwnLinkMatched);
    longint duplicate = mpf_model_pc_stat(i, PcStatDuplicate);
    longint ahead = mpf_model_pc_stat(i, PcStatAhead);
    longint unexplained = expected - matched - duplicate;
    bit producer = 2 * runahead >= confident;
    bit ok;

    if (records < StridedMinRecords || 2 * confident < records) continue;
    strided++;
    if (producer) run_ahead++;
    if (producer) ok = matched + allowed + own_link > 0;
    else ok = matched + duplicate > 0 && unexplained <= other_drops;
    if (ok) covered++;
    $display(
        "RESULT %s: pc 0x%0h records %0d confident %0d, stride expected %0d issued %0d duplicate %0d (%0d more allowed), run-ahead %0d own link prefetches %0d, lines requested ahead %0d%s",
        test_name, pc, records, confident, expected, matched, duplicate, allowed, runahead,
        own_link, ahead, ok ? "" : ", not covered");
    if (!ok)
      fail($sformatf(
           "strided load pc 0x%0h: %0d stride prefetches expected, %0d issued, %0d duplicates, %0d unexplained (other drops %0d)%s",
           pc,
           expected,
           matched,
           duplicate,
           unexplained,
           other_drops,
           producer ? ", run ahead with no prefetch of its own" : ""
           ));
  end
  $display("MEASURE kernel %s: %0d strided load PCs (%0d run ahead), %0d with prefetches", kernel,
           strided, run_ahead, covered);
  $display("RESULT %s: model DROP_OB_EXPIRE %0d", test_name, mpf_model_counter(
           `MPF_CNT_DROP_OB_EXPIRE));
  expect_ge("strided load PCs", strided, minimum);
endtask

// directed stride table test

localparam longint unsigned StrideData = 64'h0000_0020_0000_0000;
localparam longint unsigned StrideCode = 64'h0000_0000_0002_0000;
localparam int StrideRounds = 300;
localparam int StrideSet = 50;

typedef struct {
  longint unsigned pc;
  longint unsigned base;
  longint stride;
  int records;
} stride_load_t;

// Target of a record at a, D lines ahead for a stride shorter than a line.
function automatic longint unsigned stride_hand_target(longint unsigned va, longint stride, int d);
  if (stride > -64 && stride < 64) return stride < 0 ? va - 64'(64 * d) : va + 64'(64 * d);
  return va + 64'(longint'(d) * stride);
endfunction

// Prefetches of one load PC by hand, with no table conflict: the fifth record is the first
// confident one, and each later one prefetches when its target line differs from the line of
// its target less the stride.
function automatic longint stride_hand_count(stride_load_t load, int d);
  longint count = 0;
  for (int r = 4; r < load.records; r++) begin
    longint unsigned va = load.base + 64'(longint'(r) * load.stride);
    longint unsigned target = stride_hand_target(va, load.stride, d);
    longint unsigned previous = target - 64'(load.stride);
    if (r == 4 || target >> 6 != previous >> 6) count++;
  end
  return count;
endfunction

function automatic longint unsigned stride_va(stride_load_t load, int r);
  return load.base + 64'(longint'(r) * load.stride);
endfunction

// Forty loads in forty sets, three hot and three cold loads of one set, and one load that
// retires twice per group. The cold loads take turns in the fourth way, so least recently
// used replacement keeps the hot ones, which a fill-order replacement would not.
stride_load_t stride_loads[$];
stride_load_t stride_twice;

function automatic void stride_setup(int asid = 1);
  longint strides[8] = '{8, 16, 24, 64, 200, -8, -72, 4096};
  stride_loads.delete();
  for (int k = 0; k < 40; k++) begin
    stride_load_t load;
    load.pc = StrideCode + 64'(4 * k);
    load.stride = strides[k%8];
    load.base = StrideData + 64'(k) * 64'h0080_0000 + 64'h0040_0000;
    load.records = StrideRounds;
    stride_loads.push_back(load);
  end
  for (int j = 0; j < 6; j++) begin
    stride_load_t load;
    load.pc = StrideCode + 64'(j + 1) * 64'h1000 + 64'(4 * StrideSet);
    load.stride = 64'(8 * (j + 1));
    load.base = StrideData + 64'(40 + j) * 64'h0080_0000;
    load.records = j < 3 ? StrideRounds : StrideRounds / 3;
    stride_loads.push_back(load);
  end
  stride_twice.pc = StrideCode + 64'(4 * (StrideSet + 4));
  stride_twice.stride = 8;
  stride_twice.base = StrideData + 64'd48 * 64'h0080_0000;
  stride_twice.records = 2 * StrideRounds;

  foreach (stride_loads[i])
  map_region(asid, stride_loads[i].base - 64'h10_0000,
             longint'(stride_loads[i].records + 32) * 4096 + 64'h20_0000);
  map_region(asid, stride_twice.base, longint'(stride_twice.records + 32) * 8);
endfunction

function automatic void stride_push(int first, int rounds);
  for (int r = first; r < first + rounds; r++) begin
    for (int k = 0; k < 43; k++)
    push_insn(stride_loads[k].pc, op_ld(5, 10, 0), 2'b00, stride_va(stride_loads[k], r), rnd64());
    push_insn(stride_loads[43+r%3].pc, op_ld(5, 10, 0), 2'b00, stride_va(stride_loads[43+r%3], r / 3
              ), rnd64());
    push_insn(stride_twice.pc, op_ld(6, 11, 0), 2'b00, stride_va(stride_twice, 2 * r), rnd64());
    push_insn(stride_twice.pc + 4, op_addi(11, 11, 8));
    push_insn(stride_twice.pc, op_ld(6, 11, 0), 2'b00, stride_va(stride_twice, 2 * r + 1), rnd64());
    push_insn(stride_twice.pc + 4, op_addi(11, 11, 8));
  end
endfunction

// every round from the first, on an empty table
task automatic stride_check(string name, int d);
  longint hand = 0;
  for (int k = 0; k < 43; k++) hand += stride_hand_count(stride_loads[k], d);
  hand += stride_hand_count(stride_twice, d);
  check_end();
  expect_eq("OB_SUPERSEDED against the model", counter_value[`MPF_CNT_OB_SUPERSEDED],
            mpf_model_counter(`MPF_CNT_OB_SUPERSEDED));
  expect_eq("model stride candidates against the hand count", mpf_model_stat(StatExpected + 3),
            hand);
  expect_eq("stride prefetches issued or dropped", issued[`MPF_REQ_PF_L2] + candidate_drops(),
            hand);
  $display("MEASURE %s: %0d stride prefetches by hand, %0d issued, %0d dropped", name, hand,
           issued[`MPF_REQ_PF_L2], candidate_drops());
  check_stride_pcs(name, 44);
endtask

task automatic test_stride_table();
  start();
  configure(CtrlEn | CtrlStride, 4);
  stride_setup();
  stride_push(0, StrideRounds);
  stride_check("stride_table", 4);
endtask

// Reset in the middle of the rounds, with the retire queue emptied, and the rounds again
// from the first cycle after reset. The reset values of CTRL and LIMITS apply then.
task automatic test_stride_reset();
  start();
  configure(CtrlEn | CtrlStride, 8);
  stride_setup();
  stride_push(0, StrideRounds / 3);
  while (ret_q.size() > StrideRounds / 3 * 24) tick();
  ret_q.delete();
  reset_request = 4;
  tick();
  while (reset_request > 0) tick();
  stride_push(0, StrideRounds);
  stride_check("stride_reset", 4);
endtask

// A context switch halfway, to an ASID with the same pages. The table is kept, so every
// load stays confident across the switch, and a table cleared by the switch would miss the
// expected candidates of each load's first records after it.
task automatic test_stride_switch();
  start();
  configure(CtrlEn | CtrlStride, 4);
  stride_setup(1);
  stride_setup(2);
  stride_push(0, StrideRounds / 2);
  push_switch(2);
  stride_push(StrideRounds / 2, StrideRounds / 2);
  check_end();
  expect_eq("OB_SUPERSEDED against the model", counter_value[`MPF_CNT_OB_SUPERSEDED],
            mpf_model_counter(`MPF_CNT_OB_SUPERSEDED));
  $display("MEASURE stride_switch: %0d stride prefetches expected, %0d issued, %0d dropped",
           mpf_model_stat(StatExpected + 3), issued[`MPF_REQ_PF_L2], candidate_drops());
  check_stride_pcs("stride_switch", 44);
endtask

initial begin
  wait (selected == 102);
  test_kernel(test_name.substr(7, test_name.len() - 1));
  check_stride_pcs(test_name.substr(7, test_name.len() - 1), stride_kernel_pcs(
                   test_name.substr(7, test_name.len() - 1)));
  finish_test();
end

initial begin
  wait (selected == 103);
  test_stride_table();
  finish_test();
end

initial begin
  wait (selected == 104);
  test_stride_reset();
  finish_test();
end

initial begin
  wait (selected == 105);
  test_stride_switch();
  finish_test();
end
