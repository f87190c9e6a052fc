`include "mpf_defs.vh"

module mpf_req (
    input wire clk,
    input wire rst_n,

    // context
    input wire                   ctx_switch,
    input wire [ `MPF_GEN_W-1:0] ctx_gen,
    input wire                   xlat_flush,
    input wire [`MPF_TGEN_W-1:0] xlat_tgen,

    // translated requests
    input  wire                         s_xreq_valid,
    output wire                         s_xreq_ready,
    input  wire [  `MPF_REQ_TYPE_W-1:0] s_xreq_type,
    input  wire [   `MPF_PA_LINE_W-1:0] s_xreq_pa_line,
    input  wire [   `MPF_VA_LINE_W-1:0] s_xreq_va_line,
    input  wire [                  2:0] s_xreq_word,
    input  wire [     `MPF_PF_ID_W-1:0] s_xreq_pf_id,
    input  wire [       `MPF_GEN_W-1:0] s_xreq_gen,
    input  wire [      `MPF_TGEN_W-1:0] s_xreq_tgen,
    input  wire [ `MPF_CHASE_IDX_W-1:0] s_xreq_owner,
    input  wire [ `MPF_CHASE_GEN_W-1:0] s_xreq_owner_gen,

    // reads served locally for coalesced chase entries
    input  wire                         s_lread_valid,
    output wire                         s_lread_ready,
    input  wire [   `MPF_VA_LINE_W-1:0] s_lread_line,
    input  wire [                  2:0] s_lread_word,
    input  wire [ `MPF_CHASE_IDX_W-1:0] s_lread_owner,
    input  wire [ `MPF_CHASE_GEN_W-1:0] s_lread_owner_gen,
    input  wire [       `MPF_GEN_W-1:0] s_lread_gen,

    // words and notices toward the chain tracker
    output wire                         m_word_valid,
    output wire [ `MPF_CHASE_IDX_W-1:0] m_word_owner,
    output wire [ `MPF_CHASE_GEN_W-1:0] m_word_owner_gen,
    output wire [      `MPF_WORD_W-1:0] m_word_data,
    output wire                         m_rnote_valid,
    output wire [ `MPF_CHASE_IDX_W-1:0] m_rnote_owner,
    output wire [ `MPF_CHASE_GEN_W-1:0] m_rnote_owner_gen,
    output wire [      `MPF_NOTE_W-1:0] m_rnote_reason,

    // L2 request channel
    output wire                        m_l2_req_valid,
    input  wire                        m_l2_req_ready,
    output wire [ `MPF_REQ_TYPE_W-1:0] m_l2_req_type,
    output wire [  `MPF_PA_LINE_W-1:0] m_l2_req_line,
    output wire [   `MPF_L2_TAG_W-1:0] m_l2_req_tag,
    output wire [    `MPF_PF_ID_W-1:0] m_l2_req_pf_id,
    input  wire                        m_l2_rsp_valid,
    output wire                        m_l2_rsp_ready,
    input  wire [   `MPF_L2_TAG_W-1:0] m_l2_rsp_tag,
    input  wire [  `MPF_PA_LINE_W-1:0] m_l2_rsp_line,
    input  wire [     `MPF_LINE_W-1:0] m_l2_rsp_data,
    input  wire                        m_l2_rsp_error,

    // issue events toward the accuracy monitor
    output wire                         m_issue_valid,
    output wire [  `MPF_REQ_TYPE_W-1:0] m_issue_type,
    output wire [     `MPF_PF_ID_W-1:0] m_issue_pf_id,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

endmodule
