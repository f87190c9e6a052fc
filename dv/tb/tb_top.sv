`include "mpf_defs.vh"

module tb_top;
  import tb_pkg::*;

  localparam int WatchdogCycles = 4000;
  localparam int FilterWindow = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_por_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic [3:0] s_ret_valid = '0;
  logic [255:0] s_ret_pc = '0;
  logic [127:0] s_ret_insn = '0;
  logic [7:0] s_ret_priv = '0;
  logic [255:0] s_ret_va = '0;
  logic [255:0] s_ret_value = '0;
  logic [15:0] s_ctx_asid = '0;
  logic s_ctx_xlat_en = 1'b1;
  logic s_ctx_switch = 1'b0;
  logic s_ctx_flush = 1'b0;
  logic m_l2_req_valid;
  logic m_l2_req_ready = 1'b0;
  logic [1:0] m_l2_req_type;
  logic [49:0] m_l2_req_line;
  logic [3:0] m_l2_req_tag;
  logic [11:0] m_l2_req_pf_id;
  logic m_l2_rsp_valid = 1'b0;
  logic m_l2_rsp_ready;
  logic [3:0] m_l2_rsp_tag = '0;
  logic [49:0] m_l2_rsp_line = '0;
  logic [511:0] m_l2_rsp_data = '0;
  logic m_l2_rsp_error = 1'b0;
  logic m_tlb_req_valid;
  logic m_tlb_req_ready = 1'b0;
  logic m_tlb_req_id;
  logic [35:0] m_tlb_req_vpn;
  logic [15:0] m_tlb_req_asid;
  logic m_tlb_rsp_valid = 1'b0;
  logic m_tlb_rsp_ready;
  logic m_tlb_rsp_id = 1'b0;
  logic [35:0] m_tlb_rsp_vpn = '0;
  logic [15:0] m_tlb_rsp_asid = '0;
  logic [43:0] m_tlb_rsp_ppn = '0;
  logic m_tlb_rsp_fault = 1'b0;
  logic m_tlb_rsp_r = 1'b0;
  logic m_tlb_rsp_x = 1'b0;
  logic m_tlb_rsp_u = 1'b0;
  logic m_tlb_rsp_cacheable = 1'b0;
  logic s_fb_l1_valid = 1'b0;
  logic [11:0] s_fb_l1_pf_id = '0;
  logic s_fb_l2_valid = 1'b0;
  logic [11:0] s_fb_l2_pf_id = '0;
  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite = 1'b0;
  logic [11:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [3:0] s_apb_pstrb = '0;
  logic [2:0] s_apb_pprot = '0;
  logic s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic s_apb_pslverr;

  mpf_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .rst_por_n(rst_por_n),
      .s_ret_valid(s_ret_valid),
      .s_ret_pc(s_ret_pc),
      .s_ret_insn(s_ret_insn),
      .s_ret_priv(s_ret_priv),
      .s_ret_va(s_ret_va),
      .s_ret_value(s_ret_value),
      .s_ctx_asid(s_ctx_asid),
      .s_ctx_xlat_en(s_ctx_xlat_en),
      .s_ctx_switch(s_ctx_switch),
      .s_ctx_flush(s_ctx_flush),
      .m_l2_req_valid(m_l2_req_valid),
      .m_l2_req_ready(m_l2_req_ready),
      .m_l2_req_type(m_l2_req_type),
      .m_l2_req_line(m_l2_req_line),
      .m_l2_req_tag(m_l2_req_tag),
      .m_l2_req_pf_id(m_l2_req_pf_id),
      .m_l2_rsp_valid(m_l2_rsp_valid),
      .m_l2_rsp_ready(m_l2_rsp_ready),
      .m_l2_rsp_tag(m_l2_rsp_tag),
      .m_l2_rsp_line(m_l2_rsp_line),
      .m_l2_rsp_data(m_l2_rsp_data),
      .m_l2_rsp_error(m_l2_rsp_error),
      .m_tlb_req_valid(m_tlb_req_valid),
      .m_tlb_req_ready(m_tlb_req_ready),
      .m_tlb_req_id(m_tlb_req_id),
      .m_tlb_req_vpn(m_tlb_req_vpn),
      .m_tlb_req_asid(m_tlb_req_asid),
      .m_tlb_rsp_valid(m_tlb_rsp_valid),
      .m_tlb_rsp_ready(m_tlb_rsp_ready),
      .m_tlb_rsp_id(m_tlb_rsp_id),
      .m_tlb_rsp_vpn(m_tlb_rsp_vpn),
      .m_tlb_rsp_asid(m_tlb_rsp_asid),
      .m_tlb_rsp_ppn(m_tlb_rsp_ppn),
      .m_tlb_rsp_fault(m_tlb_rsp_fault),
      .m_tlb_rsp_r(m_tlb_rsp_r),
      .m_tlb_rsp_x(m_tlb_rsp_x),
      .m_tlb_rsp_u(m_tlb_rsp_u),
      .m_tlb_rsp_cacheable(m_tlb_rsp_cacheable),
      .s_fb_l1_valid(s_fb_l1_valid),
      .s_fb_l1_pf_id(s_fb_l1_pf_id),
      .s_fb_l2_valid(s_fb_l2_valid),
      .s_fb_l2_pf_id(s_fb_l2_pf_id),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr)
  );

  import "DPI-C" function int mpf_model_min_epoch(input longint at);

  // test state and random numbers
  string test_name;
  longint cycle = 0;
  int errors = 0;
  bit test_done = 1'b0;
  longint last_progress = 0;
  int watchdog_limit = WatchdogCycles;
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned rnd(int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return n == 0 ? 0 : int'(rng_state % 64'(n));
  endfunction

  function automatic longint unsigned rnd64();
    longint unsigned hi = 64'(rnd(32'hffff_ffff));
    return (hi << 32) | 64'(rnd(32'hffff_ffff));
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 25) $display("ERROR @%0d %s: %s", cycle, test_name, message);
  endfunction

  function automatic void note_progress();
    last_progress = cycle;
  endfunction

  // context levels as driven
  int cur_asid = 0;
  bit cur_xlat_en = 1'b1;
  int prev_asid = 0;
  longint switch_cycle = -1000;
  longint flush_cycle = -1000;
  int switches = 0;
  int flushes = 0;

  // switches before this cycle's edge, since the edge of a switch still sees the old context
  function automatic int switches_before(longint at);
    return switches - int'(switch_cycle == at);
  endfunction

  longint reset_release = 0;

  // environment knobs
  int l2_ready_pct = 100;
  int l2_err_pct = 0;
  bit l2_hold = 1'b0;
  int l2_lat_min = 20;
  int l2_lat_max = 40;
  int tlb_ready_pct = 100;
  bit tlb_hold = 1'b0;
  int tlb_lat_min = 4;
  int tlb_lat_max = 12;
  bit fb_enable = 1'b1;

  `include "tb_retire.svh"
  `include "tb_timing.svh"
  `include "tb_l2.svh"
  `include "tb_tlb.svh"
  `include "tb_apb.svh"
  `include "tb_feedback.svh"
  `include "tb_scoreboard.svh"
  `include "tb_chase_check.svh"
  `include "tb_tests.svh"
  `include "tb_tests_stride.svh"
  `include "tb_tests_drop.svh"
  `include "tb_tests_ob.svh"
  `include "tb_tests_chase.svh"
  `include "tb_tests_ctx.svh"
  `include "tb_cover.svh"

  // Inputs change at the falling edge and outputs are sampled 0.2 ns later, so every
  // handshake seen here transfers at the next rising edge. The power-on reset is low with
  // rst_n at the first reset only, so every later reset is one of rst_n alone.
  int reset_request = 0;
  bit rst_sampled = 1'b0;

  always @(negedge clk) begin
    cycle = cycle + 1;
    rst_sampled = rst_n;
    if (reset_request > 0) begin
      if (rst_n) sb_reset();
      rst_n = 1'b0;
      reset_request--;
    end else begin
      if (!rst_n) begin
        if (reset_release == 0) rst_por_n = 1'b1;
        reset_release = cycle;
      end
      rst_n = 1'b1;
    end

    drive_retire(!rst_n);
    drive_l2();
    drive_tlb();
    drive_feedback(!rst_n);

    #0.2;
    monitor_reset_levels();
    monitor_l2(rst_n);
    monitor_tlb(rst_n);
    if (!test_done && cycle - last_progress > longint'(watchdog_limit)) begin
      fail($sformatf("watchdog: no progress for %0d cycles", watchdog_limit));
      finish_test();
    end
  end

  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk);
      #0.5;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    verbose = $test$plusargs("VERBOSE");
    if ($value$plusargs("SEED=%d", seed)) rng_state = 64'h2545_f491_4f6c_dd1d ^ (64'(seed) << 17);
    mpf_env_clear(1);
    mpf_model_reset();
    selected = ctx_test_number(test_name) >= 0 ? ctx_test_number(test_name) :
        test_number(test_name);
    if (selected < 0) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

endmodule
