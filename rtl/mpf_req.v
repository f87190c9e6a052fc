`include "mpf_defs.vh"

module mpf_req (
    input wire clk,
    input wire rst_n,
    input wire rst_por_n,

    // context
    input wire                   s_ctx_switch,
    input wire [ `MPF_GEN_W-1:0] ctx_gen,
    input wire                   xlat_flush,
    input wire [`MPF_TGEN_W-1:0] xlat_tgen,

    // translated requests
    input  wire                        s_xreq_valid,
    output wire                        s_xreq_ready,
    input  wire [ `MPF_REQ_TYPE_W-1:0] s_xreq_type,
    input  wire [  `MPF_PA_LINE_W-1:0] s_xreq_pa_line,
    input  wire [  `MPF_VA_LINE_W-1:0] s_xreq_va_line,
    input  wire [                 2:0] s_xreq_word,
    input  wire [    `MPF_PF_ID_W-1:0] s_xreq_pf_id,
    input  wire [      `MPF_GEN_W-1:0] s_xreq_gen,
    input  wire [     `MPF_TGEN_W-1:0] s_xreq_tgen,
    input  wire [`MPF_CHASE_IDX_W-1:0] s_xreq_owner,
    input  wire [`MPF_CHASE_GEN_W-1:0] s_xreq_owner_gen,

    // reads served locally for coalesced chase entries
    input  wire                        s_lread_valid,
    output wire                        s_lread_ready,
    input  wire [  `MPF_VA_LINE_W-1:0] s_lread_line,
    input  wire [                 2:0] s_lread_word,
    input  wire [`MPF_CHASE_IDX_W-1:0] s_lread_owner,
    input  wire [`MPF_CHASE_GEN_W-1:0] s_lread_owner_gen,
    input  wire [      `MPF_GEN_W-1:0] s_lread_gen,

    // words and notices toward the chain tracker
    output wire                        m_word_valid,
    output wire [`MPF_CHASE_IDX_W-1:0] m_word_owner,
    output wire [`MPF_CHASE_GEN_W-1:0] m_word_owner_gen,
    output wire [     `MPF_WORD_W-1:0] m_word_data,
    output wire                        m_rnote_valid,
    output wire [`MPF_CHASE_IDX_W-1:0] m_rnote_owner,
    output wire [`MPF_CHASE_GEN_W-1:0] m_rnote_owner_gen,
    output wire [     `MPF_NOTE_W-1:0] m_rnote_reason,

    // L2 request channel
    output wire                       m_l2_req_valid,
    input  wire                       m_l2_req_ready,
    output wire [`MPF_REQ_TYPE_W-1:0] m_l2_req_type,
    output wire [ `MPF_PA_LINE_W-1:0] m_l2_req_line,
    output wire [  `MPF_L2_TAG_W-1:0] m_l2_req_tag,
    output wire [   `MPF_PF_ID_W-1:0] m_l2_req_pf_id,
    input  wire                       m_l2_rsp_valid,
    output wire                       m_l2_rsp_ready,
    input  wire [  `MPF_L2_TAG_W-1:0] m_l2_rsp_tag,
    input  wire [ `MPF_PA_LINE_W-1:0] m_l2_rsp_line,
    input  wire [    `MPF_LINE_W-1:0] m_l2_rsp_data,
    input  wire                       m_l2_rsp_error,

    // issue events toward the accuracy monitor
    output wire                       m_issue_valid,
    output wire [`MPF_REQ_TYPE_W-1:0] m_issue_type,
    output wire [   `MPF_PF_ID_W-1:0] m_issue_pf_id,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  localparam integer ORT_W = `MPF_L2_TAG_W;
  localparam integer ORTS = `MPF_ORT_ENTRIES;
  localparam integer OWNERS = `MPF_CHASE_ENTRIES;
  localparam integer VBUFS = `MPF_VBUF_ENTRIES;
  localparam integer VBUF_W = `MPF_VBUF_IDX_W;
  localparam integer OWNER_W = `MPF_CHASE_IDX_W;

  // waiter states, one waiter per chase entry
  localparam [1:0] WAIT_IDLE = 2'd0;
  localparam [1:0] WAIT_ORT = 2'd1;
  localparam [1:0] WAIT_WORD = 2'd2;
  localparam [1:0] WAIT_NOTE = 2'd3;


  // lowest set bit of a vector, one-hot; at most one match is expected in most
  // uses, but the pick keeps a defined winner when two entries agree
  function automatic [OWNERS-1:0] lowest;
    input [OWNERS-1:0] vector;
    integer k;
    reg seen;
    begin
      seen = 1'b0;
      for (k = 0; k < OWNERS; k = k + 1) begin
        lowest[k] = vector[k] & ~seen;
        seen = seen | vector[k];
      end
    end
  endfunction

  // read-table vector at owner width
  function automatic [OWNERS-1:0] widen_ort;
    input [ORTS-1:0] vector;
    begin
      widen_ort = {OWNERS{1'b0}};
      widen_ort[ORTS-1:0] = vector;
    end
  endfunction

  // index of a one-hot vector
  function automatic [OWNER_W-1:0] encode;
    input [OWNERS-1:0] onehot;
    integer k;
    begin
      encode = {OWNER_W{1'b0}};
      for (k = 0; k < OWNERS; k = k + 1) begin
        encode = encode | ({OWNER_W{onehot[k]}} & k[OWNER_W-1:0]);
      end
    end
  endfunction

  // outstanding read table
  reg [ORTS-1:0] ort_valid_reg;
  reg [ORTS-1:0] ort_stale_reg;
  reg [ORTS-1:0] ort_issued_reg;
  wire [ORTS-1:0] ort_busy = ort_valid_reg | ort_issued_reg;
  reg [`MPF_PA_LINE_W-1:0] ort_pa_line_reg[0:ORTS-1];
  reg [`MPF_VA_LINE_W-1:0] ort_va_line_reg[0:ORTS-1];

  // value buffer
  reg [VBUFS-1:0] vbuf_valid_reg;
  reg [`MPF_PA_LINE_W-1:0] vbuf_pa_line_reg[0:VBUFS-1];
  reg [`MPF_VA_LINE_W-1:0] vbuf_va_line_reg[0:VBUFS-1];
  reg [`MPF_LINE_W-1:0] vbuf_data_reg[0:VBUFS-1];
  reg [VBUF_W-1:0] vbuf_ptr_reg;

  // waiters
  reg [1:0] wait_state_reg[0:OWNERS-1];
  reg [OWNER_W-1:0] word_ptr_reg;
  reg [OWNER_W-1:0] note_ptr_reg;
  reg [ORT_W-1:0] wait_ort_reg[0:OWNERS-1];
  reg [VBUF_W-1:0] wait_vbuf_reg[0:OWNERS-1];
  reg [2:0] wait_word_reg[0:OWNERS-1];
  reg [`MPF_CHASE_GEN_W-1:0] wait_gen_reg[0:OWNERS-1];
  reg [`MPF_NOTE_W-1:0] wait_reason_reg[0:OWNERS-1];
  reg [OWNERS-1:0] wait_full_reg;

  // waiter updates of the previous cycle
  reg join_valid_reg;
  reg [OWNER_W-1:0] join_owner_reg;
  reg [`MPF_CHASE_GEN_W-1:0] join_gen_reg;
  reg [2:0] join_word_reg;
  reg [1:0] join_state_reg;
  reg [VBUF_W-1:0] join_slot_reg;
  reg [ORT_W-1:0] join_ort_reg;
  reg [`MPF_NOTE_W-1:0] join_reason_reg;
  reg local_valid_reg;
  reg [OWNER_W-1:0] local_owner_reg;
  reg [`MPF_CHASE_GEN_W-1:0] local_gen_reg;
  reg [2:0] local_word_reg;
  reg [1:0] local_state_reg;
  reg [VBUF_W-1:0] local_slot_reg;
  reg [ORT_W-1:0] local_ort_reg;
  reg answer_valid_reg;
  reg [ORT_W-1:0] answer_tag_reg;
  reg answer_cached_reg;
  reg [VBUF_W-1:0] answer_slot_reg;
  reg [`MPF_NOTE_W-1:0] answer_reason_reg;
  reg answer_full_reg;

  // output queue, entry 0 is the head
  reg [1:0] queue_valid_reg;
  reg [`MPF_REQ_TYPE_W-1:0] queue_type_reg[0:1];
  reg [`MPF_PA_LINE_W-1:0] queue_line_reg[0:1];
  reg [ORT_W-1:0] queue_tag_reg[0:1];
  reg [`MPF_PF_ID_W-1:0] queue_pf_id_reg[0:1];

  // outputs
  reg word_valid_reg;
  reg [OWNER_W-1:0] word_owner_reg;
  reg [`MPF_CHASE_GEN_W-1:0] word_owner_gen_reg;
  reg [`MPF_WORD_W-1:0] word_data_reg;
  reg note_valid_reg;
  reg [OWNER_W-1:0] note_owner_reg;
  reg [`MPF_CHASE_GEN_W-1:0] note_owner_gen_reg;
  reg [`MPF_NOTE_W-1:0] note_reason_reg;
  reg note_full_reg;
  reg issue_valid_reg;
  reg [`MPF_REQ_TYPE_W-1:0] issue_type_reg;
  reg [`MPF_PF_ID_W-1:0] issue_pf_id_reg;
  reg [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_reg;
  reg [`MPF_TGEN_W-1:0] tgen_last_reg;


  // request entry
  wire xreq_fire = s_xreq_valid & s_xreq_ready;
  wire xreq_read = s_xreq_type == `MPF_REQ_VREAD;
  wire xreq_stale = xreq_fire & (s_xreq_gen != ctx_gen);
  wire xreq_tlb_stale = xreq_fire & ~xreq_stale & (s_xreq_tgen != xlat_tgen);
  wire xreq_live = xreq_fire & ~xreq_stale & ~xreq_tlb_stale;
  wire filter_hit;
  wire filter_read_hit;

  reg [VBUFS-1:0] xreq_vbuf_match;
  reg [VBUFS-1:0] lread_vbuf_match;
  reg [ORTS-1:0] xreq_ort_match;
  reg [ORTS-1:0] lread_ort_match;

  always @(*) begin : p_xreq_vbuf_match
    integer i;

    for (i = 0; i < VBUFS; i = i + 1) begin
      xreq_vbuf_match[i]  = vbuf_valid_reg[i] & (vbuf_pa_line_reg[i] == s_xreq_pa_line);
      lread_vbuf_match[i] = vbuf_valid_reg[i] & (vbuf_va_line_reg[i] == s_lread_line);
    end
    for (i = 0; i < ORTS; i = i + 1) begin
      xreq_ort_match[i]  = ort_valid_reg[i] & ~ort_stale_reg[i] &
          (ort_pa_line_reg[i] == s_xreq_pa_line);
      lread_ort_match[i] = ort_valid_reg[i] & ~ort_stale_reg[i] &
          (ort_va_line_reg[i] == s_lread_line);
    end
  end

  // one-hot picks
  wire [OWNERS-1:0] xreq_vbuf_pick_all = lowest({{(OWNERS - VBUFS) {1'b0}}, xreq_vbuf_match});
  wire [OWNERS-1:0] lread_vbuf_pick_all = lowest({{(OWNERS - VBUFS) {1'b0}}, lread_vbuf_match});
  wire [OWNERS-1:0] xreq_ort_pick_all = lowest(widen_ort(xreq_ort_match));
  wire [OWNERS-1:0] lread_ort_pick_all = lowest(widen_ort(lread_ort_match));
  wire [OWNERS-1:0] ort_alloc_pick_all = lowest(widen_ort(~ort_busy));
  wire [VBUFS-1:0] xreq_vbuf_pick = xreq_vbuf_pick_all[VBUFS-1:0];
  wire [VBUFS-1:0] lread_vbuf_pick = lread_vbuf_pick_all[VBUFS-1:0];
  wire [VBUF_W-1:0] xreq_vbuf_index = encode(xreq_vbuf_pick_all) [VBUF_W-1:0];
  wire [VBUF_W-1:0] lread_vbuf_index = encode(lread_vbuf_pick_all) [VBUF_W-1:0];
  wire [ORT_W-1:0] xreq_ort_index = encode(xreq_ort_pick_all) [ORT_W-1:0];
  wire [ORT_W-1:0] lread_ort_index = encode(lread_ort_pick_all) [ORT_W-1:0];
  wire [ORT_W-1:0] ort_alloc_index = encode(ort_alloc_pick_all) [ORT_W-1:0];

  // value read outcome, in priority order; a prefetch of the line in the filter
  // does not stop a value read
  wire read_live = xreq_live & xreq_read;
  wire read_vbuf = read_live & (|xreq_vbuf_match);
  wire read_ort = read_live & ~read_vbuf & (|xreq_ort_match);
  wire read_rest = read_live & ~read_vbuf & ~read_ort;
  wire read_dup = read_rest & filter_read_hit;
  wire read_full = read_rest & ~filter_read_hit & (&ort_busy);
  wire read_issue = read_rest & ~filter_read_hit & ~(&ort_busy);
  wire prefetch_dup = xreq_live & ~xreq_read & filter_hit;
  wire prefetch_issue = xreq_live & ~xreq_read & ~filter_hit;
  wire push = read_issue | prefetch_issue;

  // A request or local read taken in the cycle of a context switch is of the old
  // generation and is dropped. The port arrives late, so it gates only the
  // enables and counts, never the lookups.
  wire xreq_switch = xreq_fire & ~xreq_stale & s_ctx_switch;
  wire enqueue = push & ~s_ctx_switch;
  wire ort_alloc = read_issue & ~s_ctx_switch;

  mpf_req_filter u_filter (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_line    (s_xreq_pa_line),
      .lookup_hit     (filter_hit),
      .lookup_read_hit(filter_read_hit),
      .insert_valid   (enqueue),
      .insert_line    (s_xreq_pa_line),
      .insert_read    (xreq_read)
  );

  // local reads
  wire lread_fire = s_lread_valid & s_lread_ready;
  wire lread_stale = lread_fire & (s_lread_gen != ctx_gen);
  wire lread_live = lread_fire & ~lread_stale;
  wire lread_switch = lread_live & s_ctx_switch;
  wire lread_vbuf = lread_live & (|lread_vbuf_match);
  wire lread_ort = lread_live & ~lread_vbuf & (|lread_ort_match);

  // A flush line without a new TLB generation means translation was turned off.
  // The head is held back on either, so nothing translated before issues after.
  wire flush_tlb = xlat_flush & (xlat_tgen != tgen_last_reg);

  // head of the output queue
  wire head_fire = rst_n & queue_valid_reg[0] & ~xlat_flush & m_l2_req_ready;
  wire head_read_fire = head_fire & (queue_type_reg[0] == `MPF_REQ_VREAD);
  wire withdraw = s_ctx_switch | xlat_flush;
  wire withdraw_tlb = ~s_ctx_switch & flush_tlb;
  wire [1:0] withdrawn = withdraw ? {queue_valid_reg[1], queue_valid_reg[0] & ~head_fire} : 2'b00;

  reg [ORTS-1:0] ort_issued_now;
  reg [ORTS-1:0] ort_withdrawn;

  always @(*) begin : p_ort_issued_now
    integer i;

    for (i = 0; i < ORTS; i = i + 1) begin
      ort_issued_now[i] = head_read_fire & (queue_tag_reg[0] == i[ORT_W-1:0]);
      ort_withdrawn[i]  = withdraw & ort_valid_reg[i] & ~ort_issued_reg[i] & ~ort_issued_now[i];
    end
  end

  // l2 responses
  wire rsp_fire = m_l2_rsp_valid & rst_n;
  wire rsp_known = ort_issued_reg[m_l2_rsp_tag] & (ort_pa_line_reg[m_l2_rsp_tag] == m_l2_rsp_line);
  wire rsp_live = rsp_fire & rsp_known & ort_valid_reg[m_l2_rsp_tag] & ~ort_stale_reg[m_l2_rsp_tag];
  wire rsp_free = rsp_fire & rsp_known;
  wire rsp_error = rsp_live & m_l2_rsp_error;
  wire rsp_good = rsp_live & ~m_l2_rsp_error;

  // A line with words still to deliver is pinned in the value buffer, and so is
  // a line that a lookup of this cycle or a pending update is about to use. With
  // every slot pinned the answer is not kept and its waiters get a notice instead.
  reg [OWNERS-1:0] word_pending;
  reg [OWNERS-1:0] note_pending;
  reg [VBUFS-1:0] vbuf_pinned;

  always @(*) begin : p_vbuf_pinned
    integer s;
    integer w;

    for (w = 0; w < OWNERS; w = w + 1) begin
      word_pending[w] = wait_state_reg[w] == WAIT_WORD;
      note_pending[w] = wait_state_reg[w] == WAIT_NOTE;
    end
    for (s = 0; s < VBUFS; s = s + 1) begin
      vbuf_pinned[s] = (read_vbuf & xreq_vbuf_pick[s]) | (lread_vbuf & lread_vbuf_pick[s]) |
          (join_valid_reg & (join_state_reg == WAIT_WORD) & (join_slot_reg == s[VBUF_W-1:0])) |
          (local_valid_reg & (local_state_reg == WAIT_WORD) &
           (local_slot_reg == s[VBUF_W-1:0])) |
          (answer_valid_reg & answer_cached_reg & (answer_slot_reg == s[VBUF_W-1:0]));
      for (w = 0; w < OWNERS; w = w + 1) begin
        vbuf_pinned[s] = vbuf_pinned[s] | (word_pending[w] & (wait_vbuf_reg[w] == s[VBUF_W-1:0]));
      end
    end
  end

  // first unpinned slot from the round-robin pointer
  reg [VBUFS-1:0] vbuf_free_from_ptr;

  always @(*) begin : p_vbuf_free_from_ptr
    integer i;

    for (i = 0; i < VBUFS; i = i + 1) begin
      vbuf_free_from_ptr[i] = ~vbuf_pinned[vbuf_ptr_reg+i[VBUF_W-1:0]];
    end
  end

  wire vbuf_victim_found = |vbuf_free_from_ptr;
  wire [VBUF_W-1:0] vbuf_victim = vbuf_ptr_reg + encode(
      lowest({{(OWNERS - VBUFS) {1'b0}}, vbuf_free_from_ptr})
  ) [VBUF_W-1:0];

  wire rsp_cached = rsp_good & vbuf_victim_found;
  wire [`MPF_NOTE_W-1:0] rsp_reason = m_l2_rsp_error ? `MPF_NOTE_L2_ERR : `MPF_NOTE_OTHER;
  wire rsp_full = ~m_l2_rsp_error;

  // delivery, round robin from the entry after the last one served
  wire [OWNERS-1:0] word_from_ptr = word_pending & ({OWNERS{1'b1}} << word_ptr_reg);
  wire [OWNERS-1:0] note_from_ptr = note_pending & ({OWNERS{1'b1}} << note_ptr_reg);
  wire word_send = (|word_pending) & ~s_ctx_switch;
  wire note_send = (|note_pending) & ~s_ctx_switch;
  wire [OWNERS-1:0] word_pick_onehot = lowest((|word_from_ptr) ? word_from_ptr : word_pending);
  wire [OWNERS-1:0] note_pick_onehot = lowest((|note_from_ptr) ? note_from_ptr : note_pending);
  wire [OWNER_W-1:0] word_pick = encode(word_pick_onehot);
  wire [OWNER_W-1:0] note_pick = encode(note_pick_onehot);

  reg [VBUF_W-1:0] word_vbuf;
  reg [2:0] word_index;
  reg [`MPF_CHASE_GEN_W-1:0] word_gen;
  reg [`MPF_CHASE_GEN_W-1:0] note_gen;
  reg [`MPF_NOTE_W-1:0] note_reason;
  reg note_full;
  reg [`MPF_WORD_W-1:0] word_data;

  always @(*) begin : p_word_select
    integer w;
    integer s;
    integer k;

    word_vbuf   = {VBUF_W{1'b0}};
    word_index  = 3'd0;
    word_gen    = {`MPF_CHASE_GEN_W{1'b0}};
    note_gen    = {`MPF_CHASE_GEN_W{1'b0}};
    note_reason = {`MPF_NOTE_W{1'b0}};
    note_full   = 1'b0;
    for (w = 0; w < OWNERS; w = w + 1) begin
      word_vbuf   = word_vbuf | ({VBUF_W{word_pick_onehot[w]}} & wait_vbuf_reg[w]);
      word_index  = word_index | ({3{word_pick_onehot[w]}} & wait_word_reg[w]);
      word_gen    = word_gen | ({`MPF_CHASE_GEN_W{word_pick_onehot[w]}} & wait_gen_reg[w]);
      note_gen    = note_gen | ({`MPF_CHASE_GEN_W{note_pick_onehot[w]}} & wait_gen_reg[w]);
      note_reason = note_reason | ({`MPF_NOTE_W{note_pick_onehot[w]}} & wait_reason_reg[w]);
      note_full   = note_full | (note_pick_onehot[w] & wait_full_reg[w]);
    end
    word_data = {`MPF_WORD_W{1'b0}};
    for (s = 0; s < VBUFS; s = s + 1) begin
      for (k = 0; k < 8; k = k + 1) begin
        word_data = word_data | ({`MPF_WORD_W{(word_vbuf == s[VBUF_W-1:0]) &&
            (word_index == k[2:0])}} & vbuf_data_reg[s][k*`MPF_WORD_W+:`MPF_WORD_W]);
      end
    end
  end

  // read table, lines written into the free entry before the filter decides
  wire line_write = xreq_fire & xreq_read & ~(&ort_busy);
  reg [ORTS-1:0] ort_answered;

  always @(*) begin : p_ort_answered
    integer o;

    for (o = 0; o < ORTS; o = o + 1) begin
      ort_answered[o] = rsp_free & (m_l2_rsp_tag == o[ORT_W-1:0]);
    end
  end

  always @(posedge clk) begin : p_ort_valid
    integer o;

    if (!rst_n) begin
      ort_valid_reg <= {ORTS{1'b0}};
      ort_stale_reg <= {ORTS{1'b0}};
    end else begin
      for (o = 0; o < ORTS; o = o + 1) begin
        if (s_ctx_switch & ort_valid_reg[o]) begin
          ort_stale_reg[o] <= 1'b1;
        end
        if (ort_answered[o] | ort_withdrawn[o]) begin
          ort_valid_reg[o] <= 1'b0;
        end
      end
      if (ort_alloc) begin
        ort_valid_reg[ort_alloc_index] <= 1'b1;
        ort_stale_reg[ort_alloc_index] <= 1'b0;
      end
    end
  end

  // The L2 still answers a read it accepted before a reset of the block alone,
  // so the issued bit is cleared only by that answer or by power-on reset, and
  // keeps the tag out of use until then.
  always @(posedge clk) begin : p_ort_issued
    integer o;

    if (!rst_por_n) begin
      ort_issued_reg <= {ORTS{1'b0}};
    end else begin
      for (o = 0; o < ORTS; o = o + 1) begin
        if (ort_issued_now[o]) begin
          ort_issued_reg[o] <= 1'b1;
        end else if (ort_answered[o]) begin
          ort_issued_reg[o] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (line_write) begin
      ort_pa_line_reg[ort_alloc_index] <= s_xreq_pa_line;
      ort_va_line_reg[ort_alloc_index] <= s_xreq_va_line;
    end
  end

  // value buffer
  always @(posedge clk) begin
    if (!rst_n) begin
      vbuf_valid_reg <= {VBUFS{1'b0}};
      vbuf_ptr_reg   <= {VBUF_W{1'b0}};
    end else if (withdraw) begin
      vbuf_valid_reg <= {VBUFS{1'b0}};
    end else if (rsp_cached) begin
      vbuf_valid_reg[vbuf_victim] <= 1'b1;
      vbuf_ptr_reg                <= vbuf_victim + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rsp_cached) begin
      vbuf_pa_line_reg[vbuf_victim] <= m_l2_rsp_line;
      vbuf_va_line_reg[vbuf_victim] <= ort_va_line_reg[m_l2_rsp_tag];
      vbuf_data_reg[vbuf_victim]    <= m_l2_rsp_data;
    end
  end

  // waiter updates, one cycle behind the lookups and answers
  always @(posedge clk) begin
    if (!rst_n || s_ctx_switch) begin
      join_valid_reg   <= 1'b0;
      local_valid_reg  <= 1'b0;
      answer_valid_reg <= 1'b0;
    end else begin
      join_valid_reg   <= read_live | (xreq_tlb_stale & xreq_read);
      local_valid_reg  <= lread_live;
      answer_valid_reg <= rsp_live;
    end
  end

  always @(posedge clk) begin
    join_owner_reg    <= s_xreq_owner;
    join_gen_reg      <= s_xreq_owner_gen;
    join_word_reg     <= s_xreq_word;
    join_slot_reg     <= xreq_vbuf_index;
    join_ort_reg      <= read_issue ? ort_alloc_index : xreq_ort_index;
    join_reason_reg   <= read_dup ? `MPF_NOTE_DUP : `MPF_NOTE_OTHER;
    join_state_reg    <= read_vbuf ? WAIT_WORD : (read_ort | read_issue) ? WAIT_ORT : WAIT_NOTE;
    local_owner_reg   <= s_lread_owner;
    local_gen_reg     <= s_lread_owner_gen;
    local_word_reg    <= s_lread_word;
    local_slot_reg    <= lread_vbuf_index;
    local_ort_reg     <= lread_ort_index;
    local_state_reg   <= lread_vbuf ? WAIT_WORD : lread_ort ? WAIT_ORT : WAIT_NOTE;
    answer_tag_reg    <= m_l2_rsp_tag;
    answer_cached_reg <= rsp_cached;
    answer_slot_reg   <= vbuf_victim;
    answer_reason_reg <= rsp_reason;
    answer_full_reg   <= rsp_full;
  end

  // A read that joined a line answered in the cycle of its lookup takes that
  // answer now, because its waiter was not yet waiting when the answer came.
  wire join_answered = answer_valid_reg & (join_state_reg == WAIT_ORT) &
      (join_ort_reg == answer_tag_reg);
  wire local_answered = answer_valid_reg & (local_state_reg == WAIT_ORT) &
      (local_ort_reg == answer_tag_reg);
  wire [1:0] answer_state = answer_cached_reg ? WAIT_WORD : WAIT_NOTE;

  always @(posedge clk) begin : p_wait_state
    integer w;
    reg on_answer;
    reg dropped;

    for (w = 0; w < OWNERS; w = w + 1) begin
      on_answer = answer_valid_reg & (wait_state_reg[w] == WAIT_ORT) &
          (wait_ort_reg[w] == answer_tag_reg);
      dropped = (wait_state_reg[w] == WAIT_ORT) & ort_withdrawn[wait_ort_reg[w]];
      if (!rst_n || s_ctx_switch) begin
        wait_state_reg[w] <= WAIT_IDLE;
      end else if (join_valid_reg & (join_owner_reg == w[OWNER_W-1:0])) begin
        wait_gen_reg[w]    <= join_gen_reg;
        wait_word_reg[w]   <= join_word_reg;
        wait_ort_reg[w]    <= join_ort_reg;
        wait_full_reg[w]   <= 1'b0;
        wait_state_reg[w]  <= join_state_reg;
        wait_vbuf_reg[w]   <= join_slot_reg;
        wait_reason_reg[w] <= join_reason_reg;
        if (join_answered) begin
          wait_state_reg[w]  <= answer_state;
          wait_vbuf_reg[w]   <= answer_slot_reg;
          wait_reason_reg[w] <= answer_reason_reg;
          wait_full_reg[w]   <= answer_full_reg;
        end else if ((join_state_reg == WAIT_ORT) & ort_withdrawn[join_ort_reg]) begin
          wait_state_reg[w]  <= WAIT_NOTE;
          wait_reason_reg[w] <= `MPF_NOTE_OTHER;
        end
      end else if (local_valid_reg & (local_owner_reg == w[OWNER_W-1:0])) begin
        wait_gen_reg[w]    <= local_gen_reg;
        wait_word_reg[w]   <= local_word_reg;
        wait_ort_reg[w]    <= local_ort_reg;
        wait_full_reg[w]   <= 1'b0;
        wait_state_reg[w]  <= local_state_reg;
        wait_vbuf_reg[w]   <= local_slot_reg;
        wait_reason_reg[w] <= `MPF_NOTE_OTHER;
        if (local_answered) begin
          wait_state_reg[w]  <= answer_state;
          wait_vbuf_reg[w]   <= answer_slot_reg;
          wait_reason_reg[w] <= answer_reason_reg;
          wait_full_reg[w]   <= answer_full_reg;
        end else if ((local_state_reg == WAIT_ORT) & ort_withdrawn[local_ort_reg]) begin
          wait_state_reg[w] <= WAIT_NOTE;
        end
      end else if (on_answer) begin
        wait_state_reg[w]  <= answer_state;
        wait_vbuf_reg[w]   <= answer_slot_reg;
        wait_reason_reg[w] <= answer_reason_reg;
        wait_full_reg[w]   <= answer_full_reg;
      end else if (dropped) begin
        wait_state_reg[w]  <= WAIT_NOTE;
        wait_reason_reg[w] <= `MPF_NOTE_OTHER;
        wait_full_reg[w]   <= 1'b0;
      end else if ((word_send & word_pick_onehot[w]) | (note_send & note_pick_onehot[w])) begin
        wait_state_reg[w] <= WAIT_IDLE;
      end
    end
  end

  // output queue
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_reg <= 2'b00;
    end else if (withdraw) begin
      queue_valid_reg <= 2'b00;
    end else begin
      if (head_fire) begin
        queue_valid_reg <= {1'b0, queue_valid_reg[1]};
      end
      if (enqueue) begin
        if (head_fire | ~queue_valid_reg[0]) begin
          queue_valid_reg <= {1'b0, 1'b1};
        end else begin
          queue_valid_reg <= 2'b11;
        end
      end
    end
  end

  // Every accepted request is written into the entry it would take, and only
  // the valid bit waits for the filter, which keeps the filter lookup off the
  // enables of the payload flops.
  wire push_head = ~queue_valid_reg[0] | (head_fire & ~queue_valid_reg[1]);
  wire [ORT_W-1:0] queue_tag = xreq_read ? ort_alloc_index : {ORT_W{1'b0}};

  always @(posedge clk) begin
    if (head_fire) begin
      queue_type_reg[0]  <= queue_type_reg[1];
      queue_line_reg[0]  <= queue_line_reg[1];
      queue_tag_reg[0]   <= queue_tag_reg[1];
      queue_pf_id_reg[0] <= queue_pf_id_reg[1];
    end
    if (xreq_fire & push_head) begin
      queue_type_reg[0]  <= s_xreq_type;
      queue_line_reg[0]  <= s_xreq_pa_line;
      queue_tag_reg[0]   <= queue_tag;
      queue_pf_id_reg[0] <= s_xreq_pf_id;
    end
    if (xreq_fire & ~push_head) begin
      queue_type_reg[1]  <= s_xreq_type;
      queue_line_reg[1]  <= s_xreq_pa_line;
      queue_tag_reg[1]   <= queue_tag;
      queue_pf_id_reg[1] <= s_xreq_pf_id;
    end
  end

  // words, notices and issue events
  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg  <= 1'b0;
      note_valid_reg  <= 1'b0;
      issue_valid_reg <= 1'b0;
      word_ptr_reg    <= {OWNER_W{1'b0}};
      note_ptr_reg    <= {OWNER_W{1'b0}};
    end else begin
      word_valid_reg  <= word_send;
      note_valid_reg  <= note_send;
      issue_valid_reg <= head_fire;
      if (word_send) begin
        word_ptr_reg <= word_pick + 1'b1;
      end
      if (note_send) begin
        note_ptr_reg <= note_pick + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (word_send) begin
      word_owner_reg     <= word_pick;
      word_owner_gen_reg <= word_gen;
      word_data_reg      <= word_data;
    end
    if (note_send) begin
      note_owner_reg     <= note_pick;
      note_owner_gen_reg <= note_gen;
      note_reason_reg    <= note_reason;
      note_full_reg      <= note_full;
    end
    if (head_fire) begin
      issue_type_reg  <= queue_type_reg[0];
      issue_pf_id_reg <= queue_pf_id_reg[0];
    end
  end

  // event counts
  reg [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_next;

  always @(*) begin
    cnt_next = {(`MPF_NUM_CNT * `MPF_CNT_INC_W) {1'b0}};
    cnt_next[`MPF_CNT_DROP_STALE*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] =
        {2'b00, xreq_stale | xreq_switch} + {2'b00, lread_stale | lread_switch};
    cnt_next[`MPF_CNT_DROP_TLB_STALE*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] =
        {2'b00, xreq_tlb_stale & ~s_ctx_switch} + (withdraw_tlb ? {2'b00, withdrawn[0]} +
        {2'b00, withdrawn[1]} : 3'd0);
    cnt_next[`MPF_CNT_DROP_WITHDRAW*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] =
        withdraw_tlb ? 3'd0 : {2'b00, withdrawn[0]} + {2'b00, withdrawn[1]};
    cnt_next[`MPF_CNT_DROP_VBUF_FULL*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {
      2'b00, note_valid_reg & note_full_reg
    };
    cnt_next[`MPF_CNT_DROP_FILTER*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {
      2'b00, (read_dup | prefetch_dup) & ~s_ctx_switch
    };
    cnt_next[`MPF_CNT_DROP_ORT_FULL*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {
      2'b00, read_full & ~s_ctx_switch
    };
    cnt_next[`MPF_CNT_DROP_RSP_UNMATCHED*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {
      2'b00, rsp_fire & ~rsp_live
    };
    cnt_next[`MPF_CNT_DROP_L2_ERR*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {2'b00, rsp_error};
    cnt_next[`MPF_CNT_ISSUE_PF_L2*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {
      2'b00, head_fire & (queue_type_reg[0] == `MPF_REQ_PF_L2)
    };
    cnt_next[`MPF_CNT_ISSUE_PF_L1*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {
      2'b00, head_fire & (queue_type_reg[0] == `MPF_REQ_PF_L1)
    };
    cnt_next[`MPF_CNT_ISSUE_VREAD*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {2'b00, head_read_fire};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_reg       <= {(`MPF_NUM_CNT * `MPF_CNT_INC_W) {1'b0}};
      tgen_last_reg <= {`MPF_TGEN_W{1'b0}};
    end else begin
      cnt_reg       <= cnt_next;
      tgen_last_reg <= xlat_tgen;
    end
  end

  // ports
  assign s_xreq_ready      = rst_n & ~xlat_flush & ~queue_valid_reg[1];
  assign s_lread_ready     = rst_n & ~xlat_flush;
  assign m_l2_rsp_ready    = rst_n;
  assign m_l2_req_valid    = rst_n & queue_valid_reg[0] & ~xlat_flush;
  assign m_l2_req_type     = queue_type_reg[0];
  assign m_l2_req_line     = queue_line_reg[0];
  assign m_l2_req_tag      = queue_tag_reg[0];
  assign m_l2_req_pf_id    = queue_pf_id_reg[0];
  assign m_word_valid      = rst_n & word_valid_reg;
  assign m_word_owner      = word_owner_reg;
  assign m_word_owner_gen  = word_owner_gen_reg;
  assign m_word_data       = word_data_reg;
  assign m_rnote_valid     = rst_n & note_valid_reg;
  assign m_rnote_owner     = note_owner_reg;
  assign m_rnote_owner_gen = note_owner_gen_reg;
  assign m_rnote_reason    = note_reason_reg;
  assign m_issue_valid     = rst_n & issue_valid_reg;
  assign m_issue_type      = issue_type_reg;
  assign m_issue_pf_id     = issue_pf_id_reg;
  assign m_cnt_inc         = cnt_reg;

endmodule
