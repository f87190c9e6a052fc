`include "mpf_defs.vh"

module chase_entry_props #(
    parameter integer ENTRY_CHECKS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    input wire [                  `MPF_REC_LANES-1:0] s_alloc_valid,
    input wire [`MPF_REC_LANES*`MPF_ALLOC_KIND_W-1:0] s_alloc_kind,
    input wire [  `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_alloc_index,
    input wire [       `MPF_REC_LANES*`MPF_GEN_W-1:0] s_alloc_gen,

    input wire [                `MPF_CHASE_ENTRIES-1:0] m_hop_valid,
    input wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0] m_hop_index,

    input wire                        m_vread_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] m_vread_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] m_vread_owner_gen,
    input wire                        m_lread_valid,
    input wire                        m_lread_ready,
    input wire [`MPF_CHASE_IDX_W-1:0] m_lread_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] m_lread_owner_gen,

    input wire                        s_word_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] s_word_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_word_owner_gen,
    input wire                        s_xnote_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] s_xnote_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_xnote_owner_gen,
    input wire                        s_rnote_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] s_rnote_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_rnote_owner_gen,

    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  wire word_known;
  wire xnote_known;
  wire rnote_known;
  wire answers_apart;
  wire lanes_apart;
  wire gen_steady;
  wire hop_unique;
  wire hop_born;
  wire alloc_count_ok;
  wire vread_owner_free;
  wire lread_owner_free;
  wire reads_apart;

  chase_entry_shadow shadow (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_switch       (ctx_switch),
      .ctx_gen          (ctx_gen),
      .s_alloc_valid    (s_alloc_valid),
      .s_alloc_kind     (s_alloc_kind),
      .s_alloc_index    (s_alloc_index),
      .s_alloc_gen      (s_alloc_gen),
      .m_hop_valid      (m_hop_valid),
      .m_hop_index      (m_hop_index),
      .m_vread_valid    (m_vread_valid),
      .m_vread_owner    (m_vread_owner),
      .m_vread_owner_gen(m_vread_owner_gen),
      .m_lread_valid    (m_lread_valid),
      .m_lread_ready    (m_lread_ready),
      .m_lread_owner    (m_lread_owner),
      .m_lread_owner_gen(m_lread_owner_gen),
      .s_word_valid     (s_word_valid),
      .s_word_owner     (s_word_owner),
      .s_word_owner_gen (s_word_owner_gen),
      .s_xnote_valid    (s_xnote_valid),
      .s_xnote_owner    (s_xnote_owner),
      .s_xnote_owner_gen(s_xnote_owner_gen),
      .s_rnote_valid    (s_rnote_valid),
      .s_rnote_owner    (s_rnote_owner),
      .s_rnote_owner_gen(s_rnote_owner_gen),
      .m_cnt_inc        (m_cnt_inc),
      .word_known       (word_known),
      .xnote_known      (xnote_known),
      .rnote_known      (rnote_known),
      .answers_apart    (answers_apart),
      .lanes_apart      (lanes_apart),
      .gen_steady       (gen_steady),
      .hop_unique       (hop_unique),
      .hop_born         (hop_born),
      .alloc_count_ok   (alloc_count_ok),
      .vread_owner_free (vread_owner_free),
      .lread_owner_free (lread_owner_free),
      .reads_apart      (reads_apart)
  );

  // environment
  m_gen_steady :
  assume property (@(posedge clk) disable iff (!rst_n) gen_steady);
  m_lanes_apart :
  assume property (@(posedge clk) disable iff (!rst_n) lanes_apart);
  m_word_known :
  assume property (@(posedge clk) disable iff (!rst_n) word_known);
  m_xnote_known :
  assume property (@(posedge clk) disable iff (!rst_n) xnote_known);
  m_rnote_known :
  assume property (@(posedge clk) disable iff (!rst_n) rnote_known);
  m_answers_apart :
  assume property (@(posedge clk) disable iff (!rst_n) answers_apart);

  // The lifetime proof keeps the environment above and leaves these to the entry proof.
  if (ENTRY_CHECKS != 0) begin : g_entry
    // one hop entry per producer, one entry per allocation
    a_hop_unique :
    assert property (@(posedge clk) disable iff (!rst_n) hop_unique);
    a_hop_born :
    assert property (@(posedge clk) disable iff (!rst_n) hop_born);
    a_alloc_count :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_count_ok);

    // one read out per entry
    a_vread_owner_free :
    assert property (@(posedge clk) disable iff (!rst_n) vread_owner_free);
    a_lread_owner_free :
    assert property (@(posedge clk) disable iff (!rst_n) lread_owner_free);
    a_reads_apart :
    assert property (@(posedge clk) disable iff (!rst_n) reads_apart);
  end

endmodule

`ifndef MPF_ENTRY_CHECKS
`define MPF_ENTRY_CHECKS 1
`endif

bind mpf_chase chase_entry_props #(
    .ENTRY_CHECKS(`MPF_ENTRY_CHECKS)
) u_chase_entry_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctx_switch       (ctx_switch),
    .ctx_gen          (ctx_gen),
    .s_alloc_valid    (s_alloc_valid),
    .s_alloc_kind     (s_alloc_kind),
    .s_alloc_index    (s_alloc_index),
    .s_alloc_gen      (s_alloc_gen),
    .m_hop_valid      (m_hop_valid),
    .m_hop_index      (m_hop_index),
    .m_vread_valid    (m_vread_valid),
    .m_vread_owner    (m_vread_owner),
    .m_vread_owner_gen(m_vread_owner_gen),
    .m_lread_valid    (m_lread_valid),
    .m_lread_ready    (m_lread_ready),
    .m_lread_owner    (m_lread_owner),
    .m_lread_owner_gen(m_lread_owner_gen),
    .s_word_valid     (s_word_valid),
    .s_word_owner     (s_word_owner),
    .s_word_owner_gen (s_word_owner_gen),
    .s_xnote_valid    (s_xnote_valid),
    .s_xnote_owner    (s_xnote_owner),
    .s_xnote_owner_gen(s_xnote_owner_gen),
    .s_rnote_valid    (s_rnote_valid),
    .s_rnote_owner    (s_rnote_owner),
    .s_rnote_owner_gen(s_rnote_owner_gen),
    .m_cnt_inc        (m_cnt_inc)
);
