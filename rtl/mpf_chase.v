`include "mpf_defs.vh"

module mpf_chase (
    input wire clk,
    input wire rst_n,

    // control
    input wire [`MPF_HOP_W-1:0] ctrl_hop_limit,
    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // allocations and grants from the link banks
    input wire [                             `MPF_REC_LANES-1:0] s_alloc_valid,
    input wire [           `MPF_REC_LANES*`MPF_ALLOC_KIND_W-1:0] s_alloc_kind,
    input wire [             `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_alloc_index,
    input wire [                  `MPF_REC_LANES*`MPF_GEN_W-1:0] s_alloc_gen,
    input wire [                   `MPF_REC_LANES*`MPF_VA_W-1:0] s_alloc_va,
    input wire [                             `MPF_REC_LANES-1:0] s_alloc_va_ok,
    input wire [               `MPF_REC_LANES*`MPF_FUNCT3_W-1:0] s_alloc_funct3,
    input wire [             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] s_alloc_slot_valid,
    input wire [             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] s_alloc_slot_self,
    input wire [`MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] s_alloc_slot_alpha,
    input wire [ `MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_BETA_W-1:0] s_alloc_slot_beta,

    // retiring producer instances
    input wire [                `MPF_REC_LANES-1:0] s_probe_valid,
    input wire [`MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_probe_index,
    input wire [ `MPF_REC_LANES*`MPF_VA_LINE_W-1:0] s_probe_line,
    input wire [`MPF_REC_LANES*`MPF_LINE_OFF_W-1:0] s_probe_offset,
    input wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0] s_probe_gen,

    // hop state and events toward the link banks
    output wire [                `MPF_CHASE_ENTRIES-1:0] m_hop_valid,
    output wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0] m_hop_index,
    output wire                                          m_cevt_valid,
    output wire [                   `MPF_LINK_IDX_W-1:0] m_cevt_index,
    output wire [                       `MPF_CEVT_W-1:0] m_cevt_kind,

    // value read candidates
    output wire                        m_vread_valid,
    output wire [       `MPF_VA_W-1:0] m_vread_va,
    output wire                        m_vread_va_ok,
    output wire [   `MPF_FUNCT3_W-1:0] m_vread_funct3,
    output wire [`MPF_CHASE_IDX_W-1:0] m_vread_owner,
    output wire [`MPF_CHASE_GEN_W-1:0] m_vread_owner_gen,
    output wire [      `MPF_GEN_W-1:0] m_vread_gen,

    // consumer candidates
    output wire                    m_cand_valid,
    output wire [   `MPF_VA_W-1:0] m_cand_va,
    output wire                    m_cand_va_ok,
    output wire [`MPF_PF_ID_W-1:0] m_cand_pf_id,
    output wire [  `MPF_GEN_W-1:0] m_cand_gen,

    // reads served by the value buffer or an outstanding read, bypassing translation
    output wire                        m_lread_valid,
    input  wire                        m_lread_ready,
    output wire [  `MPF_VA_LINE_W-1:0] m_lread_line,
    output wire [                 2:0] m_lread_word,
    output wire [`MPF_CHASE_IDX_W-1:0] m_lread_owner,
    output wire [`MPF_CHASE_GEN_W-1:0] m_lread_owner_gen,
    output wire [      `MPF_GEN_W-1:0] m_lread_gen,

    // words and notices
    input wire                        s_word_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] s_word_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_word_owner_gen,
    input wire [     `MPF_WORD_W-1:0] s_word_data,
    input wire                        s_xnote_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] s_xnote_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_xnote_owner_gen,
    input wire [     `MPF_NOTE_W-1:0] s_xnote_reason,
    input wire                        s_rnote_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] s_rnote_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_rnote_owner_gen,
    input wire [     `MPF_NOTE_W-1:0] s_rnote_reason,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  localparam integer ENTRIES = `MPF_CHASE_ENTRIES;
  localparam integer IDX_W = `MPF_CHASE_IDX_W;
  localparam integer EGEN_W = `MPF_CHASE_GEN_W;
  localparam integer LANES = `MPF_REC_LANES;
  localparam integer SLOTS = `MPF_LINK_SLOTS;
  localparam integer TIMER_W = `MPF_CHASE_TIMER_W;
  localparam integer LINE_LSB = `MPF_LINE_OFF_W;
  localparam [TIMER_W-1:0] TIMER_LAST = `MPF_CHASE_TIMEOUT - 1;
  localparam integer READS_W = `MPF_CHASE_READS_W;
  localparam [READS_W-1:0] HOP_LIFE = `MPF_CHASE_HOP_LIFE;
  localparam integer LIFE_W = `MPF_CHASE_LIFE_W;
  localparam integer LIFE_TICKS = `MPF_CHASE_LIFE_TICKS;
  localparam [LIFE_W-1:0] LIFE_LAST = LIFE_TICKS[LIFE_W-1:0] - 1'b1;
  localparam [`MPF_HOP_W-1:0] HOP_MAX = `MPF_HOP_MAX;

  // entry states
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_FREE = 4'd0;
  localparam [STATE_W-1:0] ST_ISSUE = 4'd1;
  localparam [STATE_W-1:0] ST_SENDING = 4'd2;
  localparam [STATE_W-1:0] ST_FOLLOW = 4'd3;
  localparam [STATE_W-1:0] ST_LOCAL = 4'd4;
  localparam [STATE_W-1:0] ST_WAIT = 4'd5;
  localparam [STATE_W-1:0] ST_READY = 4'd6;
  localparam [STATE_W-1:0] ST_BUSY = 4'd7;
  localparam [STATE_W-1:0] ST_PARK = 4'd8;

  // entries
  reg [STATE_W-1:0] state_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] hop_reg;
  reg [`MPF_LINK_IDX_W-1:0] index_reg[0:ENTRIES-1];
  reg [`MPF_GEN_W-1:0] gen_reg[0:ENTRIES-1];
  reg [EGEN_W-1:0] egen_reg[0:ENTRIES-1];
  reg [`MPF_VA_W-1:0] va_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] va_ok_reg;
  reg [`MPF_FUNCT3_W-1:0] funct3_reg[0:ENTRIES-1];
  reg [TIMER_W-1:0] timer_reg[0:ENTRIES-1];
  reg [IDX_W-1:0] leader_reg[0:ENTRIES-1];
  reg [`MPF_WORD_W-1:0] word_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] payload_lane_reg;

  reg [STATE_W-1:0] state_next[0:ENTRIES-1];
  wire [ENTRIES*`MPF_HOP_W-1:0] hops;
  reg [`MPF_HOP_W-1:0] hops_entry[0:ENTRIES-1];

  // ends and lifetime
  reg [ENTRIES-1:0] ending_reg;
  reg [LIFE_W-1:0] age_reg[0:ENTRIES-1];
  reg [LIFE_W-1:0] age_clock_reg;

  // a limit above the history depth would let the walk check lose its reference
  wire [`MPF_HOP_W-1:0] hop_limit = (ctrl_hop_limit > HOP_MAX) ? HOP_MAX : ctrl_hop_limit;


  // state decode
  reg [ENTRIES-1:0] is_free;
  reg [ENTRIES-1:0] is_wait;
  reg [ENTRIES-1:0] is_ready;
  reg [ENTRIES-1:0] is_park;
  reg [ENTRIES-1:0] is_timed;
  reg [ENTRIES-1:0] is_pending;
  reg [ENTRIES-1:0] expire;

  // a read of the entry is still to come or outstanding
  function automatic read_pending;
    input [STATE_W-1:0] state;
    begin
      read_pending = (state == ST_ISSUE) | (state == ST_SENDING) | (state == ST_FOLLOW) |
          (state == ST_LOCAL) | (state == ST_WAIT);
    end
  endfunction

  always @(*) begin : p_is_free
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      is_free[i] = state_reg[i] == ST_FREE;
      is_wait[i] = state_reg[i] == ST_WAIT;
      is_ready[i] = state_reg[i] == ST_READY;
      is_park[i] = state_reg[i] == ST_PARK;
      is_pending[i] = read_pending(state_reg[i]);
      is_timed[i] = ~is_free[i] & (state_reg[i] != ST_SENDING) & (state_reg[i] != ST_BUSY);
      hops_entry[i] = hops[i*`MPF_HOP_W+:`MPF_HOP_W];
    end
  end

  // answers
  wire word_take = s_word_valid & is_wait[s_word_owner] &
      (egen_reg[s_word_owner] == s_word_owner_gen);
  wire xnote_take = s_xnote_valid & is_wait[s_xnote_owner] &
      (egen_reg[s_xnote_owner] == s_xnote_owner_gen);
  wire rnote_take = s_rnote_valid & is_wait[s_rnote_owner] &
      (egen_reg[s_rnote_owner] == s_rnote_owner_gen);

  reg [ENTRIES-1:0] answered;
  reg [ENTRIES-1:0] unpark;

  always @(*) begin : p_answered
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      answered[i] = (word_take & (s_word_owner == i[IDX_W-1:0])) |
          (xnote_take & (s_xnote_owner == i[IDX_W-1:0])) |
          (rnote_take & (s_rnote_owner == i[IDX_W-1:0]));
      unpark[i] = is_park[i] & ~ending_reg[i] & (hops_entry[i] < hop_limit);
      expire[i] = is_timed[i] & ~ending_reg[i] & (timer_reg[i] == TIMER_LAST) & ~answered[i] &
          ~unpark[i];
    end
  end

  // read issue, one entry per cycle
  reg [ENTRIES-1:0] issue_request;
  reg [ENTRIES-1:0] local_request;
  reg [ENTRIES-1:0] ready_request;

  always @(*) begin : p_issue_request
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      issue_request[i] = (state_reg[i] == ST_ISSUE) & ~expire[i] & ~ending_reg[i];
      local_request[i] = (state_reg[i] == ST_LOCAL) & ~expire[i] & ~ending_reg[i];
      ready_request[i] = is_ready[i] & ~expire[i] & ~ending_reg[i];
    end
  end

  wire issue_found;
  wire [IDX_W-1:0] issue_pick;

  mpf_chase_pick u_issue_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(issue_request),
      .take   (1'b1),
      .found  (issue_found),
      .pick   (issue_pick)
  );

  reg send_valid_reg;
  reg [IDX_W-1:0] send_entry_reg;

  wire [`MPF_VA_W-1:0] send_va = va_reg[send_entry_reg];
  wire send_va_ok = va_ok_reg[send_entry_reg];
  reg [ENTRIES-1:0] leader_match;
  reg [IDX_W-1:0] leader_pick;

  // coalesce with a live read of the same line
  always @(*) begin : p_leader_pick
    integer i;

    leader_pick = {IDX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      leader_match[i] = is_wait[i] & va_ok_reg[i] & send_va_ok &
          (va_reg[i][`MPF_VA_W-1:LINE_LSB] == send_va[`MPF_VA_W-1:LINE_LSB]);
      if (leader_match[i]) begin
        leader_pick = i[IDX_W-1:0];
      end
    end
  end

  wire send_follow = send_valid_reg & (|leader_match);
  wire send_read = send_valid_reg & ~(|leader_match);

  // a resent read was counted as a hop when first sent
  reg [ENTRIES-1:0] resend_reg;
  wire send_first = send_valid_reg & ~resend_reg[send_entry_reg];

  always @(posedge clk) begin
    if (!rst_n | ctx_switch) begin
      send_valid_reg <= 1'b0;
    end else begin
      send_valid_reg <= issue_found;
    end
  end

  always @(posedge clk) begin
    if (issue_found) begin
      send_entry_reg <= issue_pick;
    end
  end

  // value read candidate
  reg vread_valid_reg;
  reg [`MPF_VA_W-1:0] vread_va_reg;
  reg vread_va_ok_reg;
  reg [`MPF_FUNCT3_W-1:0] vread_funct3_reg;
  reg [IDX_W-1:0] vread_owner_reg;
  reg [EGEN_W-1:0] vread_owner_gen_reg;
  reg [`MPF_GEN_W-1:0] vread_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vread_valid_reg <= 1'b0;
    end else begin
      vread_valid_reg <= send_read & ~ctx_switch;
    end
  end

  always @(posedge clk) begin
    if (send_read) begin
      vread_va_reg        <= send_va;
      vread_va_ok_reg     <= send_va_ok;
      vread_funct3_reg    <= funct3_reg[send_entry_reg];
      vread_owner_reg     <= send_entry_reg;
      vread_owner_gen_reg <= egen_reg[send_entry_reg];
      vread_gen_reg       <= gen_reg[send_entry_reg];
    end
  end

  // local read
  wire local_found;
  wire [IDX_W-1:0] local_pick;
  reg lread_valid_reg;
  reg [`MPF_VA_LINE_W-1:0] lread_line_reg;
  reg [2:0] lread_word_reg;
  reg [IDX_W-1:0] lread_owner_reg;
  reg [EGEN_W-1:0] lread_owner_gen_reg;
  reg [`MPF_GEN_W-1:0] lread_gen_reg;
  wire lread_load = local_found & (~lread_valid_reg | m_lread_ready) & ~ctx_switch;

  mpf_chase_pick u_local_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(local_request),
      .take   (lread_load),
      .found  (local_found),
      .pick   (local_pick)
  );

  always @(posedge clk) begin
    if (!rst_n | ctx_switch) begin
      lread_valid_reg <= 1'b0;
    end else if (lread_load) begin
      lread_valid_reg <= 1'b1;
    end else if (m_lread_ready) begin
      lread_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (lread_load) begin
      lread_line_reg      <= va_reg[local_pick][`MPF_VA_W-1:LINE_LSB];
      lread_word_reg      <= va_reg[local_pick][LINE_LSB-1:3];
      lread_owner_reg     <= local_pick;
      lread_owner_gen_reg <= egen_reg[local_pick];
      lread_gen_reg       <= gen_reg[local_pick];
    end
  end

  // word processing
  wire ready_found;
  wire [IDX_W-1:0] ready_pick;
  wire engine_ready;
  reg engine_valid_reg;
  reg [IDX_W-1:0] engine_entry_reg;
  wire ready_take = ready_found & (~engine_valid_reg | engine_ready);
  wire done_valid;
  wire [IDX_W-1:0] done_entry;
  wire done_next;
  wire [`MPF_VA_W-1:0] done_va;
  wire done_va_ok;

  // Each allocation lane writes its own payload RAM, because two allocations can arrive in one
  // cycle. The read address is held while the engine stalls, so the RAM output stays valid.
  localparam integer PAYLOAD_W = SLOTS * (2 + `MPF_ALPHA_W + `MPF_BETA_W);
  localparam integer BETA_LSB = SLOTS * (2 + `MPF_ALPHA_W);
  wire [LANES*PAYLOAD_W-1:0] payload_rdata;
  wire [IDX_W-1:0] payload_raddr = ready_take ? ready_pick : engine_entry_reg;
  wire [PAYLOAD_W-1:0] payload = payload_lane_reg[engine_entry_reg] ?
      payload_rdata[PAYLOAD_W+:PAYLOAD_W] : payload_rdata[0+:PAYLOAD_W];

  mpf_chase_pick u_ready_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(ready_request),
      .take   (ready_take),
      .found  (ready_found),
      .pick   (ready_pick)
  );

  always @(posedge clk) begin
    if (!rst_n | ctx_switch) begin
      engine_valid_reg <= 1'b0;
    end else if (~engine_valid_reg | engine_ready) begin
      engine_valid_reg <= ready_found;
    end
  end

  always @(posedge clk) begin
    if (ready_take) begin
      engine_entry_reg <= ready_pick;
    end
  end

  mpf_chase_engine u_engine (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_switch  (ctx_switch),
      .s_valid     (engine_valid_reg),
      .s_ready     (engine_ready),
      .s_entry     (engine_entry_reg),
      .s_word      (word_reg[engine_entry_reg]),
      .s_offset    (va_reg[engine_entry_reg][2:0]),
      .s_funct3    (funct3_reg[engine_entry_reg]),
      .s_hop       (hop_reg[engine_entry_reg]),
      .s_index     (index_reg[engine_entry_reg]),
      .s_gen       (gen_reg[engine_entry_reg]),
      .s_slot_valid(payload[0+:SLOTS]),
      .s_slot_self (payload[SLOTS+:SLOTS]),
      .s_slot_alpha(payload[2*SLOTS+:SLOTS*`MPF_ALPHA_W]),
      .s_slot_beta (payload[BETA_LSB+:SLOTS*`MPF_BETA_W]),
      .m_done_valid(done_valid),
      .m_done_entry(done_entry),
      .m_done_next (done_next),
      .m_done_va   (done_va),
      .m_done_va_ok(done_va_ok),
      .m_cand_valid(m_cand_valid),
      .m_cand_va   (m_cand_va),
      .m_cand_va_ok(m_cand_va_ok),
      .m_cand_pf_id(m_cand_pf_id),
      .m_cand_gen  (m_cand_gen)
  );

  // flat entry fields for the walk check, allocation and counts
  reg [ENTRIES-1:0] live;
  reg [ENTRIES*`MPF_LINK_IDX_W-1:0] index_flat;
  reg [ENTRIES*`MPF_GEN_W-1:0] gen_flat;
  reg [ENTRIES*`MPF_VA_LINE_W-1:0] va_line_flat;
  reg [ENTRIES-1:0] is_open;
  reg [ENTRIES-1:0] drain_reg;

  always @(*) begin : p_live
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      live[i] = ~is_free[i] & ~ending_reg[i];
      is_open[i] = is_free[i] & ~drain_reg[i];
      index_flat[i*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] = index_reg[i];
      gen_flat[i*`MPF_GEN_W+:`MPF_GEN_W] = gen_reg[i];
      va_line_flat[i*`MPF_VA_LINE_W+:`MPF_VA_LINE_W] = va_reg[i][`MPF_VA_W-1:LINE_LSB];
    end
  end

  // allocation
  wire [LANES-1:0] alloc_stale;
  wire [LANES-1:0] alloc_hop;
  wire [LANES-1:0] alloc_runahead;
  wire [LANES-1:0] alloc_take;
  wire [LANES*IDX_W-1:0] alloc_entry_flat;
  wire [LANES-1:0] alloc_full;
  wire [IDX_W-1:0] alloc_entry[0:LANES-1];

  mpf_chase_alloc u_alloc (
      .rst_n         (rst_n),
      .ctx_gen       (ctx_gen),
      .s_alloc_valid (s_alloc_valid),
      .s_alloc_kind  (s_alloc_kind),
      .s_alloc_index (s_alloc_index),
      .s_alloc_gen   (s_alloc_gen),
      .hop           (hop_reg),
      .live          (live),
      .index         (index_flat),
      .gen           (gen_flat),
      .open          (is_open),
      .alloc_stale   (alloc_stale),
      .alloc_hop     (alloc_hop),
      .alloc_runahead(alloc_runahead),
      .alloc_take    (alloc_take),
      .alloc_entry   (alloc_entry_flat),
      .alloc_full    (alloc_full)
  );

  assign alloc_entry[0] = alloc_entry_flat[0+:IDX_W];
  assign alloc_entry[1] = alloc_entry_flat[IDX_W+:IDX_W];

  // walk check, walk history and hop counts
  wire [ENTRIES-1:0] offwalk;
  wire done_seen;
  wire [READS_W-1:0] done_reads;

  mpf_chase_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_probe_valid (s_probe_valid),
      .s_probe_index (s_probe_index),
      .s_probe_line  (s_probe_line),
      .s_probe_offset(s_probe_offset),
      .s_probe_gen   (s_probe_gen),
      .hop           (hop_reg),
      .live          (live),
      .index         (index_flat),
      .gen           (gen_flat),
      .alloc_take    (alloc_take),
      .alloc_entry   (alloc_entry_flat),
      .alloc_hop     (alloc_hop),
      .alloc_index   (s_alloc_index),
      .alloc_gen     (s_alloc_gen),
      .send_valid    (send_first),
      .send_entry    (send_entry_reg),
      .send_va       (send_va[47:0]),
      .done_entry    (done_entry),
      .done_va       (done_va[47:0]),
      .offwalk       (offwalk),
      .hops          (hops),
      .done_seen     (done_seen),
      .done_reads    (done_reads)
  );

  // cycle and hop-count ends, on the next hop's VA
  wire done_hop_next = done_valid & done_next & hop_reg[done_entry] & ~ending_reg[done_entry];
  wire done_cycle = done_hop_next & done_seen;
  wire done_life = done_hop_next & ~done_seen & (done_reads >= HOP_LIFE);
  wire done_continue = done_hop_next & ~done_seen & (done_reads < HOP_LIFE);
  wire done_below_limit = hops_entry[done_entry] < hop_limit;

  // An entry that timed out with its read still out stays unallocated until that read is
  // answered. Reusing it earlier would let its generation wrap and give two reads in flight
  // the same owner and owner_gen.
  reg [ENTRIES-1:0] drained;
  reg [ENTRIES-1:0] end_free;
  wire [EGEN_W-1:0] word_old_gen = egen_reg[s_word_owner] - {{(EGEN_W - 1) {1'b0}}, 1'b1};
  wire [EGEN_W-1:0] xnote_old_gen = egen_reg[s_xnote_owner] - {{(EGEN_W - 1) {1'b0}}, 1'b1};
  wire [EGEN_W-1:0] rnote_old_gen = egen_reg[s_rnote_owner] - {{(EGEN_W - 1) {1'b0}}, 1'b1};

  always @(*) begin : p_drained
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      drained[i] = (s_word_valid & (s_word_owner == i[IDX_W-1:0]) &
                    (s_word_owner_gen == word_old_gen)) |
          (s_xnote_valid & (s_xnote_owner == i[IDX_W-1:0]) &
           (s_xnote_owner_gen == xnote_old_gen)) |
          (s_rnote_valid & (s_rnote_owner == i[IDX_W-1:0]) &
           (s_rnote_owner_gen == rnote_old_gen));
    end
  end

  always @(posedge clk) begin
    if (!rst_n | ctx_switch) begin
      drain_reg <= {ENTRIES{1'b0}};
    end else begin
      drain_reg <= (drain_reg & ~drained) | ((expire | (end_free & ~answered)) & is_wait);
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_payload
      mpf_ram_1r1w #(
          .DEPTH (ENTRIES),
          .WIDTH (PAYLOAD_W),
          .ADDR_W(IDX_W)
      ) u_payload (
          .clk(clk),
          .ren(1'b1),
          .raddr(payload_raddr),
          .rdata(payload_rdata[lane*PAYLOAD_W+:PAYLOAD_W]),
          .wen(alloc_take[lane]),
          .waddr(alloc_entry[lane]),
          .wdata({
            s_alloc_slot_beta[lane*SLOTS*`MPF_BETA_W+:SLOTS*`MPF_BETA_W],
            s_alloc_slot_alpha[lane*SLOTS*`MPF_ALPHA_W+:SLOTS*`MPF_ALPHA_W],
            s_alloc_slot_self[lane*SLOTS+:SLOTS],
            s_alloc_slot_valid[lane*SLOTS+:SLOTS]
          })
      );
    end
  endgenerate

  // ends decided this cycle take effect through ending_reg in the next one
  reg [ENTRIES-1:0] end_offwalk;
  reg [ENTRIES-1:0] end_age;
  reg [ENTRIES-1:0] age_tick;
  reg [ENTRIES-1:0] noticed;

  always @(*) begin : p_end_offwalk
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      noticed[i] = (xnote_take & (s_xnote_owner == i[IDX_W-1:0])) |
          (rnote_take & (s_rnote_owner == i[IDX_W-1:0]));
      age_tick[i] = age_clock_reg == {i[LIFE_W-2:0], 1'b0};
      end_offwalk[i] = live[i] & ~expire[i] & ~noticed[i] & ~ctx_switch & offwalk[i] &
          ~((done_cycle | done_life) & (done_entry == i[IDX_W-1:0]));
      end_age[i] = live[i] & ~expire[i] & ~noticed[i] & ~ctx_switch & ~offwalk[i] & age_tick[i] &
          (age_reg[i] == LIFE_LAST) & ~((done_cycle | done_life) & (done_entry == i[IDX_W-1:0]));
      end_free[i] = ending_reg[i] & (state_reg[i] != ST_SENDING) & (state_reg[i] != ST_BUSY);
    end
  end

  // A follower whose leader left WAIT without its word sends its own read, because a local read
  // would find no line and end the chain uncounted. The resent read skips the walk and HOPS.
  reg [ENTRIES-1:0] follow_leave;
  reg [ENTRIES-1:0] follow_local;
  reg [ENTRIES-1:0] follow_resend;
  reg [ENTRIES-1:0] is_read_next;

  always @(*) begin : p_follow
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      is_read_next[i]  = read_pending(state_next[i]);
      follow_leave[i]  = (state_reg[i] == ST_FOLLOW) & ~expire[i] & ~is_wait[leader_reg[i]];
      follow_local[i]  = follow_leave[i] & is_ready[leader_reg[i]];
      follow_resend[i] = follow_leave[i] & ~is_ready[leader_reg[i]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n | ctx_switch) begin
      resend_reg <= {ENTRIES{1'b0}};
    end else begin
      resend_reg <= (resend_reg | follow_resend) & is_read_next;
    end
  end

  // entry state
  always @(*) begin : p_state_2
    integer i;
    integer l;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      state_next[i] = state_reg[i];
      if (expire[i]) begin
        state_next[i] = ST_FREE;
      end
      if (word_take & (s_word_owner == i[IDX_W-1:0])) begin
        state_next[i] = ST_READY;
      end
      if ((xnote_take & (s_xnote_owner == i[IDX_W-1:0])) |
          (rnote_take & (s_rnote_owner == i[IDX_W-1:0]))) begin
        state_next[i] = ST_FREE;
      end
      if (follow_local[i]) begin
        state_next[i] = ST_LOCAL;
      end
      if (follow_resend[i]) begin
        state_next[i] = ST_ISSUE;
      end
      if (issue_found & (issue_pick == i[IDX_W-1:0])) begin
        state_next[i] = ST_SENDING;
      end
      if (lread_load & (local_pick == i[IDX_W-1:0])) begin
        state_next[i] = ST_WAIT;
      end
      if (ready_take & (ready_pick == i[IDX_W-1:0])) begin
        state_next[i] = ST_BUSY;
      end
      if (send_valid_reg & (send_entry_reg == i[IDX_W-1:0])) begin
        state_next[i] = send_follow ? ST_FOLLOW : ST_WAIT;
      end
      if (done_valid & (done_entry == i[IDX_W-1:0])) begin
        state_next[i] = ~done_continue ? ST_FREE : done_below_limit ? ST_ISSUE : ST_PARK;
      end
      if (unpark[i]) begin
        state_next[i] = ST_ISSUE;
      end
      if (end_free[i]) begin
        state_next[i] = ST_FREE;
      end
      if (ctx_switch) begin
        state_next[i] = ST_FREE;
      end

      // an allocation of the new context survives the switch
      for (l = 0; l < LANES; l = l + 1) begin
        if (alloc_take[l] & (alloc_entry[l] == i[IDX_W-1:0])) begin
          state_next[i] = ST_ISSUE;
        end
      end
    end
  end

  always @(posedge clk) begin : p_ending
    integer i;

    if (!rst_n | ctx_switch) begin
      ending_reg <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ending_reg[i] <= (ending_reg[i] | end_offwalk[i] | end_age[i]) & (state_next[i] != ST_FREE);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      age_clock_reg <= {LIFE_W{1'b0}};
    end else begin
      age_clock_reg <= age_clock_reg + 1'b1;
    end
  end

  always @(posedge clk) begin : p_state
    integer i;

    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        state_reg[i] <= ST_FREE;
        egen_reg[i]  <= {EGEN_W{1'b0}};
        timer_reg[i] <= {TIMER_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        state_reg[i] <= state_next[i];
        if (state_next[i] != state_reg[i]) begin
          timer_reg[i] <= {TIMER_W{1'b0}};
        end else if (timer_reg[i] != TIMER_LAST) begin
          timer_reg[i] <= timer_reg[i] + 1'b1;
        end
        if ((state_next[i] == ST_FREE) & ~is_free[i]) begin
          egen_reg[i] <= egen_reg[i] + 1'b1;
        end
      end
    end
  end

  // entry fields
  always @(posedge clk) begin : p_word
    integer i;
    integer l;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (word_take & (s_word_owner == i[IDX_W-1:0])) begin
        word_reg[i] <= s_word_data;
      end
      if (send_valid_reg & (send_entry_reg == i[IDX_W-1:0])) begin
        leader_reg[i] <= leader_pick;
      end
      if (age_tick[i] & live[i] & (age_reg[i] != LIFE_LAST)) begin
        age_reg[i] <= age_reg[i] + 1'b1;
      end
      if (done_valid & done_continue & (done_entry == i[IDX_W-1:0])) begin
        va_reg[i]    <= done_va;
        va_ok_reg[i] <= done_va_ok;
      end
      for (l = 0; l < LANES; l = l + 1) begin
        if (alloc_take[l] & (alloc_entry[l] == i[IDX_W-1:0])) begin
          hop_reg[i] <= alloc_hop[l];
          age_reg[i] <= {LIFE_W{1'b0}};
          index_reg[i] <= s_alloc_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W];
          gen_reg[i] <= s_alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W];
          va_reg[i] <= s_alloc_va[l*`MPF_VA_W+:`MPF_VA_W];
          va_ok_reg[i] <= s_alloc_va_ok[l];
          funct3_reg[i] <= s_alloc_funct3[l*`MPF_FUNCT3_W+:`MPF_FUNCT3_W];
          payload_lane_reg[i] <= l[0];
        end
      end
    end
  end

  // late check, events and counts
  wire hop_read = send_first & hop_reg[send_entry_reg];

  mpf_chase_report u_report (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_switch    (ctx_switch),
      .s_probe_valid (s_probe_valid),
      .s_probe_index (s_probe_index),
      .s_probe_line  (s_probe_line),
      .s_probe_gen   (s_probe_gen),
      .pending       (is_pending),
      .hop           (hop_reg),
      .index         (index_flat),
      .gen           (gen_flat),
      .va_line       (va_line_flat),
      .word_take     (word_take),
      .s_word_owner  (s_word_owner),
      .xnote_take    (xnote_take),
      .s_xnote_owner (s_xnote_owner),
      .s_xnote_reason(s_xnote_reason),
      .rnote_take    (rnote_take),
      .s_rnote_owner (s_rnote_owner),
      .s_rnote_reason(s_rnote_reason),
      .alloc_stale   (alloc_stale),
      .alloc_full    (alloc_full),
      .alloc_take    (alloc_take),
      .alloc_runahead(alloc_runahead),
      .hop_read      (hop_read),
      .expire        (expire),
      .end_offwalk   (end_offwalk),
      .end_age       (end_age),
      .done_cycle    (done_cycle),
      .done_life     (done_life),
      .m_cevt_valid  (m_cevt_valid),
      .m_cevt_index  (m_cevt_index),
      .m_cevt_kind   (m_cevt_kind),
      .m_cnt_inc     (m_cnt_inc)
  );

  // hop state toward the link table
  reg [ENTRIES-1:0] hop_valid;

  always @(*) begin : p_hop_valid
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      hop_valid[i] = hop_reg[i] & live[i];
    end
  end

  // ports
  assign m_hop_valid       = hop_valid & {ENTRIES{rst_n}};
  assign m_hop_index       = index_flat;
  assign m_vread_valid     = rst_n & vread_valid_reg;
  assign m_vread_va        = vread_va_reg;
  assign m_vread_va_ok     = vread_va_ok_reg;
  assign m_vread_funct3    = vread_funct3_reg;
  assign m_vread_owner     = vread_owner_reg;
  assign m_vread_owner_gen = vread_owner_gen_reg;
  assign m_vread_gen       = vread_gen_reg;
  assign m_lread_valid     = rst_n & lread_valid_reg;
  assign m_lread_line      = lread_line_reg;
  assign m_lread_word      = lread_word_reg;
  assign m_lread_owner     = lread_owner_reg;
  assign m_lread_owner_gen = lread_owner_gen_reg;
  assign m_lread_gen       = lread_gen_reg;

endmodule
