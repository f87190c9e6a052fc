`include "mpf_defs.vh"

module mpf_stride_checker #(
    parameter int SLOTS      = `MPF_STRIDE_CACHE_ENTRIES,
    parameter int SLOT_W     = 4,
    parameter int MSHRS      = 8,
    parameter int MSHR_W     = 3,
    parameter int COUNT_W    = 4,
    parameter int LIST_DEPTH = 14,
    parameter int WBQ_DEPTH  = 8,
    parameter int WBQ_W      = 4,
    parameter int FQ_W       = 3,
    parameter int FILL_WAIT  = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [              `MPF_REC_LANES-1:0] s_rec_valid,
    input logic [              `MPF_REC_LANES-1:0] m_verdict_valid,
    input logic [              `MPF_REC_LANES-1:0] m_verdict_conf,
    input logic [`MPF_REC_LANES*`MPF_STRIDE_W-1:0] m_verdict_stride,
    input logic                                    m_cand_valid,
    input logic [                   `MPF_VA_W-1:0] m_cand_va,
    input logic [                `MPF_PF_ID_W-1:0] m_cand_pf_id,
    input logic [                             1:0] slot_state      [         SLOTS],
    input logic [                 `MPF_HASH_W-1:0] slot_hash       [         SLOTS],
    input logic [           `MPF_STRIDE_WAY_W-1:0] slot_way        [         SLOTS],
    input logic [                       SLOTS-1:0] slot_way_known,
    input logic [                       MSHRS-1:0] mshr_busy,
    input logic [                     COUNT_W-1:0] mshr_count      [         MSHRS],
    input logic [              `MPF_REC_LANES-1:0] need,
    input logic [              `MPF_REC_LANES-1:0] victim_found,
    input logic [              `MPF_REC_LANES-1:0] lookup_alloc,
    input logic [              `MPF_REC_LANES-1:0] alloc,
    input logic [                      MSHR_W-1:0] alloc_mshr      [`MPF_REC_LANES],
    input logic [                      SLOT_W-1:0] alloc_slot      [`MPF_REC_LANES],
    input logic [              `MPF_REC_LANES-1:0] fill_request,
    input logic                                    fill_read,
    input logic [                        FQ_W-1:0] fill_waiting,
    input logic                                    install,
    input logic [                      MSHR_W-1:0] install_mshr,
    input logic [              `MPF_REC_LANES-1:0] append,
    input logic [                      MSHR_W-1:0] append_mshr     [`MPF_REC_LANES],
    input logic [                     COUNT_W-1:0] append_pos      [`MPF_REC_LANES],
    input logic [              `MPF_REC_LANES-1:0] hit,
    input logic [              `MPF_REC_LANES-1:0] match,
    input logic [                    `MPF_Q_W-1:0] base_q          [`MPF_REC_LANES],
    input logic [                    `MPF_Q_W-1:0] new_q           [`MPF_REC_LANES],
    input logic [              `MPF_REC_LANES-1:0] wb_push,
    input logic                                    wb_pop,
    input logic [                       WBQ_W-1:0] wb_count,
    input logic                                    way_valid,
    input logic [           `MPF_STRIDE_WAY_W-1:0] way_given,
    input logic [            `MPF_STRIDE_WAYS-1:0] way_held
);

  localparam int LANES = `MPF_REC_LANES;
  localparam int SET_W = `MPF_STRIDE_SET_W;
  localparam logic [1:0] SLOT_EMPTY = 2'd0;
  localparam logic [1:0] SLOT_FILL = 2'd1;
  localparam logic [1:0] SLOT_VALID = 2'd2;

  // slot invariants
  logic duplicate_tag;
  logic duplicate_way;
  logic set_overfull;
  logic bad_state;
  int   in_set;

  always_comb begin
    duplicate_tag = 1'b0;
    duplicate_way = 1'b0;
    set_overfull  = 1'b0;
    bad_state     = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] != SLOT_EMPTY && slot_state[s] != SLOT_FILL &&
          slot_state[s] != SLOT_VALID) begin
        bad_state = 1'b1;
      end
      in_set = 0;
      for (int t = 0; t < SLOTS; t++) begin
        if (slot_state[s] != SLOT_EMPTY && slot_state[t] != SLOT_EMPTY &&
            slot_hash[s][SET_W-1:0] == slot_hash[t][SET_W-1:0]) begin
          in_set++;
          if (t != s && slot_hash[s] == slot_hash[t]) begin
            duplicate_tag = 1'b1;
          end
          if (t != s && slot_way_known[s] && slot_way_known[t] && slot_way[s] == slot_way[t]) begin
            duplicate_way = 1'b1;
          end
        end
      end
      if (in_set > `MPF_STRIDE_WAYS) begin
        set_overfull = 1'b1;
      end
    end
  end

  a_unique_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_tag);

  a_unique_way :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_way);

  a_set_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !set_overfull);

  a_slot_state :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_state);

  // miss entries
  for (genvar i = 0; i < LANES; i++) begin : g_alloc
    a_mshr_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) alloc[i] |-> !mshr_busy[alloc_mshr[i]]);
  end

  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc[0] && alloc[1] |-> alloc_mshr[0] != alloc_mshr[1] && alloc_slot[0] != alloc_slot[1]);

  // a miss is dropped only when the miss entries or the victims run out
  int unsigned mshr_idle;

  always_comb begin
    mshr_idle = 0;
    for (int m = 0; m < MSHRS; m++) begin
      if (!mshr_busy[m] || (install && install_mshr == MSHR_W'(m))) begin
        mshr_idle++;
      end
    end
    for (int i = 0; i < LANES; i++) begin
      if (alloc[i]) begin
        mshr_idle--;
      end
    end
  end

  a_drop_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      need[0] && !lookup_alloc[0] |-> mshr_idle == 0 || !victim_found[0]);

  a_drop_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      need[1] && !lookup_alloc[1] |-> mshr_idle <= int'(lookup_alloc[0]) || !victim_found[1]);

  a_two_misses :
  assert property (@(posedge clk) disable iff (!rst_n)
      need == 2'b11 && mshr_idle >= 2 && victim_found == 2'b11 |-> lookup_alloc == 2'b11);

  // fill reads, one per cycle, oldest first
  a_fill_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_request != '0 || fill_waiting != 0 |-> fill_read);

  a_fill_wait :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_waiting) <= FILL_WAIT);

  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_request == 2'b11 && fill_waiting == 0 |=> fill_read && fill_waiting == 1);

  a_mshr_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) install |-> mshr_busy[install_mshr]);

  for (genvar m = 0; m < MSHRS; m++) begin : g_mshr
    a_list_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(mshr_count[m]) <= LIST_DEPTH);

    a_idle_empty :
    assert property (@(posedge clk) disable iff (!rst_n) !mshr_busy[m] |-> mshr_count[m] == 0);
  end

  // write-back queue
  a_wbq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_push != '0 |-> int'(wb_count) + $countones(
      wb_push
  ) <= WBQ_DEPTH);

  a_wbq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) wb_pop |-> wb_count != 0);

  a_way_free :
  assert property (@(posedge clk) disable iff (!rst_n) way_valid |-> !way_held[way_given]);

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    // verdict timing
    a_verdict_after_record :
    assert property (@(posedge clk) disable iff (!rst_n) s_rec_valid[i] |-> ##2 m_verdict_valid[i]);

    a_verdict_has_record :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n, 1
    ) && $past(
        rst_n, 2
    ) && m_verdict_valid[i] |-> $past(
        s_rec_valid[i], 2
    ));

    a_conf_valid :
    assert property (@(posedge clk) disable iff (!rst_n) m_verdict_conf[i] |-> m_verdict_valid[i]);

    a_conf_stride :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_verdict_conf[i] |-> m_verdict_stride[i*`MPF_STRIDE_W+:`MPF_STRIDE_W] != '0);

    // list appends stay inside the miss entry
    a_append_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        append[i] |-> mshr_busy[append_mshr[i]] && append_pos[i] != 0 &&
        int'(append_pos[i]) < LIST_DEPTH);

    // confidence moves by one step and saturates
    a_q_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        hit[i] && match[i] |-> new_q[i] == ((base_q[i] == 2'd3) ? 2'd3 : base_q[i] + 2'd1));

    a_q_step_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        hit[i] && !match[i] |-> new_q[i] == ((base_q[i] == 2'd0) ? 2'd0 : base_q[i] - 2'd1));
  end

  // outputs in and after reset
  logic clocked_reg;

  initial clocked_reg = 1'b0;

  always @(posedge clk) clocked_reg <= 1'b1;

  a_quiet_after_reset :
  assert property (@(posedge clk) clocked_reg && !$past(
      rst_n
  ) |-> m_verdict_valid == '0 && !m_cand_valid);

  a_cand_pf_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cand_valid |-> m_cand_pf_id[`MPF_PF_ID_W-1:SET_W+`MPF_STRIDE_WAY_W] == '0);

  a_cand_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_cand_valid |-> !$isunknown(
      m_cand_va
  ) && !$isunknown(
      m_cand_pf_id
  ));

endmodule

bind mpf_stride mpf_stride_checker #(
    .MSHRS     (MSHRS),
    .MSHR_W    (MSHR_W),
    .COUNT_W   (COUNT_W),
    .LIST_DEPTH(LIST_DEPTH),
    .WBQ_DEPTH (WBQ_DEPTH),
    .WBQ_W     (WBQ_COUNT_W),
    .FQ_W      (FQ_COUNT_W),
    .FILL_WAIT (MSHRS / 2)
) u_mpf_stride_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_rec_valid     (s_rec_valid),
    .m_verdict_valid (m_verdict_valid),
    .m_verdict_conf  (m_verdict_conf),
    .m_verdict_stride(m_verdict_stride),
    .m_cand_valid    (m_cand_valid),
    .m_cand_va       (m_cand_va),
    .m_cand_pf_id    (m_cand_pf_id),
    .slot_state      (slot_state_reg),
    .slot_hash       (slot_hash_reg),
    .slot_way        (slot_way_reg),
    .slot_way_known  (slot_way_known_reg),
    .mshr_busy       (mshr_busy_reg),
    .mshr_count      (mshr_count_reg),
    .need            (need),
    .victim_found    (victim_found),
    .lookup_alloc    (a_alloc),
    .alloc           (u_alloc),
    .alloc_mshr      (u_mshr),
    .alloc_slot      (u_victim),
    .fill_request    (u_alloc),
    .fill_read       (u_fill.fill_read),
    .fill_waiting    (u_fill.fq_count_reg),
    .install         (inst_valid),
    .install_mshr    (inst_mshr),
    .append          (u_append),
    .append_mshr     (append_mshr),
    .append_pos      (append_pos),
    .hit             (u_hit),
    .match           (match),
    .base_q          (base_q),
    .new_q           (new_q),
    .wb_push         (u_wb_push),
    .wb_pop          (u_fill.wbq_pop),
    .wb_count        (wb_count),
    .way_valid       (way_valid),
    .way_given       (way_given),
    .way_held        (u_fill.f1_held)
);
