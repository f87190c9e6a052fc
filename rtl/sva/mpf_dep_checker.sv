`include "mpf_defs.vh"

module mpf_dep_checker #(
    parameter int REGS    = 31,
    parameter int CHAIN_W = 2 + `MPF_HASH_W + `MPF_STAMP_W
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    m_ctx_switch,
    input logic [                  `MPF_GEN_W-1:0] m_ctx_gen,
    input logic [              `MPF_REC_LANES-1:0] m_rec_valid,
    input logic [  `MPF_REC_LANES*`MPF_HASH_W-1:0] m_rec_hash,
    input logic [    `MPF_REC_LANES*`MPF_VA_W-1:0] m_rec_va,
    input logic [    `MPF_REC_LANES*`MPF_XLEN-1:0] m_rec_value,
    input logic [`MPF_REC_LANES*`MPF_FUNCT3_W-1:0] m_rec_funct3,
    input logic [              `MPF_REC_LANES-1:0] m_rec_int,
    input logic [ `MPF_REC_LANES*`MPF_STAMP_W-1:0] m_rec_stamp,
    input logic [   `MPF_REC_LANES*`MPF_GEN_W-1:0] m_rec_gen,
    input logic [              `MPF_REC_LANES-1:0] m_rec_obs_valid,
    input logic [  `MPF_REC_LANES*`MPF_HASH_W-1:0] m_rec_obs_hash,
    input logic [ `MPF_REC_LANES*`MPF_STAMP_W-1:0] m_rec_obs_stamp,
    input logic [ `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc,
    input logic [                `MPF_STAMP_W-1:0] stamp_reg,
    input logic [                REGS*CHAIN_W-1:0] dt_chain0_reg,
    input logic [                REGS*CHAIN_W-1:0] dt_chain1_reg
);

  localparam int HASH_LSB = `MPF_STAMP_W;
  localparam int OLD_BIT = CHAIN_W - 2;
  localparam int VALID_BIT = CHAIN_W - 1;
  localparam int W = `MPF_CNT_INC_W;

  logic [`MPF_STAMP_W-1:0] stamp_step;
  logic [`MPF_STAMP_W-1:0] table_stamp;
  logic [`MPF_NUM_CNT*W-1:0] own_fields;
  logic [W-1:0] loads;
  logic [W-1:0] records;
  logic [W-1:0] dropped;
  logic chain1_alone;
  logic chain_repeat;
  logic chain_order;
  logic young_too_old;
  logic [CHAIN_W-1:0] chain0;
  logic [CHAIN_W-1:0] chain1;
  logic [`MPF_STAMP_W-1:0] age0;
  logic [`MPF_STAMP_W-1:0] age1;
  logic [`MPF_STAMP_W-1:0] gap;

  assign stamp_step = m_rec_stamp[`MPF_STAMP_W+:`MPF_STAMP_W] - m_rec_stamp[0+:`MPF_STAMP_W];
  assign loads = m_cnt_inc[`MPF_CNT_LOADS*W+:W];
  assign records = m_cnt_inc[`MPF_CNT_RECORDS*W+:W];
  assign dropped = m_cnt_inc[`MPF_CNT_DROP_RECORD*W+:W];

  // the counter runs one cycle ahead of the table it stamps
  always_ff @(posedge clk) table_stamp <= stamp_reg;

  always_comb begin
    own_fields = '0;
    own_fields[`MPF_CNT_LOADS*W+:W] = '1;
    own_fields[`MPF_CNT_RECORDS*W+:W] = '1;
    own_fields[`MPF_CNT_DROP_RECORD*W+:W] = '1;
  end

  // table invariants
  always_comb begin
    chain1_alone  = 1'b0;
    chain_repeat  = 1'b0;
    chain_order   = 1'b0;
    young_too_old = 1'b0;
    for (int r = 0; r < REGS; r++) begin
      chain0 = dt_chain0_reg[r*CHAIN_W+:CHAIN_W];
      chain1 = dt_chain1_reg[r*CHAIN_W+:CHAIN_W];
      age0 = table_stamp - chain0[`MPF_STAMP_W-1:0];
      age1 = table_stamp - chain1[`MPF_STAMP_W-1:0];
      gap = chain0[`MPF_STAMP_W-1:0] - chain1[`MPF_STAMP_W-1:0];
      if (chain1[VALID_BIT] && !chain0[VALID_BIT]) chain1_alone = 1'b1;
      if (chain0[VALID_BIT] && chain1[VALID_BIT] &&
          chain0[HASH_LSB-1+`MPF_HASH_W:0] == chain1[HASH_LSB-1+`MPF_HASH_W:0]) begin
        chain_repeat = 1'b1;
      end
      if (chain0[VALID_BIT] && chain1[VALID_BIT] && !chain1[OLD_BIT] &&
          (chain0[OLD_BIT] || gap == 0 || gap[`MPF_STAMP_W-1])) begin
        chain_order = 1'b1;
      end
      if (chain0[VALID_BIT] && !chain0[OLD_BIT] && age0[`MPF_STAMP_W-1]) begin
        young_too_old = 1'b1;
      end
      if (chain1[VALID_BIT] && !chain1[OLD_BIT] && age1[`MPF_STAMP_W-1]) begin
        young_too_old = 1'b1;
      end
    end
  end

  a_chain1_needs_chain0 :
  assert property (@(posedge clk) disable iff (!rst_n) !chain1_alone);

  a_chains_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_repeat);

  a_chain0_younger :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_order);

  a_young_within_window :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> !young_too_old);

  // records
  a_record_lanes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid[1] |-> m_rec_valid[0]);

  a_observation_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) (m_rec_obs_valid & ~m_rec_valid) == '0);

  a_record_stamps_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid[1] |-> stamp_step <= 3);

  a_record_gen_current_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid[0] |-> m_rec_gen[0+:`MPF_GEN_W] == m_ctx_gen);

  a_record_gen_current_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid[1] |-> m_rec_gen[`MPF_GEN_W+:`MPF_GEN_W] == m_ctx_gen);

  // context
  a_gen_steps_with_switch :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_ctx_gen == $past(
      m_ctx_gen
  ) + `MPF_GEN_W'(m_ctx_switch));

  // counts
  a_only_own_counters :
  assert property (@(posedge clk) disable iff (!rst_n) (m_cnt_inc & ~own_fields) == '0);

  a_loads_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      loads == records + dropped && loads <= `MPF_LANES);

  a_records_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      records == W'(m_rec_valid[0]) + W'(m_rec_valid[1]));

  // known outputs
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_ctx_switch, m_ctx_gen, m_rec_valid, m_rec_obs_valid, m_cnt_inc}
  ));

  a_record_0_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid[0] |-> !$isunknown(
      {
        m_rec_hash[0+:`MPF_HASH_W],
        m_rec_va[0+:`MPF_VA_W],
        m_rec_value[0+:`MPF_XLEN],
        m_rec_funct3[0+:`MPF_FUNCT3_W],
        m_rec_int[0],
        m_rec_stamp[0+:`MPF_STAMP_W],
        m_rec_gen[0+:`MPF_GEN_W]
      }
  ));

  a_record_1_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid[1] |-> !$isunknown(
      {
        m_rec_hash[`MPF_HASH_W+:`MPF_HASH_W],
        m_rec_va[`MPF_VA_W+:`MPF_VA_W],
        m_rec_value[`MPF_XLEN+:`MPF_XLEN],
        m_rec_funct3[`MPF_FUNCT3_W+:`MPF_FUNCT3_W],
        m_rec_int[1],
        m_rec_stamp[`MPF_STAMP_W+:`MPF_STAMP_W],
        m_rec_gen[`MPF_GEN_W+:`MPF_GEN_W]
      }
  ));

  a_observation_0_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_obs_valid[0] |-> !$isunknown(
      {m_rec_obs_hash[0+:`MPF_HASH_W], m_rec_obs_stamp[0+:`MPF_STAMP_W]}
  ));

  a_observation_1_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_obs_valid[1] |-> !$isunknown(
      {m_rec_obs_hash[`MPF_HASH_W+:`MPF_HASH_W], m_rec_obs_stamp[`MPF_STAMP_W+:`MPF_STAMP_W]}
  ));

endmodule

bind mpf_dep mpf_dep_checker u_mpf_dep_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_ctx_switch   (m_ctx_switch),
    .m_ctx_gen      (m_ctx_gen),
    .m_rec_valid    (m_rec_valid),
    .m_rec_hash     (m_rec_hash),
    .m_rec_va       (m_rec_va),
    .m_rec_value    (m_rec_value),
    .m_rec_funct3   (m_rec_funct3),
    .m_rec_int      (m_rec_int),
    .m_rec_stamp    (m_rec_stamp),
    .m_rec_gen      (m_rec_gen),
    .m_rec_obs_valid(m_rec_obs_valid),
    .m_rec_obs_hash (m_rec_obs_hash),
    .m_rec_obs_stamp(m_rec_obs_stamp),
    .m_cnt_inc      (m_cnt_inc),
    .stamp_reg      (stamp_reg),
    .dt_chain0_reg  (dt_chain0_reg),
    .dt_chain1_reg  (dt_chain1_reg)
);
