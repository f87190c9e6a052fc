`include "mpf_defs.vh"

module mpf_xlat (
    input wire clk,
    input wire rst_n,

    // control
    input wire ctrl_en,
    input wire ctrl_stride_en,
    input wire ctrl_direct_en,
    input wire ctrl_chase_en,
    input wire ctrl_l1_en,

    // context
    input  wire                   ctx_switch,
    input  wire [ `MPF_GEN_W-1:0] ctx_gen,
    input  wire [`MPF_ASID_W-1:0] s_ctx_asid,
    input  wire                   s_ctx_xlat_en,
    input  wire                   s_ctx_flush,
    output wire                   m_flush,
    output wire [`MPF_TGEN_W-1:0] m_tgen,

    // value read candidates from the chain tracker
    input wire                         s_vread_valid,
    input wire [        `MPF_VA_W-1:0] s_vread_va,
    input wire                         s_vread_va_ok,
    input wire [    `MPF_FUNCT3_W-1:0] s_vread_funct3,
    input wire [ `MPF_CHASE_IDX_W-1:0] s_vread_owner,
    input wire [ `MPF_CHASE_GEN_W-1:0] s_vread_owner_gen,
    input wire [       `MPF_GEN_W-1:0] s_vread_gen,

    // chase consumer candidates
    input wire                    s_chase_valid,
    input wire [   `MPF_VA_W-1:0] s_chase_va,
    input wire                    s_chase_va_ok,
    input wire [`MPF_PF_ID_W-1:0] s_chase_pf_id,
    input wire [  `MPF_GEN_W-1:0] s_chase_gen,

    // direct candidates, one lane per link bank
    input wire [                `MPF_REC_LANES-1:0] s_direct_valid,
    input wire [  `MPF_REC_LANES*`MPF_VA_W-1:0]     s_direct_va,
    input wire [                `MPF_REC_LANES-1:0] s_direct_va_ok,
    input wire [`MPF_REC_LANES*`MPF_PF_ID_W-1:0]    s_direct_pf_id,
    input wire [  `MPF_REC_LANES*`MPF_GEN_W-1:0]    s_direct_gen,

    // stride candidates
    input wire                    s_stride_valid,
    input wire [   `MPF_VA_W-1:0] s_stride_va,
    input wire                    s_stride_va_ok,
    input wire [`MPF_PF_ID_W-1:0] s_stride_pf_id,
    input wire [  `MPF_GEN_W-1:0] s_stride_gen,

    // link disable lookup in the accuracy monitor, answered in the same cycle
    output wire [`MPF_PF_ID_W-1:0] m_dis_pf_id,
    input  wire                    s_dis_disabled,

    // walks toward the L2 TLB
    output wire                     m_tlb_req_valid,
    input  wire                     m_tlb_req_ready,
    output wire [`MPF_TLB_ID_W-1:0] m_tlb_req_id,
    output wire [  `MPF_VPN_W-1:0] m_tlb_req_vpn,
    output wire [ `MPF_ASID_W-1:0] m_tlb_req_asid,
    input  wire                     m_tlb_rsp_valid,
    output wire                     m_tlb_rsp_ready,
    input  wire [`MPF_TLB_ID_W-1:0] m_tlb_rsp_id,
    input  wire [  `MPF_VPN_W-1:0] m_tlb_rsp_vpn,
    input  wire [ `MPF_ASID_W-1:0] m_tlb_rsp_asid,
    input  wire [  `MPF_PPN_W-1:0] m_tlb_rsp_ppn,
    input  wire                     m_tlb_rsp_fault,
    input  wire                     m_tlb_rsp_r,
    input  wire                     m_tlb_rsp_x,
    input  wire                     m_tlb_rsp_u,
    input  wire                     m_tlb_rsp_cacheable,

    // translated requests
    output wire                         m_xreq_valid,
    input  wire                         m_xreq_ready,
    output wire [  `MPF_REQ_TYPE_W-1:0] m_xreq_type,
    output wire [   `MPF_PA_LINE_W-1:0] m_xreq_pa_line,
    output wire [   `MPF_VA_LINE_W-1:0] m_xreq_va_line,
    output wire [                  2:0] m_xreq_word,
    output wire [     `MPF_PF_ID_W-1:0] m_xreq_pf_id,
    output wire [       `MPF_GEN_W-1:0] m_xreq_gen,
    output wire [      `MPF_TGEN_W-1:0] m_xreq_tgen,
    output wire [ `MPF_CHASE_IDX_W-1:0] m_xreq_owner,
    output wire [ `MPF_CHASE_GEN_W-1:0] m_xreq_owner_gen,

    // drop notices for value reads
    output wire                         m_xnote_valid,
    output wire [ `MPF_CHASE_IDX_W-1:0] m_xnote_owner,
    output wire [ `MPF_CHASE_GEN_W-1:0] m_xnote_owner_gen,
    output wire [      `MPF_NOTE_W-1:0] m_xnote_reason,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

endmodule
