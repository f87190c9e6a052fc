`include "mpf_defs.vh"

module mpf_acc (
    input wire clk,
    input wire rst_n,

    // control
    input wire [               `MPF_K_W-1:0] ctrl_k_max,
    input wire [               `MPF_D_W-1:0] ctrl_d,
    input wire [`MPF_ACC_LINK_THRESH_W-1:0] ctrl_link_thresh,
    input wire [     `MPF_ACC_THRESH_W-1:0] ctrl_low_thresh,
    input wire [     `MPF_ACC_THRESH_W-1:0] ctrl_high_thresh,
    input wire [  `MPF_ACC_REENABLE_W-1:0] ctrl_reenable,

    // issue events
    input wire                        s_issue_valid,
    input wire [`MPF_REQ_TYPE_W-1:0] s_issue_type,
    input wire [   `MPF_PF_ID_W-1:0] s_issue_pf_id,

    // demand-hit feedback
    input wire                     s_fb_l1_valid,
    input wire [`MPF_PF_ID_W-1:0] s_fb_l1_pf_id,
    input wire                     s_fb_l2_valid,
    input wire [`MPF_PF_ID_W-1:0] s_fb_l2_pf_id,

    // link disable lookup, answered in the same cycle
    input  wire [`MPF_PF_ID_W-1:0] s_dis_pf_id,
    output wire                    s_dis_disabled,

    // throttle
    output wire [`MPF_K_W-1:0] m_k_limit,
    output wire [`MPF_D_W-1:0] m_d_limit,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

endmodule
