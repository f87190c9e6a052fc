`include "mpf_defs.vh"

module mpf_stride (
    input wire clk,
    input wire rst_n,

    // control
    input wire                  ctrl_stride_en,
    input wire [   `MPF_D_W-1:0] ctrl_d,
    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // records
    input wire [                 `MPF_REC_LANES-1:0] s_rec_valid,
    input wire [    `MPF_REC_LANES*`MPF_HASH_W-1:0]  s_rec_hash,
    input wire [      `MPF_REC_LANES*`MPF_VA_W-1:0]  s_rec_va,
    input wire [                 `MPF_REC_LANES-1:0] s_rec_int,
    input wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0]  s_rec_gen,

    // verdicts, two cycles after the record, same lane
    output wire [                `MPF_REC_LANES-1:0] m_verdict_valid,
    output wire [                `MPF_REC_LANES-1:0] m_verdict_conf,
    output wire [`MPF_REC_LANES*`MPF_STRIDE_W-1:0]   m_verdict_stride,

    // stride candidates
    output wire                     m_cand_valid,
    output wire [    `MPF_VA_W-1:0] m_cand_va,
    output wire                     m_cand_va_ok,
    output wire [ `MPF_PF_ID_W-1:0] m_cand_pf_id,
    output wire [   `MPF_GEN_W-1:0] m_cand_gen,

    // run-ahead suppression from the link banks
    input wire [              `MPF_REC_LANES-1:0] s_ra_valid,
    input wire [`MPF_REC_LANES*`MPF_HASH_W-1:0]   s_ra_hash,
    input wire [              `MPF_REC_LANES-1:0] s_ra_on,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

endmodule
