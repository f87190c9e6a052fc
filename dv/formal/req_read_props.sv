`include "mpf_defs.vh"

module req_read_props (
    input wire clk,
    input wire rst_n,
    input wire rst_por_n,

    input wire                  s_ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    input wire                        s_xreq_valid,
    input wire                        s_xreq_ready,
    input wire [ `MPF_REQ_TYPE_W-1:0] s_xreq_type,
    input wire [      `MPF_GEN_W-1:0] s_xreq_gen,
    input wire [`MPF_CHASE_IDX_W-1:0] s_xreq_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_xreq_owner_gen,

    input wire                        s_lread_valid,
    input wire                        s_lread_ready,
    input wire [`MPF_CHASE_IDX_W-1:0] s_lread_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_lread_owner_gen,
    input wire [      `MPF_GEN_W-1:0] s_lread_gen,

    input wire                        m_word_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] m_word_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] m_word_owner_gen,
    input wire                        m_rnote_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] m_rnote_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] m_rnote_owner_gen,

    input wire                       m_l2_req_valid,
    input wire                       m_l2_req_ready,
    input wire [`MPF_REQ_TYPE_W-1:0] m_l2_req_type,
    input wire [ `MPF_PA_LINE_W-1:0] m_l2_req_line,
    input wire [  `MPF_L2_TAG_W-1:0] m_l2_req_tag,
    input wire                       m_l2_rsp_valid,
    input wire [  `MPF_L2_TAG_W-1:0] m_l2_rsp_tag,
    input wire [ `MPF_PA_LINE_W-1:0] m_l2_rsp_line,
    input wire                       m_l2_rsp_error,

    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  wire xreq_waits;
  wire lread_waits;
  wire xreq_busy;
  wire lread_busy;
  wire same_owner;
  wire word_expected;
  wire note_expected;
  wire word_note_apart;
  wire tag_free;
  wire err_count_ok;
  wire unmatched_count_ok;
  wire issue_count_ok;
  wire progress;
  wire drained;

  req_read_shadow shadow (
      .clk               (clk),
      .rst_n             (rst_n),
      .rst_por_n         (rst_por_n),
      .s_ctx_switch      (s_ctx_switch),
      .ctx_gen           (ctx_gen),
      .s_xreq_valid      (s_xreq_valid),
      .s_xreq_ready      (s_xreq_ready),
      .s_xreq_type       (s_xreq_type),
      .s_xreq_gen        (s_xreq_gen),
      .s_xreq_owner      (s_xreq_owner),
      .s_xreq_owner_gen  (s_xreq_owner_gen),
      .s_lread_valid     (s_lread_valid),
      .s_lread_ready     (s_lread_ready),
      .s_lread_owner     (s_lread_owner),
      .s_lread_owner_gen (s_lread_owner_gen),
      .s_lread_gen       (s_lread_gen),
      .m_word_valid      (m_word_valid),
      .m_word_owner      (m_word_owner),
      .m_word_owner_gen  (m_word_owner_gen),
      .m_rnote_valid     (m_rnote_valid),
      .m_rnote_owner     (m_rnote_owner),
      .m_rnote_owner_gen (m_rnote_owner_gen),
      .m_l2_req_valid    (m_l2_req_valid),
      .m_l2_req_ready    (m_l2_req_ready),
      .m_l2_req_type     (m_l2_req_type),
      .m_l2_req_line     (m_l2_req_line),
      .m_l2_req_tag      (m_l2_req_tag),
      .m_l2_rsp_valid    (m_l2_rsp_valid),
      .m_l2_rsp_tag      (m_l2_rsp_tag),
      .m_l2_rsp_line     (m_l2_rsp_line),
      .m_l2_rsp_error    (m_l2_rsp_error),
      .m_cnt_inc         (m_cnt_inc),
      .xreq_waits        (xreq_waits),
      .lread_waits       (lread_waits),
      .xreq_busy         (xreq_busy),
      .lread_busy        (lread_busy),
      .same_owner        (same_owner),
      .word_expected     (word_expected),
      .note_expected     (note_expected),
      .word_note_apart   (word_note_apart),
      .tag_free          (tag_free),
      .err_count_ok      (err_count_ok),
      .unmatched_count_ok(unmatched_count_ok),
      .issue_count_ok    (issue_count_ok),
      .progress          (progress),
      .drained           (drained)
  );

  // environment
  m_xreq_idle :
  assume property (@(posedge clk) disable iff (!rst_n) !xreq_busy);
  m_lread_idle :
  assume property (@(posedge clk) disable iff (!rst_n) !lread_busy);
  m_owner_apart :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_xreq_valid && s_lread_valid |-> s_xreq_owner != s_lread_owner);

  // one answer per read
  a_word_expected :
  assert property (@(posedge clk) disable iff (!rst_n) word_expected);
  a_note_expected :
  assert property (@(posedge clk) disable iff (!rst_n) note_expected);
  a_word_note_apart :
  assert property (@(posedge clk) disable iff (!rst_n) word_note_apart);
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) progress);
  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) drained);

  // one read per tag, every answer counted once
  a_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free);
  a_err_count :
  assert property (@(posedge clk) disable iff (!rst_n) err_count_ok);
  a_unmatched_count :
  assert property (@(posedge clk) disable iff (!rst_n) unmatched_count_ok);
  a_issue_count :
  assert property (@(posedge clk) disable iff (!rst_n) issue_count_ok);

endmodule

bind mpf_req req_read_props u_req_read_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .rst_por_n        (rst_por_n),
    .s_ctx_switch     (s_ctx_switch),
    .ctx_gen          (ctx_gen),
    .s_xreq_valid     (s_xreq_valid),
    .s_xreq_ready     (s_xreq_ready),
    .s_xreq_type      (s_xreq_type),
    .s_xreq_gen       (s_xreq_gen),
    .s_xreq_owner     (s_xreq_owner),
    .s_xreq_owner_gen (s_xreq_owner_gen),
    .s_lread_valid    (s_lread_valid),
    .s_lread_ready    (s_lread_ready),
    .s_lread_owner    (s_lread_owner),
    .s_lread_owner_gen(s_lread_owner_gen),
    .s_lread_gen      (s_lread_gen),
    .m_word_valid     (m_word_valid),
    .m_word_owner     (m_word_owner),
    .m_word_owner_gen (m_word_owner_gen),
    .m_rnote_valid    (m_rnote_valid),
    .m_rnote_owner    (m_rnote_owner),
    .m_rnote_owner_gen(m_rnote_owner_gen),
    .m_l2_req_valid   (m_l2_req_valid),
    .m_l2_req_ready   (m_l2_req_ready),
    .m_l2_req_type    (m_l2_req_type),
    .m_l2_req_line    (m_l2_req_line),
    .m_l2_req_tag     (m_l2_req_tag),
    .m_l2_rsp_valid   (m_l2_rsp_valid),
    .m_l2_rsp_tag     (m_l2_rsp_tag),
    .m_l2_rsp_line    (m_l2_rsp_line),
    .m_l2_rsp_error   (m_l2_rsp_error),
    .m_cnt_inc        (m_cnt_inc)
);
