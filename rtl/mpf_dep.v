`include "mpf_defs.vh"

module mpf_dep (
    input wire clk,
    input wire rst_n,

    // retire tap
    input wire [                `MPF_LANES-1:0] s_ret_valid,
    input wire [      `MPF_LANES*`MPF_VA_W-1:0] s_ret_pc,
    input wire [    `MPF_LANES*`MPF_INSN_W-1:0] s_ret_insn,
    input wire [    `MPF_LANES*`MPF_PRIV_W-1:0] s_ret_priv,
    input wire [      `MPF_LANES*`MPF_VA_W-1:0] s_ret_va,
    input wire [    `MPF_LANES*`MPF_XLEN-1:0]   s_ret_value,
    input wire                                  s_ctx_switch,

    // context generation
    output wire                  m_ctx_switch,
    output wire [`MPF_GEN_W-1:0] m_ctx_gen,

    // records, two lanes, lane 0 older
    output wire [                 `MPF_REC_LANES-1:0] m_rec_valid,
    output wire [    `MPF_REC_LANES*`MPF_HASH_W-1:0]  m_rec_hash,
    output wire [      `MPF_REC_LANES*`MPF_VA_W-1:0]  m_rec_va,
    output wire [      `MPF_REC_LANES*`MPF_XLEN-1:0]  m_rec_value,
    output wire [  `MPF_REC_LANES*`MPF_FUNCT3_W-1:0]  m_rec_funct3,
    output wire [                 `MPF_REC_LANES-1:0] m_rec_int,
    output wire [   `MPF_REC_LANES*`MPF_STAMP_W-1:0]  m_rec_stamp,
    output wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0]  m_rec_gen,
    output wire [                 `MPF_REC_LANES-1:0] m_rec_obs_valid,
    output wire [    `MPF_REC_LANES*`MPF_HASH_W-1:0]  m_rec_obs_hash,
    output wire [   `MPF_REC_LANES*`MPF_STAMP_W-1:0]  m_rec_obs_stamp,

    // chain-select flips from the link banks
    input wire [                   `MPF_REC_LANES-1:0] s_csel_flip_valid,
    input wire [`MPF_REC_LANES*`MPF_CSEL_IDX_W-1:0]    s_csel_flip_index,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

endmodule
