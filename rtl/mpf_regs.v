`include "mpf_defs.vh"

module mpf_regs (
    input wire clk,
    input wire rst_n,

    // apb4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`MPF_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // control fields
    output wire                              ctrl_en,
    output wire                              ctrl_stride_en,
    output wire                              ctrl_direct_en,
    output wire                              ctrl_runahead_en,
    output wire                              ctrl_hop_en,
    output wire                              ctrl_l1_en,
    output wire [              `MPF_K_W-1:0] ctrl_k_max,
    output wire [              `MPF_D_W-1:0] ctrl_d,
    output wire [            `MPF_HOP_W-1:0] ctrl_hop_limit,
    output wire [`MPF_ACC_LINK_THRESH_W-1:0] ctrl_link_thresh,
    output wire [     `MPF_ACC_THRESH_W-1:0] ctrl_low_thresh,
    output wire [     `MPF_ACC_THRESH_W-1:0] ctrl_high_thresh,
    output wire [   `MPF_ACC_REENABLE_W-1:0] ctrl_reenable,

    // status
    input wire [  `MPF_K_W-1:0] status_k_limit,
    input wire [  `MPF_D_W-1:0] status_d_limit,
    input wire [`MPF_GEN_W-1:0] status_gen,
    input wire [`MPF_TGEN_W-1:0] status_tgen,

    // event counts from every unit
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_dep,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_stride,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_link,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_chase,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_xlat,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_req,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_acc
);

endmodule
