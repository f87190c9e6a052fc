// per-PC stride checks on kernels with more load PCs than the old training cache held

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
localparam int PcStatVreadMatched = 7;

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

function automatic bit is_stride_kernel(string name);
  foreach (stride_kernels[i]) if (name == {"kernel_", stride_kernels[i].name}) return 1'b1;
  return 1'b0;
endfunction

function automatic int stride_kernel_pcs(string kernel);
  foreach (stride_kernels[i])
  if (kernel == stride_kernels[i].name) return stride_kernels[i].strided_pcs;
  return 0;
endfunction

// Every strided load PC must show stride prefetches matched to its own model candidates. A
// producer that the model runs ahead for most of its confident records has its stride
// candidates held back, so its run-ahead value reads count instead.
task automatic check_stride_pcs(string kernel);
  int strided = 0;
  int covered = 0;
  int run_ahead = 0;
  for (int i = 0; i < mpf_model_pc_count(); i++) begin
    longint pc = mpf_model_pc_stat(i, PcStatPc);
    longint records = mpf_model_pc_stat(i, PcStatRecords);
    longint confident = mpf_model_pc_stat(i, PcStatConfident);
    longint expected = mpf_model_pc_stat(i, PcStatExpected);
    longint matched = mpf_model_pc_stat(i, PcStatMatched);
    longint allowed = mpf_model_pc_stat(i, PcStatAllowedMatched);
    longint runahead = mpf_model_pc_stat(i, PcStatRunahead);
    longint reads = mpf_model_pc_stat(i, PcStatVreadMatched);
    bit producer = 2 * runahead >= confident;
    bit ok;

    if (records < StridedMinRecords || 2 * confident < records) continue;
    strided++;
    if (producer) run_ahead++;
    ok = producer ? reads + matched + allowed > 0 : expected > 0 && matched > 0;
    if (ok) covered++;
    $display(
        "RESULT %s: pc 0x%0h records %0d confident %0d stride expected %0d issued %0d (%0d more allowed), run-ahead %0d, value reads %0d%s",
        test_name, pc, records, confident, expected, matched, allowed, runahead, reads,
        ok ? "" : ", no prefetch");
    if (!ok)
      fail($sformatf(
           "strided load pc 0x%0h: %0d confident records, %0d stride prefetches expected, none issued%s",
           pc,
           confident,
           expected,
           producer ? " and no run-ahead value read" : ""
           ));
  end
  $display("MEASURE kernel %s: %0d strided load PCs (%0d run ahead), %0d with prefetches", kernel,
           strided, run_ahead, covered);
  $display("RESULT %s: model DROP_OB_EXPIRE %0d", test_name, mpf_model_counter(
           `MPF_CNT_DROP_OB_EXPIRE));
  expect_ge("strided load PCs", strided, stride_kernel_pcs(kernel));
endtask

initial begin
  wait (selected == 102);
  test_kernel(test_name.substr(7, test_name.len() - 1));
  check_stride_pcs(test_name.substr(7, test_name.len() - 1));
  finish_test();
end
