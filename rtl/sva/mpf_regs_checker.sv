`include "mpf_defs.vh"

module mpf_regs_checker (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [`MPF_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [               31:0] s_apb_pwdata,
    input logic [                3:0] s_apb_pstrb,
    input logic                       s_apb_pready,
    input logic [               31:0] s_apb_prdata,
    input logic                       s_apb_pslverr,
    input logic [       `MPF_K_W-1:0] ctrl_k_max,
    input logic [       `MPF_D_W-1:0] ctrl_d,
    input logic [     `MPF_HOP_W-1:0] ctrl_hop_limit
);

  logic out_of_reset_reg;

  always_ff @(posedge clk) out_of_reset_reg <= rst_n;

  // slave side
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_pready && s_apb_psel && s_apb_penable);

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_reg && s_apb_psel && s_apb_penable |-> s_apb_pready);

  a_error_reads_zero :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_prdata == 32'h0);

  // master side
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_wait_holds_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));

  // clamped limits
  a_k_max_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_k_max >= 1 && ctrl_k_max <= `MPF_K_MAX);

  a_d_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_d >= 1 && ctrl_d <= `MPF_D_MAX);

  a_hop_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_hop_limit >= 1 && ctrl_hop_limit <= `MPF_HOP_MAX);

endmodule

bind mpf_regs mpf_regs_checker u_mpf_regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pstrb   (s_apb_pstrb),
    .s_apb_pready  (s_apb_pready),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pslverr (s_apb_pslverr),
    .ctrl_k_max    (ctrl_k_max),
    .ctrl_d        (ctrl_d),
    .ctrl_hop_limit(ctrl_hop_limit)
);
