`include "mpf_defs.vh"

module mpf_stride_checker #(
    parameter int ENTRY_W   = 90,
    parameter int RECENCY_W = 6,
    parameter int TAG_LSB   = 74
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic [                           `MPF_REC_LANES-1:0] s_rec_valid,
    input logic [                           `MPF_REC_LANES-1:0] m_verdict_valid,
    input logic [                           `MPF_REC_LANES-1:0] m_verdict_conf,
    input logic [                           `MPF_REC_LANES-1:0] wr_valid,
    input logic [         `MPF_REC_LANES*`MPF_STRIDE_SET_W-1:0] wr_set,
    input logic [         `MPF_REC_LANES*`MPF_STRIDE_WAY_W-1:0] wr_way,
    input logic [                   `MPF_REC_LANES*ENTRY_W-1:0] wr_entry,
    input logic [                           `MPF_REC_LANES-1:0] wr_alloc,
    input logic [`MPF_STRIDE_SETS*`MPF_STRIDE_WAYS*ENTRY_W-1:0] table_entry,
    input logic [        `MPF_STRIDE_SETS*`MPF_STRIDE_WAYS-1:0] table_valid,
    input logic [               `MPF_STRIDE_SETS*RECENCY_W-1:0] table_recency,
    input logic [                           `MPF_REC_LANES-1:0] up_valid,
    input logic [                           `MPF_REC_LANES-1:0] up_hit,
    input logic [                  `MPF_REC_LANES*`MPF_Q_W-1:0] up_old_q,
    input logic [                  `MPF_REC_LANES*`MPF_Q_W-1:0] up_new_q,
    input logic [                                          2:0] cand_count,
    input logic [                                          1:0] cand_drops,
    input logic [              `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  localparam int LANES = `MPF_REC_LANES;
  localparam int WAYS = `MPF_STRIDE_WAYS;
  localparam int SET_W = `MPF_STRIDE_SET_W;
  localparam int WAY_W = `MPF_STRIDE_WAY_W;
  localparam int TAG_W = `MPF_STRIDE_TAG_W;
  localparam int Q_W = `MPF_Q_W;

  // verdict for every record, two cycles later
  logic [1:0] run_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) run_reg <= 2'd0;
    else run_reg <= {run_reg[0], 1'b1};
  end

  a_verdict_timing :
  assert property (@(posedge clk) disable iff (!rst_n) run_reg[1] |-> m_verdict_valid == $past(
      s_rec_valid, 2
  ));

  a_conf_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (m_verdict_conf & ~m_verdict_valid) == 0);

  // both lanes on one way only for one PC, whose lane 1 entry then holds both
  a_one_way_one_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid == 2'b11 && wr_set[0+:SET_W] == wr_set[SET_W+:SET_W] &&
       wr_way[0+:WAY_W] == wr_way[WAY_W+:WAY_W])
      |-> (wr_entry[TAG_LSB+:TAG_W] == wr_entry[ENTRY_W+TAG_LSB+:TAG_W] && !wr_alloc[1]));

  // tags stay unique within every set that was just written
  function automatic bit set_unique(input int set);
    for (int i = 0; i < WAYS; i++) begin
      for (int j = i + 1; j < WAYS; j++) begin
        if (table_valid[set*WAYS+i] && table_valid[set*WAYS+j] &&
            table_entry[(set*WAYS+i)*ENTRY_W+TAG_LSB+:TAG_W] ==
            table_entry[(set*WAYS+j)*ENTRY_W+TAG_LSB+:TAG_W])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic [LANES-1:0] written_reg;
  logic [LANES*SET_W-1:0] written_set_reg;

  always_ff @(posedge clk) begin
    written_reg <= rst_n ? wr_valid : '0;
    written_set_reg <= wr_set;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_unique_tags :
    assert property (@(posedge clk) disable iff (!rst_n) written_reg[l] |-> set_unique(
        int'(written_set_reg[l*SET_W+:SET_W])
    ));

    // an allocation takes an invalid way whenever the set has one
    a_invalid_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wr_valid[l] && wr_alloc[l] && !(&table_valid[int'(wr_set[l*SET_W+:SET_W])*WAYS+:WAYS]) &&
         !(l == 1 && wr_valid[0] && wr_set[0+:SET_W] == wr_set[SET_W+:SET_W]))
        |-> !table_valid[int'(wr_set[l*SET_W+:SET_W])*WAYS+int'(wr_way[l*WAY_W+:WAY_W])]);

    a_q_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        (up_valid[l] && up_hit[l]) |->
        (int'(up_new_q[l*Q_W+:Q_W]) - int'(up_old_q[l*Q_W+:Q_W]) inside {-1, 0, 1}));

    a_new_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        (up_valid[l] && !up_hit[l]) |-> up_new_q[l*Q_W+:Q_W] == '0);
  end

  a_recency_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(table_recency));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cand_count <= 3'd4);

  // DROP_QUEUE_STRIDE is the only count of the unit
  logic [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] own_fields;

  always_comb begin
    own_fields = '0;
    own_fields[`MPF_CNT_DROP_QUEUE_STRIDE*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = '1;
  end

  a_only_own_counter :
  assert property (@(posedge clk) disable iff (!rst_n) (m_cnt_inc & ~own_fields) == '0);

  a_queue_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) cand_drops != 0 |-> $past(
      cand_count
  ) == 3'd4);

endmodule

bind mpf_stride mpf_stride_checker #(
    .ENTRY_W  (ENTRY_W),
    .RECENCY_W(RECENCY_W),
    .TAG_LSB  (TAG_LSB)
) u_mpf_stride_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_rec_valid    (s_rec_valid),
    .m_verdict_valid(m_verdict_valid),
    .m_verdict_conf (m_verdict_conf),
    .wr_valid       (wr_valid_reg),
    .wr_set         (wr_set_reg),
    .wr_way         (wr_way_reg),
    .wr_entry       (wr_entry_reg),
    .wr_alloc       (wr_alloc_reg),
    .table_entry    (entry_reg),
    .table_valid    (valid_reg),
    .table_recency  (recency_reg),
    .up_valid       (rd_valid_reg),
    .up_hit         (up_hit),
    .up_old_q       ({u_update.q_1, u_update.q_0}),
    .up_new_q       ({u_update.new_q_1, u_update.new_q_0}),
    .cand_count     (u_cand.fifo_count_reg),
    .cand_drops     (u_cand.m_drop_count),
    .m_cnt_inc      (m_cnt_inc)
);
