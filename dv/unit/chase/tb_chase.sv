`include "mpf_defs.vh"

module tb_chase;

  localparam int ENTRIES = `MPF_CHASE_ENTRIES;
  localparam int CNT_W = `MPF_CNT_INC_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // context and control
  logic [`MPF_HOP_W-1:0] hop_limit;
  logic ctx_switch;
  logic [`MPF_GEN_W-1:0] ctx_gen;

  // allocations
  logic [1:0] alloc_valid;
  logic [1:0][`MPF_ALLOC_KIND_W-1:0] alloc_kind;
  logic [1:0][`MPF_LINK_IDX_W-1:0] alloc_index;
  logic [1:0][`MPF_GEN_W-1:0] alloc_gen;
  logic [1:0][`MPF_VA_W-1:0] alloc_va;
  logic [1:0] alloc_va_ok;
  logic [1:0][`MPF_FUNCT3_W-1:0] alloc_funct3;
  logic [1:0][`MPF_LINK_SLOTS-1:0] alloc_slot_valid;
  logic [1:0][`MPF_LINK_SLOTS-1:0] alloc_slot_self;
  logic [1:0][`MPF_LINK_SLOTS-1:0][`MPF_ALPHA_W-1:0] alloc_slot_alpha;
  logic [1:0][`MPF_LINK_SLOTS-1:0][`MPF_BETA_W-1:0] alloc_slot_beta;

  // probes
  logic [1:0] probe_valid;
  logic [1:0][`MPF_LINK_IDX_W-1:0] probe_index;
  logic [1:0][`MPF_VA_LINE_W-1:0] probe_line;
  logic [1:0][`MPF_LINE_OFF_W-1:0] probe_offset;
  logic [1:0][`MPF_GEN_W-1:0] probe_gen;

  // chase outputs
  wire [ENTRIES-1:0] hop_valid;
  wire [ENTRIES*`MPF_LINK_IDX_W-1:0] hop_index;
  wire cevt_valid;
  wire [`MPF_LINK_IDX_W-1:0] cevt_index;
  wire [`MPF_CEVT_W-1:0] cevt_kind;
  wire vread_valid;
  wire [`MPF_VA_W-1:0] vread_va;
  wire vread_va_ok;
  wire [`MPF_FUNCT3_W-1:0] vread_funct3;
  wire [`MPF_CHASE_IDX_W-1:0] vread_owner;
  wire [`MPF_CHASE_GEN_W-1:0] vread_owner_gen;
  wire [`MPF_GEN_W-1:0] vread_gen;
  wire cand_valid;
  wire [`MPF_VA_W-1:0] cand_va;
  wire cand_va_ok;
  wire [`MPF_PF_ID_W-1:0] cand_pf_id;
  wire [`MPF_GEN_W-1:0] cand_gen;
  wire lread_valid;
  wire lread_ready;
  wire [`MPF_VA_LINE_W-1:0] lread_line;
  wire [2:0] lread_word;
  wire [`MPF_CHASE_IDX_W-1:0] lread_owner;
  wire [`MPF_CHASE_GEN_W-1:0] lread_owner_gen;
  wire [`MPF_GEN_W-1:0] lread_gen;
  wire word_valid;
  wire [`MPF_CHASE_IDX_W-1:0] word_owner;
  wire [`MPF_CHASE_GEN_W-1:0] word_owner_gen;
  wire [`MPF_WORD_W-1:0] word_data;
  wire rnote_valid;
  wire [`MPF_CHASE_IDX_W-1:0] rnote_owner;
  wire [`MPF_CHASE_GEN_W-1:0] rnote_owner_gen;
  wire [`MPF_NOTE_W-1:0] rnote_reason;
  wire [`MPF_NUM_CNT*CNT_W-1:0] cnt_chase;
  wire [`MPF_NUM_CNT*CNT_W-1:0] cnt_req;

  // translation stand-in
  logic xnote_valid;
  logic [`MPF_CHASE_IDX_W-1:0] xnote_owner;
  logic [`MPF_CHASE_GEN_W-1:0] xnote_owner_gen;
  logic [`MPF_NOTE_W-1:0] xnote_reason;
  logic xreq_valid;
  wire xreq_ready;
  logic [`MPF_REQ_TYPE_W-1:0] xreq_type;
  logic [`MPF_PA_LINE_W-1:0] xreq_pa_line;
  logic [`MPF_VA_LINE_W-1:0] xreq_va_line;
  logic [2:0] xreq_word;
  logic [`MPF_PF_ID_W-1:0] xreq_pf_id;
  logic [`MPF_GEN_W-1:0] xreq_gen;
  logic [`MPF_TGEN_W-1:0] xreq_tgen;
  logic xlat_flush;
  logic [`MPF_TGEN_W-1:0] xlat_tgen;
  logic [`MPF_CHASE_IDX_W-1:0] xreq_owner;
  logic [`MPF_CHASE_GEN_W-1:0] xreq_owner_gen;

  logic xreq_ready_sampled;
  always @(posedge clk) xreq_ready_sampled <= xreq_ready;

  // l2 model
  wire l2_req_valid;
  logic l2_req_ready;
  wire [`MPF_REQ_TYPE_W-1:0] l2_req_type;
  wire [`MPF_PA_LINE_W-1:0] l2_req_line;
  wire [`MPF_L2_TAG_W-1:0] l2_req_tag;
  wire [`MPF_PF_ID_W-1:0] l2_req_pf_id;
  logic l2_rsp_valid;
  wire l2_rsp_ready;
  logic [`MPF_L2_TAG_W-1:0] l2_rsp_tag;
  logic [`MPF_PA_LINE_W-1:0] l2_rsp_line;
  logic [`MPF_LINE_W-1:0] l2_rsp_data;
  logic l2_rsp_error;
  wire issue_valid;
  wire [`MPF_REQ_TYPE_W-1:0] issue_type;
  wire [`MPF_PF_ID_W-1:0] issue_pf_id;

  mpf_chase u_chase (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_hop_limit    (hop_limit),
      .ctx_switch        (ctx_switch),
      .ctx_gen           (ctx_gen),
      .s_alloc_valid     (alloc_valid),
      .s_alloc_kind      (alloc_kind),
      .s_alloc_index     (alloc_index),
      .s_alloc_gen       (alloc_gen),
      .s_alloc_va        (alloc_va),
      .s_alloc_va_ok     (alloc_va_ok),
      .s_alloc_funct3    (alloc_funct3),
      .s_alloc_slot_valid(alloc_slot_valid),
      .s_alloc_slot_self (alloc_slot_self),
      .s_alloc_slot_alpha(alloc_slot_alpha),
      .s_alloc_slot_beta (alloc_slot_beta),
      .s_probe_valid     (probe_valid),
      .s_probe_index     (probe_index),
      .s_probe_line      (probe_line),
      .s_probe_offset    (probe_offset),
      .s_probe_gen       (probe_gen),
      .m_hop_valid       (hop_valid),
      .m_hop_index       (hop_index),
      .m_cevt_valid      (cevt_valid),
      .m_cevt_index      (cevt_index),
      .m_cevt_kind       (cevt_kind),
      .m_vread_valid     (vread_valid),
      .m_vread_va        (vread_va),
      .m_vread_va_ok     (vread_va_ok),
      .m_vread_funct3    (vread_funct3),
      .m_vread_owner     (vread_owner),
      .m_vread_owner_gen (vread_owner_gen),
      .m_vread_gen       (vread_gen),
      .m_cand_valid      (cand_valid),
      .m_cand_va         (cand_va),
      .m_cand_va_ok      (cand_va_ok),
      .m_cand_pf_id      (cand_pf_id),
      .m_cand_gen        (cand_gen),
      .m_lread_valid     (lread_valid),
      .m_lread_ready     (lread_ready),
      .m_lread_line      (lread_line),
      .m_lread_word      (lread_word),
      .m_lread_owner     (lread_owner),
      .m_lread_owner_gen (lread_owner_gen),
      .m_lread_gen       (lread_gen),
      .s_word_valid      (word_valid),
      .s_word_owner      (word_owner),
      .s_word_owner_gen  (word_owner_gen),
      .s_word_data       (word_data),
      .s_xnote_valid     (xnote_valid),
      .s_xnote_owner     (xnote_owner),
      .s_xnote_owner_gen (xnote_owner_gen),
      .s_xnote_reason    (xnote_reason),
      .s_rnote_valid     (rnote_valid),
      .s_rnote_owner     (rnote_owner),
      .s_rnote_owner_gen (rnote_owner_gen),
      .s_rnote_reason    (rnote_reason),
      .m_cnt_inc         (cnt_chase)
  );

  mpf_req u_req (
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_por_n        (rst_n),
      .s_ctx_switch     (ctx_switch),
      .ctx_gen          (ctx_gen),
      .xlat_flush       (xlat_flush),
      .xlat_tgen        (xlat_tgen),
      .s_xreq_valid     (xreq_valid),
      .s_xreq_ready     (xreq_ready),
      .s_xreq_type      (xreq_type),
      .s_xreq_pa_line   (xreq_pa_line),
      .s_xreq_va_line   (xreq_va_line),
      .s_xreq_word      (xreq_word),
      .s_xreq_pf_id     (xreq_pf_id),
      .s_xreq_gen       (xreq_gen),
      .s_xreq_tgen      (xreq_tgen),
      .s_xreq_owner     (xreq_owner),
      .s_xreq_owner_gen (xreq_owner_gen),
      .s_lread_valid    (lread_valid),
      .s_lread_ready    (lread_ready),
      .s_lread_line     (lread_line),
      .s_lread_word     (lread_word),
      .s_lread_owner    (lread_owner),
      .s_lread_owner_gen(lread_owner_gen),
      .s_lread_gen      (lread_gen),
      .m_word_valid     (word_valid),
      .m_word_owner     (word_owner),
      .m_word_owner_gen (word_owner_gen),
      .m_word_data      (word_data),
      .m_rnote_valid    (rnote_valid),
      .m_rnote_owner    (rnote_owner),
      .m_rnote_owner_gen(rnote_owner_gen),
      .m_rnote_reason   (rnote_reason),
      .m_l2_req_valid   (l2_req_valid),
      .m_l2_req_ready   (l2_req_ready),
      .m_l2_req_type    (l2_req_type),
      .m_l2_req_line    (l2_req_line),
      .m_l2_req_tag     (l2_req_tag),
      .m_l2_req_pf_id   (l2_req_pf_id),
      .m_l2_rsp_valid   (l2_rsp_valid),
      .m_l2_rsp_ready   (l2_rsp_ready),
      .m_l2_rsp_tag     (l2_rsp_tag),
      .m_l2_rsp_line    (l2_rsp_line),
      .m_l2_rsp_data    (l2_rsp_data),
      .m_l2_rsp_error   (l2_rsp_error),
      .m_issue_valid    (issue_valid),
      .m_issue_type     (issue_type),
      .m_issue_pf_id    (issue_pf_id),
      .m_cnt_inc        (cnt_req)
  );

  // results
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // memory image, 8-byte words
  logic [63:0] mem[logic [63:0]];

  function automatic logic [63:0] mem_word(input logic [63:0] addr);
    logic [63:0] key;
    key = {addr[63:3], 3'b000};
    return mem.exists(key) ? mem[key] : 64'd0;
  endfunction

  // logs of one scenario
  typedef struct {
    logic [63:0] va;
    logic ok;
    logic [11:0] pf_id;
  } cand_t;

  logic [63:0] read_log[$];
  cand_t cand_log[$];
  logic [49:0] l2_read_log[$];
  logic [49:0] l2_pf_log[$];
  logic [1:0] event_kind_log[$];
  logic [8:0] event_index_log[$];
  logic [2:0] note_log[$];
  int cnt[`MPF_NUM_CNT];
  int words_seen;

  // translation stand-in: identity pages, null and canonical checks
  typedef struct {
    logic read;
    logic [63:0] va;
    logic ok;
    logic [11:0] pf_id;
    logic [`MPF_GEN_W-1:0] gen;
    logic [4:0] owner;
    logic [2:0] owner_gen;
  } item_t;

  item_t read_q[$];
  item_t cand_q[$];
  item_t note_q[$];
  logic [2:0] note_reason_q[$];

  function automatic logic canonical(input logic [63:0] va, input logic ok);
    return ok && (va[63:47] == '0 || va[63:47] == '1);
  endfunction

  // l2 model
  typedef struct {
    longint due;
    logic [3:0] tag;
    logic [49:0] line;
  } rsp_t;

  rsp_t rsp_q[$];
  int l2_latency_min = 20;
  int l2_latency_max = 40;
  logic [49:0] l2_hold_line;
  int l2_hold_cycles;
  logic [49:0] l2_error_line;
  int l2_ready_mode;  // 0 always ready, 1 random, 2 never
  longint cycle = 0;

  always @(posedge clk) begin
    item_t item;
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int k = 0; k < `MPF_NUM_CNT; k++) begin
        cnt[k] += cnt_chase[k*CNT_W+:CNT_W] + cnt_req[k*CNT_W+:CNT_W];
      end
      if (vread_valid) begin
        read_log.push_back(vread_va);
        item = '{1'b1, vread_va, vread_va_ok, 12'd0, vread_gen, vread_owner, vread_owner_gen};
        read_q.push_back(item);
      end
      if (cand_valid) begin
        cand_log.push_back('{cand_va, cand_va_ok, cand_pf_id});
        item = '{1'b0, cand_va, cand_va_ok, cand_pf_id, cand_gen, 5'd0, 3'd0};
        cand_q.push_back(item);
      end
      if (cevt_valid) begin
        event_kind_log.push_back(cevt_kind);
        event_index_log.push_back(cevt_index);
      end
      if (rnote_valid) note_log.push_back(rnote_reason);
      if (xnote_valid) note_log.push_back(xnote_reason);
      if (word_valid) words_seen++;
      if (l2_req_valid && l2_req_ready) begin
        if (l2_req_type == `MPF_REQ_VREAD) begin
          rsp_t rsp;
          l2_read_log.push_back(l2_req_line);
          rsp.due = cycle + l2_latency_min + $urandom_range(l2_latency_max - l2_latency_min);
          if (l2_req_line == l2_hold_line) rsp.due = cycle + l2_hold_cycles;
          rsp.tag  = l2_req_tag;
          rsp.line = l2_req_line;
          rsp_q.push_back(rsp);
        end else begin
          l2_pf_log.push_back(l2_req_line);
        end
      end
    end
  end

  // drive the translation stand-in and the l2 answers after each edge
  always @(posedge clk) begin
    item_t x;
    item_t n;
    #1;
    if (xreq_valid && xreq_ready_sampled) xreq_valid = 1'b0;
    xnote_valid = 1'b0;
    if (note_q.size() != 0) begin
      n = note_q.pop_front();
      xnote_valid = 1'b1;
      xnote_owner = n.owner;
      xnote_owner_gen = n.owner_gen;
      xnote_reason = note_reason_q.pop_front();
    end
    while (!xreq_valid && (read_q.size() != 0 || cand_q.size() != 0)) begin
      if (read_q.size() != 0) x = read_q.pop_front();
      else x = cand_q.pop_front();
      if (!canonical(x.va, x.ok) || x.va[47:12] == '0) begin
        if (x.read) begin
          note_q.push_back(x);
          note_reason_q.push_back(canonical(x.va, x.ok) ? `MPF_NOTE_NULL : `MPF_NOTE_NONCANON);
        end
      end else begin
        xreq_valid = 1'b1;
        xreq_type = x.read ? `MPF_REQ_VREAD : `MPF_REQ_PF_L2;
        xreq_pa_line = x.va[55:6];
        xreq_va_line = x.va[63:6];
        xreq_word = x.va[5:3];
        xreq_pf_id = x.pf_id;
        xreq_gen = x.gen;
        xreq_tgen = xlat_tgen;
        xreq_owner = x.owner;
        xreq_owner_gen = x.owner_gen;
      end
    end
    l2_req_ready = (l2_ready_mode == 0) || (l2_ready_mode == 1 && $urandom_range(1) == 1);
    l2_rsp_valid = 1'b0;
    for (int k = 0; k < rsp_q.size(); k++) begin
      if (rsp_q[k].due <= cycle && rst_n) begin
        l2_rsp_valid = 1'b1;
        l2_rsp_tag   = rsp_q[k].tag;
        l2_rsp_line  = rsp_q[k].line;
        l2_rsp_error = rsp_q[k].line == l2_error_line;
        for (int b = 0; b < 8; b++) begin
          l2_rsp_data[b*64+:64] = mem_word({8'd0, rsp_q[k].line, 3'(b), 3'd0});
        end
        rsp_q.delete(k);
        break;
      end
    end
  end

  // stimulus helpers
  task automatic clear_inputs();
    alloc_valid = '0;
    probe_valid = '0;
    ctx_switch  = 1'b0;
    xlat_flush  = 1'b0;
  endtask

  task automatic start(input int limit);
    rst_n = 1'b0;
    hop_limit = limit[`MPF_HOP_W-1:0];
    ctx_gen = `MPF_GEN_W'd1;
    clear_inputs();
    xreq_valid = 1'b0;
    xnote_valid = 1'b0;
    l2_rsp_valid = 1'b0;
    l2_req_ready = 1'b1;
    l2_ready_mode = 0;
    xlat_tgen = 4'd0;
    l2_latency_min = 20;
    l2_latency_max = 40;
    l2_error_line = '1;
    l2_hold_line = '1;
    l2_hold_cycles = 0;
    read_q.delete();
    cand_q.delete();
    note_q.delete();
    note_reason_q.delete();
    rsp_q.delete();
    read_log.delete();
    cand_log.delete();
    l2_read_log.delete();
    l2_pf_log.delete();
    event_kind_log.delete();
    event_index_log.delete();
    note_log.delete();
    mem.delete();
    words_seen = 0;
    for (int k = 0; k < `MPF_NUM_CNT; k++) cnt[k] = 0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
    #2 clear_inputs();
  endtask

  typedef struct {
    logic [3:0] valid;
    logic [3:0] self_link;
    logic [3:0][1:0] alpha;
    logic [3:0][47:0] beta;
  } slots_t;

  task automatic allocate(input int lane, input logic [1:0] kind, input logic [8:0] index,
                          input logic [`MPF_GEN_W-1:0] gen, input logic [63:0] va,
                          input logic [2:0] funct3, input slots_t slots);
    alloc_valid[lane] = 1'b1;
    alloc_kind[lane] = kind;
    alloc_index[lane] = index;
    alloc_gen[lane] = gen;
    alloc_va[lane] = va;
    alloc_va_ok[lane] = 1'b1;
    alloc_funct3[lane] = funct3;
    alloc_slot_valid[lane] = slots.valid;
    alloc_slot_self[lane] = slots.self_link;
    alloc_slot_alpha[lane] = slots.alpha;
    alloc_slot_beta[lane] = slots.beta;
  endtask

  `include "chase_ref.svh"
  `include "chase_cases.svh"

  initial begin
    void'($urandom(20261220));
    run_cases();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
