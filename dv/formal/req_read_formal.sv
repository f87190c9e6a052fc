`include "mpf_defs.vh"

module req_read_formal #(
    parameter integer PROGRESS = 0
) (
    input wire clk,
    input wire rst_n,
    input wire rst_por_n,

    input wire                   s_ctx_switch,
    input wire [ `MPF_GEN_W-1:0] ctx_gen,
    input wire                   xlat_flush,
    input wire [`MPF_TGEN_W-1:0] xlat_tgen,

    input wire                        s_xreq_valid,
    input wire [ `MPF_REQ_TYPE_W-1:0] s_xreq_type,
    input wire [  `MPF_PA_LINE_W-1:0] s_xreq_pa_line,
    input wire [  `MPF_VA_LINE_W-1:0] s_xreq_va_line,
    input wire [                 2:0] s_xreq_word,
    input wire [    `MPF_PF_ID_W-1:0] s_xreq_pf_id,
    input wire [      `MPF_GEN_W-1:0] s_xreq_gen,
    input wire [     `MPF_TGEN_W-1:0] s_xreq_tgen,
    input wire [`MPF_CHASE_IDX_W-1:0] s_xreq_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_xreq_owner_gen,

    input wire                        s_lread_valid,
    input wire [  `MPF_VA_LINE_W-1:0] s_lread_line,
    input wire [                 2:0] s_lread_word,
    input wire [`MPF_CHASE_IDX_W-1:0] s_lread_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_lread_owner_gen,
    input wire [      `MPF_GEN_W-1:0] s_lread_gen,

    input wire                      m_l2_req_ready,
    input wire                      m_l2_rsp_valid,
    input wire [ `MPF_L2_TAG_W-1:0] m_l2_rsp_tag,
    input wire [`MPF_PA_LINE_W-1:0] m_l2_rsp_line,
    input wire [   `MPF_LINE_W-1:0] m_l2_rsp_data,
    input wire                      m_l2_rsp_error
);

  wire                                   s_xreq_ready;
  wire                                   s_lread_ready;
  wire                                   m_word_valid;
  wire [           `MPF_CHASE_IDX_W-1:0] m_word_owner;
  wire [           `MPF_CHASE_GEN_W-1:0] m_word_owner_gen;
  wire [                `MPF_WORD_W-1:0] m_word_data;
  wire                                   m_rnote_valid;
  wire [           `MPF_CHASE_IDX_W-1:0] m_rnote_owner;
  wire [           `MPF_CHASE_GEN_W-1:0] m_rnote_owner_gen;
  wire [                `MPF_NOTE_W-1:0] m_rnote_reason;
  wire                                   m_l2_req_valid;
  wire [            `MPF_REQ_TYPE_W-1:0] m_l2_req_type;
  wire [             `MPF_PA_LINE_W-1:0] m_l2_req_line;
  wire [              `MPF_L2_TAG_W-1:0] m_l2_req_tag;
  wire [               `MPF_PF_ID_W-1:0] m_l2_req_pf_id;
  wire                                   m_l2_rsp_ready;
  wire                                   m_issue_valid;
  wire [            `MPF_REQ_TYPE_W-1:0] m_issue_type;
  wire [               `MPF_PF_ID_W-1:0] m_issue_pf_id;
  wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc;

  wire                                   xreq_waits;
  wire                                   lread_waits;
  wire                                   xreq_busy;
  wire                                   lread_busy;
  wire                                   same_owner;
  wire                                   word_expected;
  wire                                   note_expected;
  wire                                   word_note_apart;
  wire                                   tag_free;
  wire                                   err_count_ok;
  wire                                   unmatched_count_ok;
  wire                                   issue_count_ok;
  wire                                   progress;
  wire                                   drained;
  reg                                    started = 1'b0;

  mpf_req dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_por_n        (rst_por_n),
      .s_ctx_switch     (s_ctx_switch),
      .ctx_gen          (ctx_gen),
      .xlat_flush       (xlat_flush),
      .xlat_tgen        (xlat_tgen),
      .s_xreq_valid     (s_xreq_valid),
      .s_xreq_ready     (s_xreq_ready),
      .s_xreq_type      (s_xreq_type),
      .s_xreq_pa_line   (s_xreq_pa_line),
      .s_xreq_va_line   (s_xreq_va_line),
      .s_xreq_word      (s_xreq_word),
      .s_xreq_pf_id     (s_xreq_pf_id),
      .s_xreq_gen       (s_xreq_gen),
      .s_xreq_tgen      (s_xreq_tgen),
      .s_xreq_owner     (s_xreq_owner),
      .s_xreq_owner_gen (s_xreq_owner_gen),
      .s_lread_valid    (s_lread_valid),
      .s_lread_ready    (s_lread_ready),
      .s_lread_line     (s_lread_line),
      .s_lread_word     (s_lread_word),
      .s_lread_owner    (s_lread_owner),
      .s_lread_owner_gen(s_lread_owner_gen),
      .s_lread_gen      (s_lread_gen),
      .m_word_valid     (m_word_valid),
      .m_word_owner     (m_word_owner),
      .m_word_owner_gen (m_word_owner_gen),
      .m_word_data      (m_word_data),
      .m_rnote_valid    (m_rnote_valid),
      .m_rnote_owner    (m_rnote_owner),
      .m_rnote_owner_gen(m_rnote_owner_gen),
      .m_rnote_reason   (m_rnote_reason),
      .m_l2_req_valid   (m_l2_req_valid),
      .m_l2_req_ready   (m_l2_req_ready),
      .m_l2_req_type    (m_l2_req_type),
      .m_l2_req_line    (m_l2_req_line),
      .m_l2_req_tag     (m_l2_req_tag),
      .m_l2_req_pf_id   (m_l2_req_pf_id),
      .m_l2_rsp_valid   (m_l2_rsp_valid),
      .m_l2_rsp_ready   (m_l2_rsp_ready),
      .m_l2_rsp_tag     (m_l2_rsp_tag),
      .m_l2_rsp_line    (m_l2_rsp_line),
      .m_l2_rsp_data    (m_l2_rsp_data),
      .m_l2_rsp_error   (m_l2_rsp_error),
      .m_issue_valid    (m_issue_valid),
      .m_issue_type     (m_issue_type),
      .m_issue_pf_id    (m_issue_pf_id),
      .m_cnt_inc        (m_cnt_inc)
  );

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

  always @(posedge clk) started <= 1'b1;

  // A chase entry sends its next read only after the answer to its last one,
  // because an entry freed with its read out is drained before reuse.
  always @* begin
    if (!started) assume (!rst_n && !rst_por_n);
    if (started) assume (rst_por_n);
    if (rst_n) assume (!xreq_busy);
    if (rst_n) assume (!lread_busy);
    if (rst_n && s_xreq_valid && s_lread_valid) assume (s_xreq_owner != s_lread_owner);
  end

  always @* begin
    if (rst_n && PROGRESS == 0) begin
      assert (word_expected);
      assert (note_expected);
      assert (word_note_apart);
      assert (tag_free);
      assert (err_count_ok);
      assert (unmatched_count_ok);
      assert (issue_count_ok);
    end
    if (rst_n && PROGRESS != 0) assert (progress);
  end

endmodule
