`include "mpf_defs.vh"

module chase_entry_formal (
    input wire clk,
    input wire rst_n,

    input wire [`MPF_HOP_W-1:0] ctrl_hop_limit,
    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    input wire [                             `MPF_REC_LANES-1:0] s_alloc_valid,
    input wire [           `MPF_REC_LANES*`MPF_ALLOC_KIND_W-1:0] s_alloc_kind,
    input wire [             `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_alloc_index,
    input wire [                  `MPF_REC_LANES*`MPF_GEN_W-1:0] s_alloc_gen,
    input wire [                   `MPF_REC_LANES*`MPF_VA_W-1:0] s_alloc_va,
    input wire [                             `MPF_REC_LANES-1:0] s_alloc_va_ok,
    input wire [               `MPF_REC_LANES*`MPF_FUNCT3_W-1:0] s_alloc_funct3,
    input wire [             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] s_alloc_slot_valid,
    input wire [             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] s_alloc_slot_self,
    input wire [`MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] s_alloc_slot_alpha,
    input wire [ `MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_BETA_W-1:0] s_alloc_slot_beta,

    input wire [                `MPF_REC_LANES-1:0] s_probe_valid,
    input wire [`MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_probe_index,
    input wire [ `MPF_REC_LANES*`MPF_VA_LINE_W-1:0] s_probe_line,
    input wire [`MPF_REC_LANES*`MPF_LINE_OFF_W-1:0] s_probe_offset,
    input wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0] s_probe_gen,

    input wire m_lread_ready,

    input wire                        s_word_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] s_word_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_word_owner_gen,
    input wire [     `MPF_WORD_W-1:0] s_word_data,
    input wire                        s_xnote_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] s_xnote_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_xnote_owner_gen,
    input wire [     `MPF_NOTE_W-1:0] s_xnote_reason,
    input wire                        s_rnote_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] s_rnote_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_rnote_owner_gen,
    input wire [     `MPF_NOTE_W-1:0] s_rnote_reason
);

  wire [                `MPF_CHASE_ENTRIES-1:0] m_hop_valid;
  wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0] m_hop_index;
  wire                                          m_cevt_valid;
  wire [                   `MPF_LINK_IDX_W-1:0] m_cevt_index;
  wire [                       `MPF_CEVT_W-1:0] m_cevt_kind;
  wire                                          m_vread_valid;
  wire [                         `MPF_VA_W-1:0] m_vread_va;
  wire                                          m_vread_va_ok;
  wire [                     `MPF_FUNCT3_W-1:0] m_vread_funct3;
  wire [                  `MPF_CHASE_IDX_W-1:0] m_vread_owner;
  wire [                  `MPF_CHASE_GEN_W-1:0] m_vread_owner_gen;
  wire [                        `MPF_GEN_W-1:0] m_vread_gen;
  wire                                          m_cand_valid;
  wire [                         `MPF_VA_W-1:0] m_cand_va;
  wire                                          m_cand_va_ok;
  wire [                      `MPF_PF_ID_W-1:0] m_cand_pf_id;
  wire [                        `MPF_GEN_W-1:0] m_cand_gen;
  wire                                          m_lread_valid;
  wire [                    `MPF_VA_LINE_W-1:0] m_lread_line;
  wire [                                   2:0] m_lread_word;
  wire [                  `MPF_CHASE_IDX_W-1:0] m_lread_owner;
  wire [                  `MPF_CHASE_GEN_W-1:0] m_lread_owner_gen;
  wire [                        `MPF_GEN_W-1:0] m_lread_gen;
  wire [       `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc;

  reg                                           started = 1'b0;

  mpf_chase dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_hop_limit    (ctrl_hop_limit),
      .ctx_switch        (ctx_switch),
      .ctx_gen           (ctx_gen),
      .s_alloc_valid     (s_alloc_valid),
      .s_alloc_kind      (s_alloc_kind),
      .s_alloc_index     (s_alloc_index),
      .s_alloc_gen       (s_alloc_gen),
      .s_alloc_va        (s_alloc_va),
      .s_alloc_va_ok     (s_alloc_va_ok),
      .s_alloc_funct3    (s_alloc_funct3),
      .s_alloc_slot_valid(s_alloc_slot_valid),
      .s_alloc_slot_self (s_alloc_slot_self),
      .s_alloc_slot_alpha(s_alloc_slot_alpha),
      .s_alloc_slot_beta (s_alloc_slot_beta),
      .s_probe_valid     (s_probe_valid),
      .s_probe_index     (s_probe_index),
      .s_probe_line      (s_probe_line),
      .s_probe_offset    (s_probe_offset),
      .s_probe_gen       (s_probe_gen),
      .m_hop_valid       (m_hop_valid),
      .m_hop_index       (m_hop_index),
      .m_cevt_valid      (m_cevt_valid),
      .m_cevt_index      (m_cevt_index),
      .m_cevt_kind       (m_cevt_kind),
      .m_vread_valid     (m_vread_valid),
      .m_vread_va        (m_vread_va),
      .m_vread_va_ok     (m_vread_va_ok),
      .m_vread_funct3    (m_vread_funct3),
      .m_vread_owner     (m_vread_owner),
      .m_vread_owner_gen (m_vread_owner_gen),
      .m_vread_gen       (m_vread_gen),
      .m_cand_valid      (m_cand_valid),
      .m_cand_va         (m_cand_va),
      .m_cand_va_ok      (m_cand_va_ok),
      .m_cand_pf_id      (m_cand_pf_id),
      .m_cand_gen        (m_cand_gen),
      .m_lread_valid     (m_lread_valid),
      .m_lread_ready     (m_lread_ready),
      .m_lread_line      (m_lread_line),
      .m_lread_word      (m_lread_word),
      .m_lread_owner     (m_lread_owner),
      .m_lread_owner_gen (m_lread_owner_gen),
      .m_lread_gen       (m_lread_gen),
      .s_word_valid      (s_word_valid),
      .s_word_owner      (s_word_owner),
      .s_word_owner_gen  (s_word_owner_gen),
      .s_word_data       (s_word_data),
      .s_xnote_valid     (s_xnote_valid),
      .s_xnote_owner     (s_xnote_owner),
      .s_xnote_owner_gen (s_xnote_owner_gen),
      .s_xnote_reason    (s_xnote_reason),
      .s_rnote_valid     (s_rnote_valid),
      .s_rnote_owner     (s_rnote_owner),
      .s_rnote_owner_gen (s_rnote_owner_gen),
      .s_rnote_reason    (s_rnote_reason),
      .m_cnt_inc         (m_cnt_inc)
  );

  always @(posedge clk) started <= 1'b1;

  // reset in the first cycle
  always @* begin
    if (!started) assume (!rst_n);
  end

endmodule
