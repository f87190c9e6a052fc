`include "mpf_defs.vh"

module chase_engine_props (
    input wire clk,
    input wire rst_n,
    input wire ctx_switch,

    input wire s_valid,
    input wire s_ready,
    input wire m_done_valid
);

  wire stall_ok;
  wire pass_ok;
  wire done_known;

  chase_engine_shadow shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_switch  (ctx_switch),
      .s_valid     (s_valid),
      .s_ready     (s_ready),
      .m_done_valid(m_done_valid),
      .stall_ok    (stall_ok),
      .pass_ok     (pass_ok),
      .done_known  (done_known)
  );

  // engine time bounds
  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall_ok);
  a_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_ok);
  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) done_known);

endmodule

bind mpf_chase_engine chase_engine_props u_chase_engine_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctx_switch  (ctx_switch),
    .s_valid     (s_valid),
    .s_ready     (s_ready),
    .m_done_valid(m_done_valid)
);
