`include "mpf_defs.vh"

module mpf_link (
    input wire clk,
    input wire rst_n,

    // control
    input wire                  ctrl_direct_en,
    input wire                  ctrl_runahead_en,
    input wire                  ctrl_hop_en,
    input wire [   `MPF_K_W-1:0] ctrl_k_limit,
    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // records
    input wire [                 `MPF_REC_LANES-1:0] s_rec_valid,
    input wire [    `MPF_REC_LANES*`MPF_HASH_W-1:0]  s_rec_hash,
    input wire [      `MPF_REC_LANES*`MPF_VA_W-1:0]  s_rec_va,
    input wire [      `MPF_REC_LANES*`MPF_XLEN-1:0]  s_rec_value,
    input wire [  `MPF_REC_LANES*`MPF_FUNCT3_W-1:0]  s_rec_funct3,
    input wire [                 `MPF_REC_LANES-1:0] s_rec_int,
    input wire [   `MPF_REC_LANES*`MPF_STAMP_W-1:0]  s_rec_stamp,
    input wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0]  s_rec_gen,
    input wire [                 `MPF_REC_LANES-1:0] s_rec_obs_valid,
    input wire [    `MPF_REC_LANES*`MPF_HASH_W-1:0]  s_rec_obs_hash,
    input wire [   `MPF_REC_LANES*`MPF_STAMP_W-1:0]  s_rec_obs_stamp,

    // stride verdicts, two cycles after the record
    input wire [                `MPF_REC_LANES-1:0] s_verdict_valid,
    input wire [                `MPF_REC_LANES-1:0] s_verdict_conf,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_W-1:0]   s_verdict_stride,

    // chain-select flips
    output wire [                   `MPF_REC_LANES-1:0] m_csel_flip_valid,
    output wire [`MPF_REC_LANES*`MPF_CSEL_IDX_W-1:0]    m_csel_flip_index,

    // run-ahead notices toward the stride table
    output wire [              `MPF_REC_LANES-1:0] m_ra_valid,
    output wire [`MPF_REC_LANES*`MPF_HASH_W-1:0]   m_ra_hash,
    output wire [              `MPF_REC_LANES-1:0] m_ra_on,

    // direct candidates, one lane per bank
    output wire [                `MPF_REC_LANES-1:0] m_cand_valid,
    output wire [  `MPF_REC_LANES*`MPF_VA_W-1:0]     m_cand_va,
    output wire [                `MPF_REC_LANES-1:0] m_cand_va_ok,
    output wire [`MPF_REC_LANES*`MPF_PF_ID_W-1:0]    m_cand_pf_id,
    output wire [  `MPF_REC_LANES*`MPF_GEN_W-1:0]    m_cand_gen,

    // chase allocations and grants, one lane per bank
    output wire [                                            `MPF_REC_LANES-1:0] m_alloc_valid,
    output wire [                              `MPF_REC_LANES*`MPF_ALLOC_KIND_W-1:0] m_alloc_kind,
    output wire [                              `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0]   m_alloc_index,
    output wire [                                   `MPF_REC_LANES*`MPF_GEN_W-1:0]   m_alloc_gen,
    output wire [                                    `MPF_REC_LANES*`MPF_VA_W-1:0]   m_alloc_va,
    output wire [                                            `MPF_REC_LANES-1:0] m_alloc_va_ok,
    output wire [                                `MPF_REC_LANES*`MPF_FUNCT3_W-1:0]   m_alloc_funct3,
    output wire [                               `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0]  m_alloc_slot_valid,
    output wire [                               `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0]  m_alloc_slot_self,
    output wire [                  `MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0]  m_alloc_slot_alpha,
    output wire [                   `MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_BETA_W-1:0]  m_alloc_slot_beta,

    // retiring producer instances, for the late check
    output wire [                 `MPF_REC_LANES-1:0] m_probe_valid,
    output wire [`MPF_REC_LANES*`MPF_LINK_IDX_W-1:0]  m_probe_index,
    output wire [ `MPF_REC_LANES*`MPF_VA_LINE_W-1:0]  m_probe_line,
    output wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0]  m_probe_gen,

    // chain tracker state and events
    input wire [                       `MPF_CHASE_ENTRIES-1:0] s_hop_valid,
    input wire [                       `MPF_CHASE_ENTRIES-1:0] s_hop_parked,
    input wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0]         s_hop_index,
    input wire                                                  s_cevt_valid,
    input wire [                          `MPF_LINK_IDX_W-1:0] s_cevt_index,
    input wire [                              `MPF_CEVT_W-1:0] s_cevt_kind,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

endmodule
