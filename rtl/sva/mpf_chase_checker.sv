`include "mpf_defs.vh"

module mpf_chase_checker (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ctx_switch,
    input logic [                            3:0] state            [`MPF_CHASE_ENTRIES],
    input logic [         `MPF_CHASE_ENTRIES-1:0] hop,
    input logic [         `MPF_CHASE_ENTRIES-1:0] ending,
    input logic [            `MPF_LINK_IDX_W-1:0] index            [`MPF_CHASE_ENTRIES],
    input logic [                 `MPF_GEN_W-1:0] gen              [`MPF_CHASE_ENTRIES],
    input logic                                   m_vread_valid,
    input logic [           `MPF_CHASE_IDX_W-1:0] m_vread_owner,
    input logic [           `MPF_CHASE_GEN_W-1:0] m_vread_owner_gen,
    input logic                                   m_lread_valid,
    input logic                                   m_lread_ready,
    input logic [           `MPF_CHASE_IDX_W-1:0] m_lread_owner,
    input logic [           `MPF_CHASE_GEN_W-1:0] m_lread_owner_gen,
    input logic                                   s_word_valid,
    input logic [           `MPF_CHASE_IDX_W-1:0] s_word_owner,
    input logic [           `MPF_CHASE_GEN_W-1:0] s_word_owner_gen,
    input logic                                   s_xnote_valid,
    input logic [           `MPF_CHASE_IDX_W-1:0] s_xnote_owner,
    input logic [           `MPF_CHASE_GEN_W-1:0] s_xnote_owner_gen,
    input logic                                   s_rnote_valid,
    input logic [           `MPF_CHASE_IDX_W-1:0] s_rnote_owner,
    input logic [           `MPF_CHASE_GEN_W-1:0] s_rnote_owner_gen,
    input logic [         `MPF_CHASE_ENTRIES-1:0] answered,
    input logic [         `MPF_CHASE_ENTRIES-1:0] noticed,
    input logic [         `MPF_CHASE_ENTRIES-1:0] drain,
    input logic [         `MPF_CHASE_ENTRIES-1:0] expire,
    input logic [         `MPF_CHASE_ENTRIES-1:0] end_offwalk,
    input logic [         `MPF_CHASE_ENTRIES-1:0] end_age,
    input logic                                   done_cycle,
    input logic                                   done_life,
    input logic [           `MPF_CHASE_IDX_W-1:0] done_entry,
    input logic [         `MPF_CHASE_ENTRIES-1:0] is_open,
    input logic [                            1:0] alloc_new,
    input logic [                            1:0] alloc_take,
    input logic [           `MPF_CHASE_IDX_W-1:0] alloc_entry      [                 2],
    input logic [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc,
    input logic [                            1:0] behind           [`MPF_CHASE_ENTRIES],
    input logic [                 `MPF_HOP_W-1:0] hops             [`MPF_CHASE_ENTRIES]
);

  localparam logic [3:0] ST_FREE = 4'd0;
  localparam logic [3:0] ST_SENDING = 4'd2;
  localparam logic [3:0] ST_FOLLOW = 4'd3;
  localparam logic [3:0] ST_WAIT = 4'd5;
  localparam logic [3:0] ST_READY = 4'd6;
  localparam logic [3:0] ST_BUSY = 4'd7;

  // cycles spent in one waiting state
  int stay[`MPF_CHASE_ENTRIES];
  logic [3:0] state_prev[`MPF_CHASE_ENTRIES];
  logic [`MPF_CHASE_ENTRIES-1:0] overdue;

  always_ff @(posedge clk) begin
    for (int i = 0; i < `MPF_CHASE_ENTRIES; i++) begin
      state_prev[i] <= state[i];
      if (!rst_n || state[i] != state_prev[i]) stay[i] <= 0;
      else stay[i] <= stay[i] + 1;
    end
  end

  always_comb begin
    for (int i = 0; i < `MPF_CHASE_ENTRIES; i++) begin
      overdue[i] = state[i] == state_prev[i] && state[i] != ST_FREE &&
          state[i] != ST_SENDING && state[i] != ST_BUSY && stay[i] >= `MPF_CHASE_TIMEOUT;
    end
  end

  a_entry_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) overdue == '0);

  // An entry ended by its age may finish a read or a word first; the engine holds one entry for
  // at most a few cycles per candidate, so 32 cycles cover it.
  localparam int LIFETIME_SLACK = 32;
  int age[`MPF_CHASE_ENTRIES];
  logic [`MPF_CHASE_ENTRIES-1:0] too_old;

  always_ff @(posedge clk) begin
    for (int i = 0; i < `MPF_CHASE_ENTRIES; i++) begin
      if (!rst_n || state[i] == ST_FREE) age[i] <= 0;
      else age[i] <= age[i] + 1;
    end
  end

  always_comb begin
    for (int i = 0; i < `MPF_CHASE_ENTRIES; i++) begin
      too_old[i] = age[i] > `MPF_CHASE_LIFE_TICKS * (1 << `MPF_CHASE_LIFE_W) + LIFETIME_SLACK;
    end
  end

  a_entry_lifetime :
  assert property (@(posedge clk) disable iff (!rst_n) too_old == '0);

  // one live hop chase per producer index and context generation
  logic shared_producer;

  always_comb begin
    shared_producer = 1'b0;
    for (int i = 0; i < `MPF_CHASE_ENTRIES; i++) begin
      for (int j = i + 1; j < `MPF_CHASE_ENTRIES; j++) begin
        if (hop[i] && hop[j] && state[i] != ST_FREE && state[j] != ST_FREE && !ending[i] &&
            !ending[j] && index[i] == index[j] && gen[i] == gen[j]) begin
          shared_producer = 1'b1;
        end
      end
    end
  end

  a_one_hop_per_producer :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_producer);

  // generation of each entry's read as it left
  logic [`MPF_CHASE_GEN_W-1:0] read_gen[`MPF_CHASE_ENTRIES];
  logic foreign_prev;
  logic [`MPF_CHASE_IDX_W-1:0] foreign_owner_prev;

  always_ff @(posedge clk) begin
    if (m_vread_valid) read_gen[m_vread_owner] <= m_vread_owner_gen;
    if (m_lread_valid && m_lread_ready) read_gen[m_lread_owner] <= m_lread_owner_gen;
    foreign_prev <= rst_n && !ctx_switch && s_word_valid && state[s_word_owner] == ST_WAIT &&
        s_word_owner_gen != read_gen[s_word_owner];
    foreign_owner_prev <= s_word_owner;
  end

  a_word_own_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      foreign_prev |-> state[foreign_owner_prev] != ST_READY);

  a_word_not_to_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_word_valid && state[s_word_owner] == ST_FREE |=> state[$past(
      s_word_owner
  )] != ST_READY);

  // a read leaves only under an owner and owner_gen that no unanswered read carries;
  // reads of an old context are never answered after the switch
  logic [`MPF_CHASE_ENTRIES-1:0][(1<<`MPF_CHASE_GEN_W)-1:0] in_flight;
  logic lread_fire;

  assign lread_fire = m_lread_valid && m_lread_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || ctx_switch) begin
      in_flight <= '0;
    end else begin
      if (s_word_valid) in_flight[s_word_owner][s_word_owner_gen] <= 1'b0;
      if (s_xnote_valid) in_flight[s_xnote_owner][s_xnote_owner_gen] <= 1'b0;
      if (s_rnote_valid) in_flight[s_rnote_owner][s_rnote_owner_gen] <= 1'b0;
      if (m_vread_valid) in_flight[m_vread_owner][m_vread_owner_gen] <= 1'b1;
      if (lread_fire) in_flight[m_lread_owner][m_lread_owner_gen] <= 1'b1;
    end
  end

  a_vread_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vread_valid && !ctx_switch |-> !in_flight[m_vread_owner][m_vread_owner_gen]);

  a_lread_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      lread_fire && !ctx_switch |-> !in_flight[m_lread_owner][m_lread_owner_gen]);

  // ends and drain
  logic [`MPF_CHASE_ENTRIES-1:0] counted;
  logic [`MPF_CHASE_ENTRIES-1:0] chase_end;
  logic [`MPF_CHASE_ENTRIES-1:0][2:0] end_reasons;

  always_comb begin
    for (int i = 0; i < `MPF_CHASE_ENTRIES; i++) begin
      end_reasons[i] = 3'(end_offwalk[i]) + 3'(end_age[i]) + 3'(expire[i] && !ctx_switch) +
          3'(done_cycle && done_entry == `MPF_CHASE_IDX_W'(i)) +
          3'(done_life && done_entry == `MPF_CHASE_IDX_W'(i));
      chase_end[i] = end_reasons[i] != 3'd0;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < `MPF_CHASE_ENTRIES; i++) begin
      if (!rst_n || state[i] == ST_FREE) counted[i] <= 1'b0;
      else if (chase_end[i] || noticed[i]) counted[i] <= 1'b1;
    end
  end

  for (genvar i = 0; i < `MPF_CHASE_ENTRIES; i++) begin : g_entry
    a_sending_completes :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[i] == ST_SENDING && !ctx_switch |=> state[i] == ST_FOLLOW ||
        (state[i] == ST_WAIT && m_vread_valid && m_vread_owner == `MPF_CHASE_IDX_W'(i)));

    a_ending_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
        ending[i] && !ctx_switch && state[i] != ST_SENDING && state[i] != ST_BUSY |=>
        state[i] == ST_FREE);

    a_unanswered_wait_drains :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[i] == ST_WAIT && !answered[i] && !ctx_switch |=> state[i] != ST_FREE || drain[i]);

    a_answer_no_drain :
    assert property (@(posedge clk) disable iff (!rst_n) answered[i] |=> !drain[i]);

    a_drain_only_free :
    assert property (@(posedge clk) disable iff (!rst_n) drain[i] |-> state[i] == ST_FREE);

    a_behind_only_at_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[i] != ST_FREE && hop[i] && behind[i] != 2'd0 |-> hops[i] == '0 && behind[i] <= 2'd2);

    a_one_end_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        end_reasons[i] <= 3'd1 && !(counted[i] && chase_end[i]));
  end

  // allocation lanes
  logic [`MPF_CNT_INC_W-1:0] full_drops;

  assign full_drops = m_cnt_inc[`MPF_CNT_DROP_CHASE_FULL*`MPF_CNT_INC_W+:`MPF_CNT_INC_W];

  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take[0] && alloc_take[1] |-> alloc_entry[0] != alloc_entry[1]);

  a_last_entry_to_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_new == 2'b11 && $onehot(
      is_open
  ) |-> alloc_take == 2'b01 ##1 full_drops == 1);

endmodule

bind mpf_chase mpf_chase_checker u_mpf_chase_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctx_switch       (ctx_switch),
    .state            (state_reg),
    .hop              (hop_reg),
    .ending           (ending_reg),
    .index            (index_reg),
    .gen              (gen_reg),
    .m_vread_valid    (m_vread_valid),
    .m_vread_owner    (m_vread_owner),
    .m_vread_owner_gen(m_vread_owner_gen),
    .m_lread_valid    (m_lread_valid),
    .m_lread_ready    (m_lread_ready),
    .m_lread_owner    (m_lread_owner),
    .m_lread_owner_gen(m_lread_owner_gen),
    .s_word_valid     (s_word_valid),
    .s_word_owner     (s_word_owner),
    .s_word_owner_gen (s_word_owner_gen),
    .s_xnote_valid    (s_xnote_valid),
    .s_xnote_owner    (s_xnote_owner),
    .s_xnote_owner_gen(s_xnote_owner_gen),
    .s_rnote_valid    (s_rnote_valid),
    .s_rnote_owner    (s_rnote_owner),
    .s_rnote_owner_gen(s_rnote_owner_gen),
    .answered         (answered),
    .noticed          (noticed),
    .drain            (drain_reg),
    .expire           (expire),
    .end_offwalk      (end_offwalk),
    .end_age          (end_age),
    .done_cycle       (done_cycle),
    .done_life        (done_life),
    .done_entry       (done_entry),
    .is_open          (is_open),
    .alloc_new        (u_alloc.alloc_new),
    .alloc_take       (alloc_take),
    .alloc_entry      (alloc_entry),
    .m_cnt_inc        (m_cnt_inc),
    .behind           (u_walk.behind_reg),
    .hops             (u_walk.hops_reg)
);
