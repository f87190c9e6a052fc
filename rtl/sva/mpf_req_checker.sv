`include "mpf_defs.vh"

module mpf_req_checker (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ctx_switch,
    input logic [        `MPF_GEN_W-1:0] ctx_gen,
    input logic                          xlat_flush,
    input logic [       `MPF_TGEN_W-1:0] xlat_tgen,
    input logic                          m_l2_req_valid,
    input logic                          m_l2_req_ready,
    input logic [   `MPF_REQ_TYPE_W-1:0] m_l2_req_type,
    input logic [    `MPF_PA_LINE_W-1:0] m_l2_req_line,
    input logic [     `MPF_L2_TAG_W-1:0] m_l2_req_tag,
    input logic [      `MPF_PF_ID_W-1:0] m_l2_req_pf_id,
    input logic                          push,
    input logic [    `MPF_PA_LINE_W-1:0] push_line,
    input logic [        `MPF_GEN_W-1:0] push_gen,
    input logic [       `MPF_TGEN_W-1:0] push_tgen,
    input logic [                   1:0] q_valid,
    input logic [  `MPF_ORT_ENTRIES-1:0] ort_valid,
    input logic [  `MPF_ORT_ENTRIES-1:0] ort_stale,
    input logic [    `MPF_PA_LINE_W-1:0] ort_pa_line   [  `MPF_ORT_ENTRIES],
    input logic [                   1:0] wait_state    [`MPF_CHASE_ENTRIES],
    input logic [`MPF_CHASE_ENTRIES-1:0] wait_owner,
    input logic [     `MPF_L2_TAG_W-1:0] wait_ort      [`MPF_CHASE_ENTRIES]
);

  localparam logic [1:0] WAIT_ORT = 2'd1;

  // request channel
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_l2_req_valid && !m_l2_req_ready && !ctx_switch && !xlat_flush |=>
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
  assert property (@(posedge clk) !rst_n |-> !m_l2_req_valid);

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

  // shadow of the filter window
  logic [`MPF_PA_LINE_W-1:0] window_line[`MPF_FILTER_ENTRIES];
  logic [`MPF_FILTER_ENTRIES-1:0] window_valid;
  logic [`MPF_FILTER_IDX_W-1:0] window_ptr;
  logic window_hit;

  always_comb begin
    window_hit = 1'b0;
    for (int i = 0; i < `MPF_FILTER_ENTRIES; i++) begin
      if (window_valid[i] && window_line[i] == push_line) window_hit = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid <= '0;
      window_ptr   <= '0;
    end else if (push) begin
      window_valid[window_ptr] <= 1'b1;
      window_line[window_ptr]  <= push_line;
      window_ptr               <= window_ptr + 1'b1;
    end
  end

  a_no_repeat_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !window_hit);

  // one read per line, one owner per read
  logic line_shared;
  logic owner_shared;
  int   owners;

  always_comb begin
    line_shared  = 1'b0;
    owner_shared = 1'b0;
    for (int a = 0; a < `MPF_ORT_ENTRIES; a++) begin
      for (int b = a + 1; b < `MPF_ORT_ENTRIES; b++) begin
        if (ort_valid[a] && !ort_stale[a] && ort_valid[b] && !ort_stale[b] &&
            ort_pa_line[a] == ort_pa_line[b])
          line_shared = 1'b1;
      end
      owners = 0;
      for (int w = 0; w < `MPF_CHASE_ENTRIES; w++) begin
        if (wait_owner[w] && wait_state[w] == WAIT_ORT && wait_ort[w] == a[`MPF_L2_TAG_W-1:0])
          owners++;
      end
      if (ort_valid[a] && !ort_stale[a] && owners > 1) owner_shared = 1'b1;
    end
  end

  a_one_read_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_shared);

  a_one_owner_per_read :
  assert property (@(posedge clk) disable iff (!rst_n) !owner_shared);

endmodule

bind mpf_req mpf_req_checker u_mpf_req_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctx_switch    (ctx_switch),
    .ctx_gen       (ctx_gen),
    .xlat_flush    (xlat_flush),
    .xlat_tgen     (xlat_tgen),
    .m_l2_req_valid(m_l2_req_valid),
    .m_l2_req_ready(m_l2_req_ready),
    .m_l2_req_type (m_l2_req_type),
    .m_l2_req_line (m_l2_req_line),
    .m_l2_req_tag  (m_l2_req_tag),
    .m_l2_req_pf_id(m_l2_req_pf_id),
    .push          (push),
    .push_line     (s_xreq_pa_line),
    .push_gen      (s_xreq_gen),
    .push_tgen     (s_xreq_tgen),
    .q_valid       (queue_valid_reg),
    .ort_valid     (ort_valid_reg),
    .ort_stale     (ort_stale_reg),
    .ort_pa_line   (ort_pa_line_reg),
    .wait_state    (wait_state_reg),
    .wait_owner    (wait_owner_reg),
    .wait_ort      (wait_ort_reg)
);
