`include "mpf_defs.vh"

module chase_engine_formal (
    input wire clk,
    input wire rst_n,
    input wire ctx_switch,

    input wire                                    s_valid,
    input wire [            `MPF_CHASE_IDX_W-1:0] s_entry,
    input wire [                 `MPF_WORD_W-1:0] s_word,
    input wire [                             2:0] s_offset,
    input wire [               `MPF_FUNCT3_W-1:0] s_funct3,
    input wire                                    s_hop,
    input wire [             `MPF_LINK_IDX_W-1:0] s_index,
    input wire [                  `MPF_GEN_W-1:0] s_gen,
    input wire [             `MPF_LINK_SLOTS-1:0] s_slot_valid,
    input wire [             `MPF_LINK_SLOTS-1:0] s_slot_self,
    input wire [`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] s_slot_alpha,
    input wire [ `MPF_LINK_SLOTS*`MPF_BETA_W-1:0] s_slot_beta
);

  wire                        s_ready;
  wire                        m_done_valid;
  wire [`MPF_CHASE_IDX_W-1:0] m_done_entry;
  wire                        m_done_next;
  wire [       `MPF_VA_W-1:0] m_done_va;
  wire                        m_done_va_ok;
  wire                        m_cand_valid;
  wire [       `MPF_VA_W-1:0] m_cand_va;
  wire                        m_cand_va_ok;
  wire [    `MPF_PF_ID_W-1:0] m_cand_pf_id;
  wire [      `MPF_GEN_W-1:0] m_cand_gen;
  reg                         started = 1'b0;

  mpf_chase_engine dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_switch  (ctx_switch),
      .s_valid     (s_valid),
      .s_ready     (s_ready),
      .s_entry     (s_entry),
      .s_word      (s_word),
      .s_offset    (s_offset),
      .s_funct3    (s_funct3),
      .s_hop       (s_hop),
      .s_index     (s_index),
      .s_gen       (s_gen),
      .s_slot_valid(s_slot_valid),
      .s_slot_self (s_slot_self),
      .s_slot_alpha(s_slot_alpha),
      .s_slot_beta (s_slot_beta),
      .m_done_valid(m_done_valid),
      .m_done_entry(m_done_entry),
      .m_done_next (m_done_next),
      .m_done_va   (m_done_va),
      .m_done_va_ok(m_done_va_ok),
      .m_cand_valid(m_cand_valid),
      .m_cand_va   (m_cand_va),
      .m_cand_va_ok(m_cand_va_ok),
      .m_cand_pf_id(m_cand_pf_id),
      .m_cand_gen  (m_cand_gen)
  );

  always @(posedge clk) started <= 1'b1;

  // reset in the first cycle
  always @* begin
    if (!started) assume (!rst_n);
  end

endmodule
