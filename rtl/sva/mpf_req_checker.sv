`include "mpf_defs.vh"

module mpf_req_checker (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rst_por_n,
    input logic                          s_ctx_switch,
    input logic [        `MPF_GEN_W-1:0] ctx_gen,
    input logic                          xlat_flush,
    input logic [       `MPF_TGEN_W-1:0] xlat_tgen,
    input logic                          m_l2_req_valid,
    input logic                          m_l2_req_ready,
    input logic [   `MPF_REQ_TYPE_W-1:0] m_l2_req_type,
    input logic [    `MPF_PA_LINE_W-1:0] m_l2_req_line,
    input logic [     `MPF_L2_TAG_W-1:0] m_l2_req_tag,
    input logic [      `MPF_PF_ID_W-1:0] m_l2_req_pf_id,
    input logic                          m_l2_rsp_valid,
    input logic [     `MPF_L2_TAG_W-1:0] m_l2_rsp_tag,
    input logic [    `MPF_PA_LINE_W-1:0] m_l2_rsp_line,
    input logic                          m_l2_rsp_ready,
    input logic                          lookup_hit,
    input logic                          lookup_read_hit,
    input logic                          push,
    input logic [    `MPF_PA_LINE_W-1:0] push_line,
    input logic                          push_read,
    input logic [        `MPF_GEN_W-1:0] push_gen,
    input logic [       `MPF_TGEN_W-1:0] push_tgen,
    input logic [                   1:0] q_valid,
    input logic [  `MPF_ORT_ENTRIES-1:0] ort_valid,
    input logic [  `MPF_ORT_ENTRIES-1:0] ort_stale,
    input logic [  `MPF_ORT_ENTRIES-1:0] ort_issued,
    input logic                          ort_alloc,
    input logic [     `MPF_L2_TAG_W-1:0] ort_alloc_index,
    input logic [    `MPF_PA_LINE_W-1:0] ort_pa_line    [  `MPF_ORT_ENTRIES],
    input logic [                   1:0] wait_state     [`MPF_CHASE_ENTRIES],
    input logic                          word_send,
    input logic [`MPF_CHASE_ENTRIES-1:0] word_pick,
    input logic                          note_send,
    input logic [`MPF_CHASE_ENTRIES-1:0] note_pick
);

  localparam logic [1:0] WAIT_WORD = 2'd2;
  localparam logic [1:0] WAIT_NOTE = 2'd3;

  // request channel
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_l2_req_valid && !m_l2_req_ready && !s_ctx_switch && !xlat_flush |=>
      (m_l2_req_valid || xlat_flush) && $stable(
      m_l2_req_type
  ) && $stable(
      m_l2_req_line
  ) && $stable(
      m_l2_req_tag
  ) && $stable(
      m_l2_req_pf_id
  ));

  a_req_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_l2_req_valid && !m_l2_rsp_ready);

  // output queue
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !q_valid[1]);

  a_queue_no_hole :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid != 2'b10);

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_l2_req_valid |-> q_valid[0]);

  a_queue_latency :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> m_l2_req_valid || xlat_flush);

  a_no_issue_on_flush_line :
  assert property (@(posedge clk) disable iff (!rst_n) xlat_flush |-> !m_l2_req_valid);

  a_queue_current_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> push_gen == ctx_gen && push_tgen == xlat_tgen);

  // nothing enters in the cycle of a context switch, so the queue is empty after it
  a_switch_empties_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ctx_switch |=> q_valid == 2'b00 && !m_l2_req_valid);

  // shadow of the filter window, with the kind of each entry
  logic [`MPF_PA_LINE_W-1:0] window_line[`MPF_FILTER_ENTRIES];
  logic [`MPF_FILTER_ENTRIES-1:0] window_valid;
  logic [`MPF_FILTER_ENTRIES-1:0] window_read;
  logic [`MPF_FILTER_IDX_W-1:0] window_ptr;
  logic window_hit;
  logic window_read_hit;

  always_comb begin
    window_hit = 1'b0;
    window_read_hit = 1'b0;
    for (int i = 0; i < `MPF_FILTER_ENTRIES; i++) begin
      if (window_valid[i] && window_line[i] == push_line) begin
        window_hit = 1'b1;
        if (window_read[i]) window_read_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid <= '0;
      window_ptr   <= '0;
    end else if (push) begin
      window_valid[window_ptr] <= 1'b1;
      window_line[window_ptr]  <= push_line;
      window_read[window_ptr]  <= push_read;
      window_ptr               <= window_ptr + 1'b1;
    end
  end

  // a line is prefetched at most once and value-read at most once in the window
  a_no_repeat_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (push_read ? !window_read_hit : !window_hit));

  a_filter_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_hit == window_hit && lookup_read_hit == window_read_hit);

  // Reads the L2 holds, kept across a reset by rst_n alone like the unit's
  // reservations, so a tag reused before its answer is caught.
  logic [`MPF_ORT_ENTRIES-1:0] held;
  logic [  `MPF_PA_LINE_W-1:0] held_line[`MPF_ORT_ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_por_n) begin
      held <= '0;
    end else begin
      if (m_l2_rsp_valid && m_l2_rsp_ready && held[m_l2_rsp_tag] &&
          held_line[m_l2_rsp_tag] == m_l2_rsp_line)
        held[m_l2_rsp_tag] <= 1'b0;
      if (m_l2_req_valid && m_l2_req_ready && m_l2_req_type == `MPF_REQ_VREAD) begin
        held[m_l2_req_tag]      <= 1'b1;
        held_line[m_l2_req_tag] <= m_l2_req_line;
      end
    end
  end

  a_tag_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_l2_req_valid && m_l2_req_type == `MPF_REQ_VREAD |-> !held[m_l2_req_tag]);

  a_alloc_not_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      ort_alloc |-> !ort_valid[ort_alloc_index] && !ort_issued[ort_alloc_index]);

  a_reserved_matches_held :
  assert property (@(posedge clk) disable iff (!rst_n) ort_issued == held);

  // one read per line
  logic line_shared;

  always_comb begin
    line_shared = 1'b0;
    for (int a = 0; a < `MPF_ORT_ENTRIES; a++) begin
      for (int b = a + 1; b < `MPF_ORT_ENTRIES; b++) begin
        if (ort_valid[a] && !ort_stale[a] && ort_valid[b] && !ort_stale[b] &&
            ort_pa_line[a] == ort_pa_line[b])
          line_shared = 1'b1;
      end
    end
  end

  a_one_read_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_shared);

  // delivery bound: cycles a waiter has had a word or notice ready without being picked
  logic [7:0] word_age[`MPF_CHASE_ENTRIES];
  logic [7:0] note_age[`MPF_CHASE_ENTRIES];
  logic word_overdue;
  logic note_overdue;

  always_ff @(posedge clk) begin
    for (int w = 0; w < `MPF_CHASE_ENTRIES; w++) begin
      if (!rst_n || s_ctx_switch || wait_state[w] != WAIT_WORD || (word_send && word_pick[w]))
        word_age[w] <= 8'd0;
      else if (word_age[w] != 8'hff) word_age[w] <= word_age[w] + 8'd1;
      if (!rst_n || s_ctx_switch || wait_state[w] != WAIT_NOTE || (note_send && note_pick[w]))
        note_age[w] <= 8'd0;
      else if (note_age[w] != 8'hff) note_age[w] <= note_age[w] + 8'd1;
    end
  end

  always_comb begin
    word_overdue = 1'b0;
    note_overdue = 1'b0;
    for (int w = 0; w < `MPF_CHASE_ENTRIES; w++) begin
      if (word_age[w] >= `MPF_CHASE_ENTRIES) word_overdue = 1'b1;
      if (note_age[w] >= `MPF_CHASE_ENTRIES) note_overdue = 1'b1;
    end
  end

  a_word_within_entries :
  assert property (@(posedge clk) disable iff (!rst_n) !word_overdue);

  a_note_within_entries :
  assert property (@(posedge clk) disable iff (!rst_n) !note_overdue);

endmodule

bind mpf_req mpf_req_checker u_mpf_req_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rst_por_n      (rst_por_n),
    .s_ctx_switch   (s_ctx_switch),
    .ctx_gen        (ctx_gen),
    .xlat_flush     (xlat_flush),
    .xlat_tgen      (xlat_tgen),
    .m_l2_req_valid (m_l2_req_valid),
    .m_l2_req_ready (m_l2_req_ready),
    .m_l2_req_type  (m_l2_req_type),
    .m_l2_req_line  (m_l2_req_line),
    .m_l2_req_tag   (m_l2_req_tag),
    .m_l2_req_pf_id (m_l2_req_pf_id),
    .m_l2_rsp_valid (m_l2_rsp_valid),
    .m_l2_rsp_tag   (m_l2_rsp_tag),
    .m_l2_rsp_line  (m_l2_rsp_line),
    .m_l2_rsp_ready (m_l2_rsp_ready),
    .lookup_hit     (filter_hit),
    .lookup_read_hit(filter_read_hit),
    .push           (enqueue),
    .push_line      (s_xreq_pa_line),
    .push_read      (xreq_read),
    .push_gen       (s_xreq_gen),
    .push_tgen      (s_xreq_tgen),
    .q_valid        (queue_valid_reg),
    .ort_valid      (ort_valid_reg),
    .ort_stale      (ort_stale_reg),
    .ort_issued     (ort_issued_reg),
    .ort_alloc      (ort_alloc),
    .ort_alloc_index(ort_alloc_index),
    .ort_pa_line    (ort_pa_line_reg),
    .wait_state     (wait_state_reg),
    .word_send      (word_send),
    .word_pick      (word_pick_onehot),
    .note_send      (note_send),
    .note_pick      (note_pick_onehot)
);
