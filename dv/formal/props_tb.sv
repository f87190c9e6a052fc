`include "mpf_defs.vh"

module props_tb;

  localparam integer CYCLES = 40000;
  localparam integer LQ_DEPTH = `MPF_LINK_QUEUE_DEPTH;
  localparam integer LQ_PTR_W = $clog2(LQ_DEPTH);
  localparam integer LQ_DATA_W = 16;
  localparam integer LQ_VERDICT_W = 8;
  localparam integer XQ_WIDTH = 8;
  localparam integer LINES = 96;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg clear = 1'b0;
  integer cycle;
  integer seed;

  always #5 clk = ~clk;

  // link op queue
  reg  [               1:0] lq_push_valid = 2'b00;
  reg  [   2*LQ_DATA_W-1:0] lq_push_data = '0;
  wire [               1:0] lq_push_accept;
  wire [    2*LQ_PTR_W-1:0] lq_push_slot;
  reg  [               1:0] lq_verdict_write = 2'b00;
  reg  [    2*LQ_PTR_W-1:0] lq_verdict_slot = '0;
  reg  [2*LQ_VERDICT_W-1:0] lq_verdict_data = '0;
  reg                       lq_pop = 1'b0;
  wire                      lq_head_valid;
  wire [      LQ_PTR_W-1:0] lq_head_slot;
  wire [     LQ_DATA_W-1:0] lq_head_data;
  wire [  LQ_VERDICT_W-1:0] lq_head_verdict;

  mpf_link_queue #(
      .DEPTH    (LQ_DEPTH),
      .PTR_W    (LQ_PTR_W),
      .DATA_W   (LQ_DATA_W),
      .VERDICT_W(LQ_VERDICT_W)
  ) u_link_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .push_valid   (lq_push_valid),
      .push_data    (lq_push_data),
      .push_accept  (lq_push_accept),
      .push_slot    (lq_push_slot),
      .verdict_write(lq_verdict_write),
      .verdict_slot (lq_verdict_slot),
      .verdict_data (lq_verdict_data),
      .pop          (lq_pop),
      .head_valid   (lq_head_valid),
      .head_slot    (lq_head_slot),
      .head_data    (lq_head_data),
      .head_verdict (lq_head_verdict)
  );

  // direct candidate queue and notice queue shapes
  reg  [           1:0] dq_valid = 2'b00;
  reg  [2*XQ_WIDTH-1:0] dq_data = '0;
  wire [           1:0] dq_drop;
  wire                  dq_m_valid;
  reg                   dq_m_ready = 1'b0;
  wire [  XQ_WIDTH-1:0] dq_m_data;
  wire [           2:0] dq_count;

  mpf_xlat_queue #(
      .DEPTH  (`MPF_CAND_QUEUE_DEPTH),
      .WIDTH  (XQ_WIDTH),
      .LANES  (2),
      .BYPASS (1),
      .COUNT_W(3)
  ) u_direct_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(dq_valid),
      .s_data (dq_data),
      .s_drop (dq_drop),
      .m_valid(dq_m_valid),
      .m_ready(dq_m_ready),
      .m_data (dq_m_data),
      .count  (dq_count)
  );

  reg  [           3:0] nq_valid = 4'b0000;
  reg  [4*XQ_WIDTH-1:0] nq_data = '0;
  wire [           3:0] nq_drop;
  wire                  nq_m_valid;
  reg                   nq_m_ready = 1'b0;
  wire [  XQ_WIDTH-1:0] nq_m_data;
  wire [           3:0] nq_count;

  mpf_xlat_queue #(
      .DEPTH  (10),
      .WIDTH  (XQ_WIDTH),
      .LANES  (4),
      .BYPASS (0),
      .COUNT_W(4)
  ) u_notice_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(nq_valid),
      .s_data (nq_data),
      .s_drop (nq_drop),
      .m_valid(nq_m_valid),
      .m_ready(nq_m_ready),
      .m_data (nq_m_data),
      .count  (nq_count)
  );

  // recent-line filter
  reg  [`MPF_PA_LINE_W-1:0] line_pool           [0:LINES-1];
  reg  [`MPF_PA_LINE_W-1:0] lookup_line = '0;
  wire                      lookup_hit;
  wire                      lookup_read_hit;
  reg                       insert_valid = 1'b0;
  reg  [`MPF_PA_LINE_W-1:0] insert_line = '0;
  reg                       insert_read = 1'b0;

  mpf_req_filter u_filter (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_line    (lookup_line),
      .lookup_hit     (lookup_hit),
      .lookup_read_hit(lookup_read_hit),
      .insert_valid   (insert_valid),
      .insert_line    (insert_line),
      .insert_read    (insert_read)
  );


  // read table, waiters and l2 channel
  localparam integer OWNERS = `MPF_CHASE_ENTRIES;
  localparam integer REQ_LINES = 160;

  reg                                    rq_switch = 1'b0;
  reg  [                 `MPF_GEN_W-1:0] rq_gen = '0;
  reg                                    rq_flush = 1'b0;
  reg  [                `MPF_TGEN_W-1:0] rq_tgen = '0;
  reg                                    rq_xreq_valid = 1'b0;
  wire                                   rq_xreq_ready;
  reg  [            `MPF_REQ_TYPE_W-1:0] rq_xreq_type = '0;
  reg  [             `MPF_PA_LINE_W-1:0] rq_xreq_pa_line = '0;
  reg  [             `MPF_VA_LINE_W-1:0] rq_xreq_va_line = '0;
  reg  [                            2:0] rq_xreq_word = '0;
  reg  [                 `MPF_GEN_W-1:0] rq_xreq_gen = '0;
  reg  [                `MPF_TGEN_W-1:0] rq_xreq_tgen = '0;
  reg  [           `MPF_CHASE_IDX_W-1:0] rq_xreq_owner = '0;
  reg  [           `MPF_CHASE_GEN_W-1:0] rq_xreq_owner_gen = '0;
  reg                                    rq_lread_valid = 1'b0;
  wire                                   rq_lread_ready;
  reg  [             `MPF_VA_LINE_W-1:0] rq_lread_line = '0;
  reg  [                            2:0] rq_lread_word = '0;
  reg  [           `MPF_CHASE_IDX_W-1:0] rq_lread_owner = '0;
  reg  [           `MPF_CHASE_GEN_W-1:0] rq_lread_owner_gen = '0;
  reg  [                 `MPF_GEN_W-1:0] rq_lread_gen = '0;
  wire                                   rq_word_valid;
  wire [           `MPF_CHASE_IDX_W-1:0] rq_word_owner;
  wire [           `MPF_CHASE_GEN_W-1:0] rq_word_owner_gen;
  wire [                `MPF_WORD_W-1:0] rq_word_data;
  wire                                   rq_note_valid;
  wire [           `MPF_CHASE_IDX_W-1:0] rq_note_owner;
  wire [           `MPF_CHASE_GEN_W-1:0] rq_note_owner_gen;
  wire [                `MPF_NOTE_W-1:0] rq_note_reason;
  wire                                   rq_l2_req_valid;
  reg                                    rq_l2_req_ready = 1'b0;
  wire [            `MPF_REQ_TYPE_W-1:0] rq_l2_req_type;
  wire [             `MPF_PA_LINE_W-1:0] rq_l2_req_line;
  wire [              `MPF_L2_TAG_W-1:0] rq_l2_req_tag;
  wire [               `MPF_PF_ID_W-1:0] rq_l2_req_pf_id;
  reg                                    rq_rsp_valid = 1'b0;
  wire                                   rq_rsp_ready;
  reg  [              `MPF_L2_TAG_W-1:0] rq_rsp_tag = '0;
  reg  [             `MPF_PA_LINE_W-1:0] rq_rsp_line = '0;
  reg  [                `MPF_LINE_W-1:0] rq_rsp_data = '0;
  reg                                    rq_rsp_error = 1'b0;
  wire                                   rq_issue_valid;
  wire [            `MPF_REQ_TYPE_W-1:0] rq_issue_type;
  wire [               `MPF_PF_ID_W-1:0] rq_issue_pf_id;
  wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] rq_cnt_inc;

  mpf_req u_req (
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_por_n        (rst_n),
      .s_ctx_switch     (rq_switch),
      .ctx_gen          (rq_gen),
      .xlat_flush       (rq_flush),
      .xlat_tgen        (rq_tgen),
      .s_xreq_valid     (rq_xreq_valid),
      .s_xreq_ready     (rq_xreq_ready),
      .s_xreq_type      (rq_xreq_type),
      .s_xreq_pa_line   (rq_xreq_pa_line),
      .s_xreq_va_line   (rq_xreq_va_line),
      .s_xreq_word      (rq_xreq_word),
      .s_xreq_pf_id     (12'd0),
      .s_xreq_gen       (rq_xreq_gen),
      .s_xreq_tgen      (rq_xreq_tgen),
      .s_xreq_owner     (rq_xreq_owner),
      .s_xreq_owner_gen (rq_xreq_owner_gen),
      .s_lread_valid    (rq_lread_valid),
      .s_lread_ready    (rq_lread_ready),
      .s_lread_line     (rq_lread_line),
      .s_lread_word     (rq_lread_word),
      .s_lread_owner    (rq_lread_owner),
      .s_lread_owner_gen(rq_lread_owner_gen),
      .s_lread_gen      (rq_lread_gen),
      .m_word_valid     (rq_word_valid),
      .m_word_owner     (rq_word_owner),
      .m_word_owner_gen (rq_word_owner_gen),
      .m_word_data      (rq_word_data),
      .m_rnote_valid    (rq_note_valid),
      .m_rnote_owner    (rq_note_owner),
      .m_rnote_owner_gen(rq_note_owner_gen),
      .m_rnote_reason   (rq_note_reason),
      .m_l2_req_valid   (rq_l2_req_valid),
      .m_l2_req_ready   (rq_l2_req_ready),
      .m_l2_req_type    (rq_l2_req_type),
      .m_l2_req_line    (rq_l2_req_line),
      .m_l2_req_tag     (rq_l2_req_tag),
      .m_l2_req_pf_id   (rq_l2_req_pf_id),
      .m_l2_rsp_valid   (rq_rsp_valid),
      .m_l2_rsp_ready   (rq_rsp_ready),
      .m_l2_rsp_tag     (rq_rsp_tag),
      .m_l2_rsp_line    (rq_rsp_line),
      .m_l2_rsp_data    (rq_rsp_data),
      .m_l2_rsp_error   (rq_rsp_error),
      .m_issue_valid    (rq_issue_valid),
      .m_issue_type     (rq_issue_type),
      .m_issue_pf_id    (rq_issue_pf_id),
      .m_cnt_inc        (rq_cnt_inc)
  );

  // chain tracker
  localparam integer CH_ENTRIES = `MPF_CHASE_ENTRIES;
  localparam integer PRODUCERS = 6;

  reg  [                 `MPF_HOP_W-1:0] ch_hop_limit = 4'd8;
  reg                                    ch_switch = 1'b0;
  reg  [                 `MPF_GEN_W-1:0] ch_gen = '0;
  reg  [                            1:0] ch_alloc_valid = 2'b00;
  reg  [                            3:0] ch_alloc_kind = '0;
  reg  [          2*`MPF_LINK_IDX_W-1:0] ch_alloc_index = '0;
  reg  [               2*`MPF_GEN_W-1:0] ch_alloc_gen = '0;
  reg  [                2*`MPF_VA_W-1:0] ch_alloc_va = '0;
  reg  [                            1:0] ch_alloc_va_ok = 2'b11;
  reg  [            2*`MPF_FUNCT3_W-1:0] ch_alloc_funct3 = {2{3'd3}};
  reg  [                            7:0] ch_alloc_slot_valid = '0;
  reg  [                            7:0] ch_alloc_slot_self = '0;
  reg  [           2*4*`MPF_ALPHA_W-1:0] ch_alloc_slot_alpha = '0;
  reg  [            2*4*`MPF_BETA_W-1:0] ch_alloc_slot_beta = '0;
  reg  [                            1:0] ch_probe_valid = 2'b00;
  reg  [          2*`MPF_LINK_IDX_W-1:0] ch_probe_index = '0;
  reg  [           2*`MPF_VA_LINE_W-1:0] ch_probe_line = '0;
  reg  [          2*`MPF_LINE_OFF_W-1:0] ch_probe_offset = '0;
  reg  [               2*`MPF_GEN_W-1:0] ch_probe_gen = '0;
  wire [                 CH_ENTRIES-1:0] ch_hop_valid;
  wire [ CH_ENTRIES*`MPF_LINK_IDX_W-1:0] ch_hop_index;
  wire                                   ch_cevt_valid;
  wire [            `MPF_LINK_IDX_W-1:0] ch_cevt_index;
  wire [                `MPF_CEVT_W-1:0] ch_cevt_kind;
  wire                                   ch_vread_valid;
  wire [                  `MPF_VA_W-1:0] ch_vread_va;
  wire                                   ch_vread_va_ok;
  wire [              `MPF_FUNCT3_W-1:0] ch_vread_funct3;
  wire [           `MPF_CHASE_IDX_W-1:0] ch_vread_owner;
  wire [           `MPF_CHASE_GEN_W-1:0] ch_vread_owner_gen;
  wire [                 `MPF_GEN_W-1:0] ch_vread_gen;
  wire                                   ch_cand_valid;
  wire [                  `MPF_VA_W-1:0] ch_cand_va;
  wire                                   ch_cand_va_ok;
  wire [               `MPF_PF_ID_W-1:0] ch_cand_pf_id;
  wire [                 `MPF_GEN_W-1:0] ch_cand_gen;
  wire                                   ch_lread_valid;
  reg                                    ch_lread_ready = 1'b0;
  wire [             `MPF_VA_LINE_W-1:0] ch_lread_line;
  wire [                            2:0] ch_lread_word;
  wire [           `MPF_CHASE_IDX_W-1:0] ch_lread_owner;
  wire [           `MPF_CHASE_GEN_W-1:0] ch_lread_owner_gen;
  wire [                 `MPF_GEN_W-1:0] ch_lread_gen;
  reg                                    ch_word_valid = 1'b0;
  reg  [           `MPF_CHASE_IDX_W-1:0] ch_word_owner = '0;
  reg  [           `MPF_CHASE_GEN_W-1:0] ch_word_owner_gen = '0;
  reg  [                `MPF_WORD_W-1:0] ch_word_data = '0;
  reg                                    ch_xnote_valid = 1'b0;
  reg  [           `MPF_CHASE_IDX_W-1:0] ch_xnote_owner = '0;
  reg  [           `MPF_CHASE_GEN_W-1:0] ch_xnote_owner_gen = '0;
  reg                                    ch_rnote_valid = 1'b0;
  reg  [           `MPF_CHASE_IDX_W-1:0] ch_rnote_owner = '0;
  reg  [           `MPF_CHASE_GEN_W-1:0] ch_rnote_owner_gen = '0;
  wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] ch_cnt_inc;

  mpf_chase u_chase (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_hop_limit    (ch_hop_limit),
      .ctx_switch        (ch_switch),
      .ctx_gen           (ch_gen),
      .s_alloc_valid     (ch_alloc_valid),
      .s_alloc_kind      (ch_alloc_kind),
      .s_alloc_index     (ch_alloc_index),
      .s_alloc_gen       (ch_alloc_gen),
      .s_alloc_va        (ch_alloc_va),
      .s_alloc_va_ok     (ch_alloc_va_ok),
      .s_alloc_funct3    (ch_alloc_funct3),
      .s_alloc_slot_valid(ch_alloc_slot_valid),
      .s_alloc_slot_self (ch_alloc_slot_self),
      .s_alloc_slot_alpha(ch_alloc_slot_alpha),
      .s_alloc_slot_beta (ch_alloc_slot_beta),
      .s_probe_valid     (ch_probe_valid),
      .s_probe_index     (ch_probe_index),
      .s_probe_line      (ch_probe_line),
      .s_probe_offset    (ch_probe_offset),
      .s_probe_gen       (ch_probe_gen),
      .m_hop_valid       (ch_hop_valid),
      .m_hop_index       (ch_hop_index),
      .m_cevt_valid      (ch_cevt_valid),
      .m_cevt_index      (ch_cevt_index),
      .m_cevt_kind       (ch_cevt_kind),
      .m_vread_valid     (ch_vread_valid),
      .m_vread_va        (ch_vread_va),
      .m_vread_va_ok     (ch_vread_va_ok),
      .m_vread_funct3    (ch_vread_funct3),
      .m_vread_owner     (ch_vread_owner),
      .m_vread_owner_gen (ch_vread_owner_gen),
      .m_vread_gen       (ch_vread_gen),
      .m_cand_valid      (ch_cand_valid),
      .m_cand_va         (ch_cand_va),
      .m_cand_va_ok      (ch_cand_va_ok),
      .m_cand_pf_id      (ch_cand_pf_id),
      .m_cand_gen        (ch_cand_gen),
      .m_lread_valid     (ch_lread_valid),
      .m_lread_ready     (ch_lread_ready),
      .m_lread_line      (ch_lread_line),
      .m_lread_word      (ch_lread_word),
      .m_lread_owner     (ch_lread_owner),
      .m_lread_owner_gen (ch_lread_owner_gen),
      .m_lread_gen       (ch_lread_gen),
      .s_word_valid      (ch_word_valid),
      .s_word_owner      (ch_word_owner),
      .s_word_owner_gen  (ch_word_owner_gen),
      .s_word_data       (ch_word_data),
      .s_xnote_valid     (ch_xnote_valid),
      .s_xnote_owner     (ch_xnote_owner),
      .s_xnote_owner_gen (ch_xnote_owner_gen),
      .s_xnote_reason    (`MPF_NOTE_NULL),
      .s_rnote_valid     (ch_rnote_valid),
      .s_rnote_owner     (ch_rnote_owner),
      .s_rnote_owner_gen (ch_rnote_owner_gen),
      .s_rnote_reason    (`MPF_NOTE_DUP),
      .m_cnt_inc         (ch_cnt_inc)
  );

  // slots held by the link queue, for verdict writes
  int live_slots[$];
  int lq_full_drops = 0;
  int lq_double_pushes = 0;
  int lq_verdicts = 0;
  int dq_drops = 0;
  int dq_bypass_pops = 0;
  int nq_drops = 0;
  int filter_hits = 0;
  int filter_read_hits = 0;
  int filter_misses = 0;
  int push_rate = 50;
  int pop_rate = 50;
  int ready_rate = 50;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      live_slots.delete();
    end else begin
      if (lq_pop && lq_head_valid) void'(live_slots.pop_front());
      if (lq_push_accept[0]) live_slots.push_back(int'(lq_push_slot[0+:LQ_PTR_W]));
      if (lq_push_accept[1]) live_slots.push_back(int'(lq_push_slot[LQ_PTR_W+:LQ_PTR_W]));
    end
    if (rst_n) begin
      if (lq_push_valid[1] && !lq_push_accept[1]) lq_full_drops++;
      if (&lq_push_accept) lq_double_pushes++;
      if (|lq_verdict_write) lq_verdicts++;
      if (|dq_drop) dq_drops++;
      if (dq_m_valid && dq_m_ready && dq_count == 0) dq_bypass_pops++;
      if (|nq_drop) nq_drops++;
      if (lookup_hit) filter_hits++;
      else filter_misses++;
      if (lookup_read_hit) filter_read_hits++;
    end
  end


  // reads held by the l2 model, and chase entries waiting on an answer
  typedef struct {
    int tag;
    longint line;
    int due;
  } l2_read_t;
  l2_read_t l2_reads[$];
  bit owner_busy[OWNERS];
  int rq_words = 0;
  int rq_notes = 0;
  int rq_errors = 0;
  int rq_unmatched = 0;
  int rq_drains = 0;
  int rq_quiet = 0;

  always @(posedge clk) begin
    if (!rst_n || rq_switch) begin
      foreach (owner_busy[w]) owner_busy[w] = 1'b0;
    end else begin
      if (rq_word_valid) owner_busy[rq_word_owner] = 1'b0;
      if (rq_note_valid) owner_busy[rq_note_owner] = 1'b0;
      if (rq_xreq_valid && rq_xreq_ready && rq_xreq_type == `MPF_REQ_VREAD &&
          rq_xreq_gen == rq_gen) begin
        owner_busy[rq_xreq_owner] = 1'b1;
      end
      if (rq_lread_valid && rq_lread_ready && rq_lread_gen == rq_gen) begin
        owner_busy[rq_lread_owner] = 1'b1;
      end
    end
    if (!rst_n) begin
      l2_reads.delete();
    end else if (rq_l2_req_valid && rq_l2_req_ready && rq_l2_req_type == `MPF_REQ_VREAD) begin
      l2_reads.push_back('{int'(rq_l2_req_tag), longint'(rq_l2_req_line), cycle + 1 + $urandom % 20
                         });
    end
    if (rst_n) begin
      if (rq_word_valid) rq_words++;
      if (rq_note_valid) rq_notes++;
      if (rq_cnt_inc[`MPF_CNT_DROP_L2_ERR*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] != 0) rq_errors++;
      if (rq_cnt_inc[`MPF_CNT_DROP_RSP_UNMATCHED*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] != 0)
        rq_unmatched++;
      if (rq_quiet > 0 && u_req.u_req_read_props.drained &&
          u_req.u_req_read_props.shadow.quiet_reg == 8'(OWNERS + 4)) begin
        rq_drains++;
      end
    end
  end

  function automatic int idle_owner(int other);
    int w;
    for (int k = 0; k < 8; k++) begin
      w = $urandom % OWNERS;
      if (!owner_busy[w] && w != other) return w;
    end
    return -1;
  endfunction

  task automatic drive_req();
    int line;
    int owner;
    int pick;
    bit switch_now;
    bit flush_now;

    switch_now = chance(1) && chance(30);
    flush_now  = chance(1) && chance(30);
    rq_switch <= switch_now;
    rq_flush  <= flush_now;
    if (switch_now) rq_gen <= rq_gen + 1'b1;
    if (flush_now && chance(70)) rq_tgen <= rq_tgen + 1'b1;

    // quiet stretches let every waiter drain
    rq_quiet = (cycle % 2000) >= 1800 ? 1 : 0;

    line = $urandom % REQ_LINES;
    owner = idle_owner(-1);
    rq_xreq_valid <= (rq_quiet == 0) && chance(push_rate) && owner >= 0;
    rq_xreq_type <= chance(60) ? `MPF_REQ_VREAD : (chance(50) ? `MPF_REQ_PF_L1 : `MPF_REQ_PF_L2);
    rq_xreq_pa_line <= `MPF_PA_LINE_W'(line * 7 + 3);
    rq_xreq_va_line <= `MPF_VA_LINE_W'(line * 5 + 1);
    rq_xreq_word <= 3'($urandom);
    rq_xreq_gen <= chance(5) ? rq_gen - 1'b1 : rq_gen;
    rq_xreq_tgen <= chance(5) ? rq_tgen - 1'b1 : rq_tgen;
    rq_xreq_owner <= `MPF_CHASE_IDX_W'(owner);
    rq_xreq_owner_gen <= 3'($urandom);

    line  = $urandom % REQ_LINES;
    owner = idle_owner(owner);
    rq_lread_valid <= (rq_quiet == 0) && chance(push_rate / 3) && owner >= 0;
    rq_lread_line <= `MPF_VA_LINE_W'(line * 5 + 1);
    rq_lread_word <= 3'($urandom);
    rq_lread_owner <= `MPF_CHASE_IDX_W'(owner);
    rq_lread_owner_gen <= 3'($urandom);
    rq_lread_gen <= chance(5) ? rq_gen - 1'b1 : rq_gen;

    rq_l2_req_ready <= (rq_quiet != 0) || chance(ready_rate);

    // l2 answers: a due read, now and then a stray answer
    rq_rsp_valid <= 1'b0;
    rq_rsp_data <= {16{$urandom}};
    rq_rsp_error <= chance(10);
    pick = -1;
    foreach (l2_reads[k]) begin
      if (pick < 0 && l2_reads[k].due <= cycle) pick = k;
    end
    if (pick >= 0 && chance(80)) begin
      rq_rsp_valid <= 1'b1;
      rq_rsp_tag   <= `MPF_L2_TAG_W'(l2_reads[pick].tag);
      rq_rsp_line  <= `MPF_PA_LINE_W'(l2_reads[pick].line);
      l2_reads.delete(pick);
    end else if (chance(2)) begin
      rq_rsp_valid <= 1'b1;
      rq_rsp_tag   <= `MPF_L2_TAG_W'($urandom);
      rq_rsp_line  <= `MPF_PA_LINE_W'(($urandom % REQ_LINES) * 7 + 3);
    end
  endtask

  // reads of the chain tracker still out, answered after a random delay
  typedef struct {
    int owner;
    int gen;
    int due;
  } chase_read_t;
  chase_read_t chase_reads[$];
  int ch_reads = 0;
  int ch_answers = 0;
  int ch_hop_entries = 0;
  int ch_full = 0;
  int ch_life_ends = 0;

  always @(posedge clk) begin
    if (!rst_n || ch_switch) begin
      chase_reads.delete();
    end else begin
      if (ch_vread_valid) begin
        chase_reads.push_back('{int'(ch_vread_owner), int'(ch_vread_owner_gen),
                              cycle + 2 + $urandom % 90});
      end
      if (ch_lread_valid && ch_lread_ready) begin
        chase_reads.push_back('{int'(ch_lread_owner), int'(ch_lread_owner_gen),
                              cycle + 2 + $urandom % 6});
      end
    end
    if (rst_n) begin
      if (ch_vread_valid || (ch_lread_valid && ch_lread_ready)) ch_reads++;
      if (ch_word_valid || ch_xnote_valid || ch_rnote_valid) ch_answers++;
      if ($countones(ch_hop_valid) > 1) ch_hop_entries++;
      if (ch_cnt_inc[`MPF_CNT_DROP_CHASE_FULL*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] != 0) ch_full++;
      if (ch_cnt_inc[`MPF_CNT_CHASE_LIFETIME*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] != 0) ch_life_ends++;
    end
  end

  task automatic drive_chase();
    bit switch_now;
    int index;
    int pick;
    int port;

    switch_now = chance(1) && chance(20);
    ch_switch <= switch_now;
    if (switch_now) ch_gen <= ch_gen + 1'b1;
    ch_hop_limit <= chance(1) ? 4'($urandom) : ch_hop_limit;

    // lane l carries producers of bank l
    for (int l = 0; l < 2; l++) begin
      index = 2 * ($urandom % PRODUCERS) + l;
      ch_alloc_valid[l] <= chance(push_rate / 2);
      ch_alloc_kind[2*l+:2] <= 2'($urandom % 3);
      ch_alloc_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] <= `MPF_LINK_IDX_W'(index);
      ch_alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W] <= (chance(
          5
      ) ? ch_gen - 1'b1 : ch_gen) + (switch_now ? 1'b1 : 1'b0);
      ch_alloc_va[l*`MPF_VA_W+:`MPF_VA_W] <= {48'h0, 10'($urandom % 24), 6'($urandom)};
      ch_alloc_slot_valid[4*l+:4] <= 4'($urandom) | 4'b0001;
      ch_alloc_slot_self[4*l+:4] <= chance(50) ? 4'b0001 : 4'b0000;
      ch_alloc_slot_alpha[8*l+:8] <= 8'($urandom);
      ch_alloc_slot_beta[4*48*l+:4*48] <= {6{$urandom % 64}};
      index = 2 * ($urandom % PRODUCERS) + l;
      ch_probe_valid[l] <= chance(push_rate / 4);
      ch_probe_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] <= `MPF_LINK_IDX_W'(index);
      ch_probe_line[l*`MPF_VA_LINE_W+:`MPF_VA_LINE_W] <= `MPF_VA_LINE_W'($urandom % 24);
      ch_probe_offset[l*`MPF_LINE_OFF_W+:`MPF_LINE_OFF_W] <= 6'($urandom);
      ch_probe_gen[l*`MPF_GEN_W+:`MPF_GEN_W] <= ch_gen + (switch_now ? 1'b1 : 1'b0);
    end
    ch_lread_ready <= chance(ready_rate);

    // one due read answered on one of the three ports
    ch_word_valid  <= 1'b0;
    ch_xnote_valid <= 1'b0;
    ch_rnote_valid <= 1'b0;
    ch_word_data   <= {$urandom % 24, 6'($urandom)};
    pick = -1;
    foreach (chase_reads[k]) begin
      if (pick < 0 && chase_reads[k].due <= cycle) pick = k;
    end
    if (pick >= 0 && !switch_now && chance(80)) begin
      port = $urandom % 10;
      if (port < 7) begin
        ch_word_valid <= 1'b1;
        ch_word_owner <= `MPF_CHASE_IDX_W'(chase_reads[pick].owner);
        ch_word_owner_gen <= `MPF_CHASE_GEN_W'(chase_reads[pick].gen);
      end else if (port < 9) begin
        ch_rnote_valid <= 1'b1;
        ch_rnote_owner <= `MPF_CHASE_IDX_W'(chase_reads[pick].owner);
        ch_rnote_owner_gen <= `MPF_CHASE_GEN_W'(chase_reads[pick].gen);
      end else begin
        ch_xnote_valid <= 1'b1;
        ch_xnote_owner <= `MPF_CHASE_IDX_W'(chase_reads[pick].owner);
        ch_xnote_owner_gen <= `MPF_CHASE_GEN_W'(chase_reads[pick].gen);
      end
      chase_reads.delete(pick);
    end
  endtask

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic drive();
    int first;
    int second;

    // rates change in phases so the queues fill and drain
    if (cycle % 500 == 0) begin
      push_rate  = $urandom % 100;
      pop_rate   = $urandom % 100;
      ready_rate = $urandom % 100;
    end
    rst_n <= !((cycle < 4) || ((cycle % 9973) < 3));
    clear <= chance(1) && chance(20);

    lq_push_valid <= {chance(push_rate), chance(push_rate)};
    lq_push_data <= {16'($urandom), 16'($urandom)};
    lq_pop <= chance(pop_rate);
    lq_verdict_write <= 2'b00;
    if (live_slots.size() > 0 && chance(40)) begin
      first  = live_slots[$urandom%live_slots.size()];
      second = live_slots[$urandom%live_slots.size()];
      lq_verdict_write <= {first != second && chance(50), 1'b1};
      lq_verdict_slot  <= {LQ_PTR_W'(second), LQ_PTR_W'(first)};
      lq_verdict_data  <= 16'($urandom);
    end

    dq_valid <= {chance(push_rate), chance(push_rate)};
    dq_data <= 16'($urandom);
    dq_m_ready <= chance(ready_rate);
    nq_valid <= {
      chance(push_rate / 2), chance(push_rate / 2), chance(push_rate / 2), chance(push_rate / 2)
    };
    nq_data <= $urandom;
    nq_m_ready <= chance(ready_rate);

    insert_valid <= chance(60);
    insert_line <= line_pool[$urandom%LINES];
    insert_read <= chance(50);
    lookup_line <= line_pool[$urandom%LINES];
    drive_req();
    drive_chase();
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 11;
    void'($urandom(seed));
    for (int i = 0; i < LINES; i++) begin
      line_pool[i] = {$urandom, $urandom};
    end
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    $display("activity: link full drops %0d, double pushes %0d, verdicts %0d", lq_full_drops,
             lq_double_pushes, lq_verdicts);
    $display("activity: direct drops %0d, bypass pops %0d, notice drops %0d", dq_drops,
             dq_bypass_pops, nq_drops);
    $display("activity: filter hits %0d, read hits %0d, misses %0d", filter_hits, filter_read_hits,
             filter_misses);
    $display("activity: words %0d, notices %0d, l2 errors %0d, unmatched %0d, drained %0d",
             rq_words, rq_notes, rq_errors, rq_unmatched, rq_drains);
    $display("activity: chase reads %0d, answers %0d, cycles with two hop entries %0d, full %0d",
             ch_reads, ch_answers, ch_hop_entries, ch_full);
    $display("activity: chase lifetime ends %0d", ch_life_ends);
    if (lq_full_drops == 0 || lq_double_pushes == 0 || lq_verdicts == 0 || dq_drops == 0 ||
        dq_bypass_pops == 0 || nq_drops == 0 || filter_hits == 0 || filter_read_hits == 0 || filter_misses == 0 ||
        rq_words == 0 || rq_notes == 0 || rq_errors == 0 || rq_unmatched == 0 ||
        rq_drains == 0 || ch_reads == 0 || ch_answers == 0 || ch_hop_entries == 0 ||
        ch_full == 0) begin
      $display("FAIL props: stimulus missed a case");
    end else begin
      $display("PASS props");
    end
    $finish;
  end

endmodule
