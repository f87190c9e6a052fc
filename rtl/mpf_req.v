`include "mpf_defs.vh"

module mpf_req (
    input wire clk,
    input wire rst_n,

    // context
    input wire                   ctx_switch,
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

  function automatic [OWNER_W-1:0] first_set;
    input [OWNERS-1:0] vector;
    integer k;
    begin
      first_set = {OWNER_W{1'b0}};
      for (k = OWNERS - 1; k >= 0; k = k - 1) begin
        if (vector[k]) begin
          first_set = k[OWNER_W-1:0];
        end
      end
    end
  endfunction

  // outstanding read table
  reg [ORTS-1:0] ort_valid_reg;
  reg [ORTS-1:0] ort_stale_reg;
  reg [ORTS-1:0] ort_issued_reg;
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
  reg [OWNERS-1:0] wait_owner_reg;
  reg [ORT_W-1:0] wait_ort_reg[0:OWNERS-1];
  reg [VBUF_W-1:0] wait_vbuf_reg[0:OWNERS-1];
  reg [2:0] wait_word_reg[0:OWNERS-1];
  reg [`MPF_CHASE_GEN_W-1:0] wait_gen_reg[0:OWNERS-1];
  reg [`MPF_NOTE_W-1:0] wait_reason_reg[0:OWNERS-1];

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
  reg issue_valid_reg;
  reg [`MPF_REQ_TYPE_W-1:0] issue_type_reg;
  reg [`MPF_PF_ID_W-1:0] issue_pf_id_reg;
  reg [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_reg;


  // request entry
  wire xreq_fire = s_xreq_valid & s_xreq_ready;
  wire xreq_read = s_xreq_type == `MPF_REQ_VREAD;
  wire xreq_stale = xreq_fire & (s_xreq_gen != ctx_gen);
  wire xreq_tlb_stale = xreq_fire & ~xreq_stale & (s_xreq_tgen != xlat_tgen);
  wire xreq_live = xreq_fire & ~xreq_stale & ~xreq_tlb_stale;
  wire filter_hit;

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

  wire [VBUF_W-1:0] xreq_vbuf_index = first_set(
      {{(OWNERS - VBUFS) {1'b0}}, xreq_vbuf_match}
  ) [VBUF_W-1:0];
  wire [VBUF_W-1:0] lread_vbuf_index = first_set(
      {{(OWNERS - VBUFS) {1'b0}}, lread_vbuf_match}
  ) [VBUF_W-1:0];
  wire [ORT_W-1:0] xreq_ort_index = first_set(
      {{(OWNERS - ORTS) {1'b0}}, xreq_ort_match}
  ) [ORT_W-1:0];
  wire [ORT_W-1:0] lread_ort_index = first_set(
      {{(OWNERS - ORTS) {1'b0}}, lread_ort_match}
  ) [ORT_W-1:0];
  wire [ORT_W-1:0] ort_alloc_index = first_set(
      {{(OWNERS - ORTS) {1'b0}}, ~ort_valid_reg}
  ) [ORT_W-1:0];

  // value read outcome, in priority order
  wire read_live = xreq_live & xreq_read;
  wire read_vbuf = read_live & (|xreq_vbuf_match);
  wire read_ort = read_live & ~read_vbuf & (|xreq_ort_match);
  wire read_rest = read_live & ~read_vbuf & ~read_ort;
  wire read_dup = read_rest & filter_hit;
  wire read_full = read_rest & ~filter_hit & (&ort_valid_reg);
  wire read_issue = read_rest & ~filter_hit & ~(&ort_valid_reg);
  wire prefetch_dup = xreq_live & ~xreq_read & filter_hit;
  wire prefetch_issue = xreq_live & ~xreq_read & ~filter_hit;
  wire push = read_issue | prefetch_issue;

  mpf_req_filter u_filter (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_line (s_xreq_pa_line),
      .lookup_hit  (filter_hit),
      .insert_valid(push),
      .insert_line (s_xreq_pa_line)
  );

  // local reads
  wire lread_fire = s_lread_valid & s_lread_ready;
  wire lread_stale = lread_fire & (s_lread_gen != ctx_gen);
  wire lread_live = lread_fire & ~lread_stale;
  wire lread_vbuf = lread_live & (|lread_vbuf_match);
  wire lread_ort = lread_live & ~lread_vbuf & (|lread_ort_match);

  // head of the output queue
  wire head_fire = rst_n & queue_valid_reg[0] & m_l2_req_ready;
  wire head_read_fire = head_fire & (queue_type_reg[0] == `MPF_REQ_VREAD);
  wire withdraw = ctx_switch | xlat_flush;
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
  wire rsp_known = ort_valid_reg[m_l2_rsp_tag] & ort_issued_reg[m_l2_rsp_tag] &
      (ort_pa_line_reg[m_l2_rsp_tag] == m_l2_rsp_line);
  wire rsp_live = rsp_fire & rsp_known & ~ort_stale_reg[m_l2_rsp_tag];
  wire rsp_free = rsp_fire & rsp_known;
  wire rsp_error = rsp_live & m_l2_rsp_error;
  wire rsp_good = rsp_live & ~m_l2_rsp_error;

  // A line with words still to deliver is pinned in the value buffer, and so
  // is a line hit by this cycle's lookups. With every slot pinned the answer
  // is not kept and its waiters get a notice instead.
  reg [VBUFS-1:0] vbuf_pinned;
  reg [VBUF_W-1:0] vbuf_victim;
  reg vbuf_victim_found;
  reg [VBUF_W-1:0] vbuf_try;

  always @(*) begin : p_vbuf_pinned
    integer i;
    integer w;

    vbuf_pinned = {VBUFS{1'b0}};
    for (w = 0; w < OWNERS; w = w + 1) begin
      if (wait_state_reg[w] == WAIT_WORD) begin
        vbuf_pinned[wait_vbuf_reg[w]] = 1'b1;
      end
    end
    if (read_vbuf) begin
      vbuf_pinned[xreq_vbuf_index] = 1'b1;
    end
    if (lread_vbuf) begin
      vbuf_pinned[lread_vbuf_index] = 1'b1;
    end
    vbuf_victim = vbuf_ptr_reg;
    vbuf_victim_found = 1'b0;
    for (i = VBUFS - 1; i >= 0; i = i - 1) begin
      vbuf_try = vbuf_ptr_reg + i[VBUF_W-1:0];
      if (!vbuf_pinned[vbuf_try]) begin
        vbuf_victim = vbuf_try;
        vbuf_victim_found = 1'b1;
      end
    end
  end

  wire rsp_cached = rsp_good & vbuf_victim_found;
  wire rsp_noted = rsp_live & ~rsp_cached;
  wire [`MPF_NOTE_W-1:0] rsp_reason = m_l2_rsp_error ? `MPF_NOTE_L2_ERR : `MPF_NOTE_OTHER;

  // delivery, chain owners first
  reg [OWNERS-1:0] word_pending;
  reg [OWNERS-1:0] note_pending;

  always @(*) begin : p_word_pending
    integer w;

    for (w = 0; w < OWNERS; w = w + 1) begin
      word_pending[w] = wait_state_reg[w] == WAIT_WORD;
      note_pending[w] = wait_state_reg[w] == WAIT_NOTE;
    end
  end

  wire [OWNERS-1:0] word_owner_pending = word_pending & wait_owner_reg;
  wire word_send = (|word_pending) & ~ctx_switch;
  wire [OWNER_W-1:0] word_pick = (|word_owner_pending) ? first_set(
      word_owner_pending
  ) : first_set(
      word_pending
  );
  wire note_send = (|note_pending) & ~ctx_switch;
  wire [OWNER_W-1:0] note_pick = first_set(note_pending);
  wire [VBUF_W-1:0] word_vbuf = wait_vbuf_reg[word_pick];
  wire [2:0] word_index = wait_word_reg[word_pick];

  // read table
  always @(posedge clk) begin : p_ort_valid
    integer o;

    if (!rst_n) begin
      ort_valid_reg  <= {ORTS{1'b0}};
      ort_stale_reg  <= {ORTS{1'b0}};
      ort_issued_reg <= {ORTS{1'b0}};
    end else begin
      for (o = 0; o < ORTS; o = o + 1) begin
        if (ort_issued_now[o]) begin
          ort_issued_reg[o] <= 1'b1;
        end
        if (ctx_switch & ort_valid_reg[o]) begin
          ort_stale_reg[o] <= 1'b1;
        end
        if ((rsp_free & (m_l2_rsp_tag == o[ORT_W-1:0])) | ort_withdrawn[o]) begin
          ort_valid_reg[o] <= 1'b0;
        end
      end
      if (read_issue) begin
        ort_valid_reg[ort_alloc_index]  <= 1'b1;
        ort_stale_reg[ort_alloc_index]  <= 1'b0;
        ort_issued_reg[ort_alloc_index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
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

  // waiters
  always @(posedge clk) begin : p_wait_state
    integer w;

    if (!rst_n) begin
      for (w = 0; w < OWNERS; w = w + 1) begin
        wait_state_reg[w] <= WAIT_IDLE;
      end
    end else if (ctx_switch) begin
      for (w = 0; w < OWNERS; w = w + 1) begin
        wait_state_reg[w] <= WAIT_IDLE;
      end
    end else begin
      for (w = 0; w < OWNERS; w = w + 1) begin
        if ((word_send & (word_pick == w[OWNER_W-1:0])) |
            (note_send & (note_pick == w[OWNER_W-1:0]))) begin
          wait_state_reg[w] <= WAIT_IDLE;
        end
        if (wait_state_reg[w] == WAIT_ORT) begin
          if (rsp_cached & (wait_ort_reg[w] == m_l2_rsp_tag)) begin
            wait_state_reg[w] <= WAIT_WORD;
            wait_vbuf_reg[w]  <= vbuf_victim;
          end else if (rsp_noted & (wait_ort_reg[w] == m_l2_rsp_tag)) begin
            wait_state_reg[w]  <= WAIT_NOTE;
            wait_reason_reg[w] <= rsp_reason;
          end else if (ort_withdrawn[wait_ort_reg[w]]) begin
            wait_state_reg[w]  <= WAIT_NOTE;
            wait_reason_reg[w] <= `MPF_NOTE_OTHER;
          end
        end
      end

      // local read
      if (lread_live) begin
        wait_owner_reg[s_lread_owner] <= 1'b0;
        wait_gen_reg[s_lread_owner]   <= s_lread_owner_gen;
        wait_word_reg[s_lread_owner]  <= s_lread_word;
        if (lread_vbuf) begin
          wait_state_reg[s_lread_owner] <= WAIT_WORD;
          wait_vbuf_reg[s_lread_owner]  <= lread_vbuf_index;
        end else if (lread_ort & rsp_cached & (lread_ort_index == m_l2_rsp_tag)) begin
          wait_state_reg[s_lread_owner] <= WAIT_WORD;
          wait_vbuf_reg[s_lread_owner]  <= vbuf_victim;
        end else if (lread_ort & rsp_noted & (lread_ort_index == m_l2_rsp_tag)) begin
          wait_state_reg[s_lread_owner]  <= WAIT_NOTE;
          wait_reason_reg[s_lread_owner] <= rsp_reason;
        end else if (lread_ort) begin
          wait_state_reg[s_lread_owner] <= WAIT_ORT;
          wait_ort_reg[s_lread_owner]   <= lread_ort_index;
        end else begin
          wait_state_reg[s_lread_owner]  <= WAIT_NOTE;
          wait_reason_reg[s_lread_owner] <= `MPF_NOTE_OTHER;
        end
      end

      // translated value read
      if ((read_live | (xreq_tlb_stale & xreq_read))) begin
        wait_owner_reg[s_xreq_owner] <= read_issue;
        wait_gen_reg[s_xreq_owner]   <= s_xreq_owner_gen;
        wait_word_reg[s_xreq_owner]  <= s_xreq_word;
        if (read_vbuf) begin
          wait_state_reg[s_xreq_owner] <= WAIT_WORD;
          wait_vbuf_reg[s_xreq_owner]  <= xreq_vbuf_index;
        end else if (read_ort & rsp_cached & (xreq_ort_index == m_l2_rsp_tag)) begin
          wait_state_reg[s_xreq_owner] <= WAIT_WORD;
          wait_vbuf_reg[s_xreq_owner]  <= vbuf_victim;
        end else if (read_ort & rsp_noted & (xreq_ort_index == m_l2_rsp_tag)) begin
          wait_state_reg[s_xreq_owner]  <= WAIT_NOTE;
          wait_reason_reg[s_xreq_owner] <= rsp_reason;
        end else if (read_ort) begin
          wait_state_reg[s_xreq_owner] <= WAIT_ORT;
          wait_ort_reg[s_xreq_owner]   <= xreq_ort_index;
        end else if (read_issue) begin
          wait_state_reg[s_xreq_owner] <= WAIT_ORT;
          wait_ort_reg[s_xreq_owner]   <= ort_alloc_index;
        end else begin
          wait_state_reg[s_xreq_owner]  <= WAIT_NOTE;
          wait_reason_reg[s_xreq_owner] <= read_dup ? `MPF_NOTE_DUP : `MPF_NOTE_OTHER;
        end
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
      if (push) begin
        if (head_fire | ~queue_valid_reg[0]) begin
          queue_valid_reg <= {1'b0, 1'b1};
        end else begin
          queue_valid_reg <= 2'b11;
        end
      end
    end
  end

  // push into entry 0 when it will be empty after this cycle
  wire push_head = ~queue_valid_reg[0] | (head_fire & ~queue_valid_reg[1]);

  always @(posedge clk) begin
    if (head_fire) begin
      queue_type_reg[0]  <= queue_type_reg[1];
      queue_line_reg[0]  <= queue_line_reg[1];
      queue_tag_reg[0]   <= queue_tag_reg[1];
      queue_pf_id_reg[0] <= queue_pf_id_reg[1];
    end
    if (push & push_head) begin
      queue_type_reg[0]  <= s_xreq_type;
      queue_line_reg[0]  <= s_xreq_pa_line;
      queue_tag_reg[0]   <= read_issue ? ort_alloc_index : {ORT_W{1'b0}};
      queue_pf_id_reg[0] <= s_xreq_pf_id;
    end
    if (push & ~push_head) begin
      queue_type_reg[1]  <= s_xreq_type;
      queue_line_reg[1]  <= s_xreq_pa_line;
      queue_tag_reg[1]   <= read_issue ? ort_alloc_index : {ORT_W{1'b0}};
      queue_pf_id_reg[1] <= s_xreq_pf_id;
    end
  end

  // words, notices and issue events
  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg  <= 1'b0;
      note_valid_reg  <= 1'b0;
      issue_valid_reg <= 1'b0;
    end else begin
      word_valid_reg  <= word_send;
      note_valid_reg  <= note_send;
      issue_valid_reg <= head_fire;
    end
  end

  always @(posedge clk) begin
    if (word_send) begin
      word_owner_reg     <= word_pick;
      word_owner_gen_reg <= wait_gen_reg[word_pick];
      word_data_reg      <= vbuf_data_reg[word_vbuf][word_index*`MPF_WORD_W+:`MPF_WORD_W];
    end
    if (note_send) begin
      note_owner_reg     <= note_pick;
      note_owner_gen_reg <= wait_gen_reg[note_pick];
      note_reason_reg    <= wait_reason_reg[note_pick];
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
        {2'b00, xreq_stale} + {2'b00, lread_stale};
    cnt_next[`MPF_CNT_DROP_TLB_STALE*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] =
        {2'b00, xreq_tlb_stale} + (ctx_switch ? 3'd0 : {2'b00, withdrawn[0]} +
        {2'b00, withdrawn[1]});
    cnt_next[`MPF_CNT_DROP_WITHDRAW*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] =
        ctx_switch ? {2'b00, withdrawn[0]} + {2'b00, withdrawn[1]} : 3'd0;
    cnt_next[`MPF_CNT_DROP_FILTER*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {
      2'b00, read_dup | prefetch_dup
    };
    cnt_next[`MPF_CNT_DROP_ORT_FULL*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {2'b00, read_full};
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
      cnt_reg <= {(`MPF_NUM_CNT * `MPF_CNT_INC_W) {1'b0}};
    end else begin
      cnt_reg <= cnt_next;
    end
  end

  // ports
  assign s_xreq_ready      = rst_n & ~withdraw & ~queue_valid_reg[1];
  assign s_lread_ready     = rst_n & ~withdraw;
  assign m_l2_rsp_ready    = rst_n;
  assign m_l2_req_valid    = rst_n & queue_valid_reg[0];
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
