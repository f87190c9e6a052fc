`timescale 1ns / 1ps
`include "mpf_defs.vh"

module tb_gls_reset;

  localparam integer ResetCycles = `RESET_CYCLES;
  localparam integer CheckCycles = `CHECK_CYCLES;
  localparam integer NumControl = 6;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg rst_por_n = 1'b0;
  always #1 clk = ~clk;

  // idle inputs
  reg [`MPF_LANES-1:0] s_ret_valid = 0;
  reg [`MPF_LANES*`MPF_VA_W-1:0] s_ret_pc = 0;
  reg [`MPF_LANES*`MPF_INSN_W-1:0] s_ret_insn = 0;
  reg [`MPF_LANES*`MPF_PRIV_W-1:0] s_ret_priv = 0;
  reg [`MPF_LANES*`MPF_VA_W-1:0] s_ret_va = 0;
  reg [`MPF_LANES*`MPF_XLEN-1:0] s_ret_value = 0;
  reg [`MPF_ASID_W-1:0] s_ctx_asid = 0;
  reg s_ctx_xlat_en = 1'b1;
  reg s_ctx_switch = 1'b0;
  reg s_ctx_flush = 1'b0;
  reg m_l2_req_ready = 1'b0;
  reg m_l2_rsp_valid = 1'b0;
  reg [`MPF_L2_TAG_W-1:0] m_l2_rsp_tag = 0;
  reg [`MPF_PA_LINE_W-1:0] m_l2_rsp_line = 0;
  reg [`MPF_LINE_W-1:0] m_l2_rsp_data = 0;
  reg m_l2_rsp_error = 1'b0;
  reg m_tlb_req_ready = 1'b0;
  reg m_tlb_rsp_valid = 1'b0;
  reg [`MPF_TLB_ID_W-1:0] m_tlb_rsp_id = 0;
  reg [`MPF_VPN_W-1:0] m_tlb_rsp_vpn = 0;
  reg [`MPF_ASID_W-1:0] m_tlb_rsp_asid = 0;
  reg [`MPF_PPN_W-1:0] m_tlb_rsp_ppn = 0;
  reg m_tlb_rsp_fault = 1'b0;
  reg m_tlb_rsp_r = 1'b0;
  reg m_tlb_rsp_x = 1'b0;
  reg m_tlb_rsp_u = 1'b0;
  reg m_tlb_rsp_cacheable = 1'b0;
  reg s_fb_l1_valid = 1'b0;
  reg [`MPF_PF_ID_W-1:0] s_fb_l1_pf_id = 0;
  reg s_fb_l2_valid = 1'b0;
  reg [`MPF_PF_ID_W-1:0] s_fb_l2_pf_id = 0;
  reg s_apb_psel = 1'b0;
  reg s_apb_penable = 1'b0;
  reg s_apb_pwrite = 1'b0;
  reg [`MPF_APB_ADDR_W-1:0] s_apb_paddr = 0;
  reg [31:0] s_apb_pwdata = 0;
  reg [3:0] s_apb_pstrb = 0;
  reg [2:0] s_apb_pprot = 0;

  wire m_l2_req_valid;
  wire [`MPF_REQ_TYPE_W-1:0] m_l2_req_type;
  wire [`MPF_PA_LINE_W-1:0] m_l2_req_line;
  wire [`MPF_L2_TAG_W-1:0] m_l2_req_tag;
  wire [`MPF_PF_ID_W-1:0] m_l2_req_pf_id;
  wire m_l2_rsp_ready;
  wire m_tlb_req_valid;
  wire [`MPF_TLB_ID_W-1:0] m_tlb_req_id;
  wire [`MPF_VPN_W-1:0] m_tlb_req_vpn;
  wire [`MPF_ASID_W-1:0] m_tlb_req_asid;
  wire m_tlb_rsp_ready;
  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pslverr;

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

  // control outputs
  wire [NumControl-1:0] control = {
    m_l2_req_valid, m_l2_rsp_ready, m_tlb_req_valid, m_tlb_rsp_ready, s_apb_pready, s_apb_pslverr
  };

  // level required after release with idle inputs, 2 where only a known level is required
  reg [1:0] idle_level[0:NumControl-1];
  reg [8*16-1:0] port_name[0:NumControl-1];
  integer unknown_count[0:NumControl-1];
  integer first_unknown[0:NumControl-1];
  integer wrong_count[0:NumControl-1];
  integer first_wrong[0:NumControl-1];
  integer cycle = 0;
  integer errors = 0;
  integer index;

  initial begin
    port_name[5]  = "m_l2_req_valid";
    port_name[4]  = "m_l2_rsp_ready";
    port_name[3]  = "m_tlb_req_valid";
    port_name[2]  = "m_tlb_rsp_ready";
    port_name[1]  = "s_apb_pready";
    port_name[0]  = "s_apb_pslverr";
    idle_level[5] = 2'd0;
    idle_level[4] = 2'd1;
    idle_level[3] = 2'd0;
    idle_level[2] = 2'd1;
    idle_level[1] = 2'd1;
    idle_level[0] = 2'd2;
    for (index = 0; index < NumControl; index = index + 1) begin
      unknown_count[index] = 0;
      first_unknown[index] = 0;
      wrong_count[index]   = 0;
      first_wrong[index]   = 0;
    end
  end

  // sample before each rising edge, then move reset
  always @(negedge clk) begin
    cycle = cycle + 1;

    for (index = 0; index < NumControl; index = index + 1) begin
      if (cycle > ResetCycles && ^control[index] === 1'bx) begin
        unknown_count[index] = unknown_count[index] + 1;
        if (first_unknown[index] == 0) first_unknown[index] = cycle;
      end

      // valid and ready outputs are low in reset, pslverr excepted
      if (cycle > ResetCycles / 2 && cycle <= ResetCycles && index > 0 && control[index] !== 1'b0)
      begin
        wrong_count[index] = wrong_count[index] + 1;
        if (first_wrong[index] == 0) first_wrong[index] = cycle;
      end

      // pready may still be low in the first cycle after reset
      if (cycle > ResetCycles + 1 && idle_level[index] != 2'd2 &&
          control[index] !== idle_level[index][0] && ^control[index] !== 1'bx) begin
        wrong_count[index] = wrong_count[index] + 1;
        if (first_wrong[index] == 0) first_wrong[index] = cycle;
      end
    end

    if (cycle == 1)
      $display(
          "CHECK reset low in cycles 1 to %0d, inputs idle, outputs checked to cycle %0d",
          ResetCycles,
          ResetCycles + CheckCycles
      );
    if (cycle == ResetCycles) begin
      rst_n = 1'b1;
      rst_por_n = 1'b1;
    end
    if (cycle == ResetCycles + CheckCycles) finish_check;
  end

  task finish_check;
    begin
      for (index = NumControl - 1; index >= 0; index = index - 1) begin
        if (unknown_count[index] > 0) begin
          errors = errors + 1;
          $display("FAIL %0s: X or Z in %0d of %0d cycles after reset, first in cycle %0d",
                   port_name[index], unknown_count[index], CheckCycles, first_unknown[index]);
        end else begin
          $display("CHECK %0s: known in all %0d cycles after reset", port_name[index], CheckCycles);
        end
        if (wrong_count[index] > 0) begin
          errors = errors + 1;
          $display("FAIL %0s: not at its specified level in %0d cycles, first in cycle %0d",
                   port_name[index], wrong_count[index], first_wrong[index]);
        end
      end
      if (errors == 0) $display("PASS gls_reset");
      else $display("FAIL gls_reset (%0d errors)", errors);
      $finish;
    end
  endtask

endmodule
