`include "mpf_defs.vh"

module req_read_shadow #(
    parameter integer OWNERS = `MPF_CHASE_ENTRIES,
    parameter integer OWNER_W = `MPF_CHASE_IDX_W,
    parameter integer TAGS = `MPF_ORT_ENTRIES,
    parameter integer DRAIN = `MPF_CHASE_ENTRIES + 4
) (
    input wire clk,
    input wire rst_n,
    input wire rst_por_n,

    input wire                  s_ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    input wire                        s_xreq_valid,
    input wire                        s_xreq_ready,
    input wire [ `MPF_REQ_TYPE_W-1:0] s_xreq_type,
    input wire [      `MPF_GEN_W-1:0] s_xreq_gen,
    input wire [         OWNER_W-1:0] s_xreq_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_xreq_owner_gen,

    input wire                        s_lread_valid,
    input wire                        s_lread_ready,
    input wire [         OWNER_W-1:0] s_lread_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_lread_owner_gen,
    input wire [      `MPF_GEN_W-1:0] s_lread_gen,

    input wire                        m_word_valid,
    input wire [         OWNER_W-1:0] m_word_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] m_word_owner_gen,
    input wire                        m_rnote_valid,
    input wire [         OWNER_W-1:0] m_rnote_owner,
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

    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc,

    output wire xreq_waits,
    output wire lread_waits,
    output reg  xreq_busy,
    output reg  lread_busy,
    output wire same_owner,
    output reg  word_expected,
    output reg  note_expected,
    output wire word_note_apart,
    output reg  tag_free,
    output reg  err_count_ok,
    output reg  unmatched_count_ok,
    output reg  issue_count_ok,
    output reg  progress,
    output reg  drained
);

  localparam integer TAG_W = `MPF_L2_TAG_W;
  localparam integer INC_W = `MPF_CNT_INC_W;

  // expected answers, one per chase entry
  reg [OWNERS-1:0] expect_reg;
  reg [`MPF_CHASE_GEN_W-1:0] expect_gen_reg[0:OWNERS-1];

  // reads accepted by the l2 and not yet answered
  reg [TAGS-1:0] out_reg;
  reg [TAGS-1:0] out_stale_reg;
  reg [`MPF_PA_LINE_W-1:0] out_line_reg[0:TAGS-1];

  reg err_due_reg;
  reg unmatched_due_reg;
  reg issue_due_reg;
  reg [7:0] quiet_reg;

  wire xreq_fire = s_xreq_valid & s_xreq_ready;
  wire lread_fire = s_lread_valid & s_lread_ready;
  assign xreq_waits = rst_n & xreq_fire & (s_xreq_type == `MPF_REQ_VREAD) & (s_xreq_gen == ctx_gen);
  assign lread_waits = rst_n & lread_fire & (s_lread_gen == ctx_gen);
  assign same_owner = xreq_waits & lread_waits & (s_xreq_owner == s_lread_owner);
  assign word_note_apart = ~(m_word_valid & m_rnote_valid & (m_word_owner == m_rnote_owner));

  wire read_issue = m_l2_req_valid & m_l2_req_ready & (m_l2_req_type == `MPF_REQ_VREAD);
  wire rsp_match = m_l2_rsp_valid & rst_n & out_reg[m_l2_rsp_tag] &
      (out_line_reg[m_l2_rsp_tag] == m_l2_rsp_line);
  wire rsp_live = rsp_match & ~out_stale_reg[m_l2_rsp_tag];

  // checks against the state at the start of the cycle
  always @* begin
    xreq_busy = s_xreq_valid & (s_xreq_type == `MPF_REQ_VREAD) & (s_xreq_gen == ctx_gen) &
        expect_reg[s_xreq_owner];
    lread_busy = s_lread_valid & (s_lread_gen == ctx_gen) & expect_reg[s_lread_owner];
    word_expected = ~m_word_valid |
        (expect_reg[m_word_owner] & (expect_gen_reg[m_word_owner] == m_word_owner_gen));
    note_expected = ~m_rnote_valid |
        (expect_reg[m_rnote_owner] & (expect_gen_reg[m_rnote_owner] == m_rnote_owner_gen));
    tag_free = ~(m_l2_req_valid & (m_l2_req_type == `MPF_REQ_VREAD) & out_reg[m_l2_req_tag]);
    err_count_ok = m_cnt_inc[`MPF_CNT_DROP_L2_ERR*INC_W+:INC_W] == {{(INC_W - 1) {1'b0}}, err_due_reg};
    unmatched_count_ok = m_cnt_inc[`MPF_CNT_DROP_RSP_UNMATCHED*INC_W+:INC_W] ==
        {{(INC_W - 1) {1'b0}}, unmatched_due_reg};
    issue_count_ok = m_cnt_inc[`MPF_CNT_ISSUE_VREAD*INC_W+:INC_W] ==
        {{(INC_W - 1) {1'b0}}, issue_due_reg};
    progress = (quiet_reg < 8'd2) | ~(|expect_reg) | m_word_valid | m_rnote_valid;
    drained = (quiet_reg < DRAIN) | ~(|expect_reg);
  end

  // expectations
  always @(posedge clk) begin : p_expect
    integer w;

    if (!rst_n || s_ctx_switch) begin
      expect_reg <= {OWNERS{1'b0}};
    end else begin
      for (w = 0; w < OWNERS; w = w + 1) begin
        if (m_word_valid & (m_word_owner == w[OWNER_W-1:0])) expect_reg[w] <= 1'b0;
        if (m_rnote_valid & (m_rnote_owner == w[OWNER_W-1:0])) expect_reg[w] <= 1'b0;
      end
      if (xreq_waits) begin
        expect_reg[s_xreq_owner] <= 1'b1;
        expect_gen_reg[s_xreq_owner] <= s_xreq_owner_gen;
      end
      if (lread_waits) begin
        expect_reg[s_lread_owner] <= 1'b1;
        expect_gen_reg[s_lread_owner] <= s_lread_owner_gen;
      end
    end
  end

  // Reads at the l2. A reset by rst_n alone leaves them there, with every answer
  // due to be discarded, and only a power-on reset forgets them.
  always @(posedge clk) begin
    if (!rst_por_n) begin
      out_reg <= {TAGS{1'b0}};
      out_stale_reg <= {TAGS{1'b0}};
    end else if (!rst_n) begin
      out_stale_reg <= out_reg;
    end else begin
      if (rsp_match) out_reg[m_l2_rsp_tag] <= 1'b0;
      if (s_ctx_switch) out_stale_reg <= out_reg;
      if (read_issue) begin
        out_reg[m_l2_req_tag] <= 1'b1;
        out_stale_reg[m_l2_req_tag] <= s_ctx_switch;
        out_line_reg[m_l2_req_tag] <= m_l2_req_line;
      end
    end
  end

  // counts due in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      err_due_reg <= 1'b0;
      unmatched_due_reg <= 1'b0;
      issue_due_reg <= 1'b0;
    end else begin
      err_due_reg <= rsp_live & m_l2_rsp_error;
      unmatched_due_reg <= m_l2_rsp_valid & ~rsp_live;
      issue_due_reg <= read_issue;
    end
  end

  // cycles with no read accepted, none queued and none at the l2
  always @(posedge clk) begin
    if (!rst_n || xreq_fire || lread_fire || m_l2_req_valid || (|out_reg)) begin
      quiet_reg <= 8'd0;
    end else if (quiet_reg != 8'hff) begin
      quiet_reg <= quiet_reg + 8'd1;
    end
  end

endmodule
