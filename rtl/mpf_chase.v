`include "mpf_defs.vh"

module mpf_chase (
    input wire clk,
    input wire rst_n,

    // control
    input wire [ `MPF_HOP_W-1:0] ctrl_hop_limit,
    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // allocations and grants from the link banks
    input wire [                                         `MPF_REC_LANES-1:0] s_alloc_valid,
    input wire [                          `MPF_REC_LANES*`MPF_ALLOC_KIND_W-1:0] s_alloc_kind,
    input wire [                            `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_alloc_index,
    input wire [                                 `MPF_REC_LANES*`MPF_GEN_W-1:0] s_alloc_gen,
    input wire [                                  `MPF_REC_LANES*`MPF_VA_W-1:0] s_alloc_va,
    input wire [                                         `MPF_REC_LANES-1:0] s_alloc_va_ok,
    input wire [                              `MPF_REC_LANES*`MPF_FUNCT3_W-1:0] s_alloc_funct3,
    input wire [                             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] s_alloc_slot_valid,
    input wire [                             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] s_alloc_slot_self,
    input wire [                `MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] s_alloc_slot_alpha,
    input wire [                 `MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_BETA_W-1:0] s_alloc_slot_beta,

    // retiring producer instances
    input wire [                 `MPF_REC_LANES-1:0] s_probe_valid,
    input wire [`MPF_REC_LANES*`MPF_LINK_IDX_W-1:0]  s_probe_index,
    input wire [ `MPF_REC_LANES*`MPF_VA_LINE_W-1:0]  s_probe_line,
    input wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0]  s_probe_gen,

    // hop state and events toward the link banks
    output wire [                       `MPF_CHASE_ENTRIES-1:0] m_hop_valid,
    output wire [                       `MPF_CHASE_ENTRIES-1:0] m_hop_parked,
    output wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0]         m_hop_index,
    output wire                                                  m_cevt_valid,
    output wire [                          `MPF_LINK_IDX_W-1:0] m_cevt_index,
    output wire [                              `MPF_CEVT_W-1:0] m_cevt_kind,

    // value read candidates
    output wire                         m_vread_valid,
    output wire [        `MPF_VA_W-1:0] m_vread_va,
    output wire                         m_vread_va_ok,
    output wire [    `MPF_FUNCT3_W-1:0] m_vread_funct3,
    output wire [ `MPF_CHASE_IDX_W-1:0] m_vread_owner,
    output wire [ `MPF_CHASE_GEN_W-1:0] m_vread_owner_gen,
    output wire [       `MPF_GEN_W-1:0] m_vread_gen,

    // consumer candidates
    output wire                     m_cand_valid,
    output wire [    `MPF_VA_W-1:0] m_cand_va,
    output wire                     m_cand_va_ok,
    output wire [ `MPF_PF_ID_W-1:0] m_cand_pf_id,
    output wire [   `MPF_GEN_W-1:0] m_cand_gen,

    // reads served by the value buffer or an outstanding read, bypassing translation
    output wire                         m_lread_valid,
    input  wire                         m_lread_ready,
    output wire [   `MPF_VA_LINE_W-1:0] m_lread_line,
    output wire [                  2:0] m_lread_word,
    output wire [ `MPF_CHASE_IDX_W-1:0] m_lread_owner,
    output wire [ `MPF_CHASE_GEN_W-1:0] m_lread_owner_gen,
    output wire [       `MPF_GEN_W-1:0] m_lread_gen,

    // words and notices
    input wire                         s_word_valid,
    input wire [ `MPF_CHASE_IDX_W-1:0] s_word_owner,
    input wire [ `MPF_CHASE_GEN_W-1:0] s_word_owner_gen,
    input wire [      `MPF_WORD_W-1:0] s_word_data,
    input wire                         s_xnote_valid,
    input wire [ `MPF_CHASE_IDX_W-1:0] s_xnote_owner,
    input wire [ `MPF_CHASE_GEN_W-1:0] s_xnote_owner_gen,
    input wire [      `MPF_NOTE_W-1:0] s_xnote_reason,
    input wire                         s_rnote_valid,
    input wire [ `MPF_CHASE_IDX_W-1:0] s_rnote_owner,
    input wire [ `MPF_CHASE_GEN_W-1:0] s_rnote_owner_gen,
    input wire [      `MPF_NOTE_W-1:0] s_rnote_reason,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

endmodule
