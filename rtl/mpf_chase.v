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
  localparam integer RING = `MPF_CHASE_RING;
  localparam integer RING_W = 3;
  localparam integer HASH_W = `MPF_CHASE_HASH_W;
  localparam integer LIFE_W = `MPF_CHASE_LIFE_W;
  localparam integer LIFE_TICKS = `MPF_CHASE_LIFE_TICKS;
  localparam [LIFE_W-1:0] LIFE_LAST = LIFE_TICKS[LIFE_W-1:0] - 1'b1;
  localparam [`MPF_HOP_W-1:0] HOP_MAX = `MPF_HOP_MAX;
  localparam integer BEHIND_MAX = 2;
  localparam integer BEHIND_W = 2;
  localparam [`MPF_HOP_W-1:0] HOP_ONE = 1;
  localparam [`MPF_HOP_W-1:0] HOP_TWO = 2;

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

  // event lanes, in queue order
  localparam integer EVENTS = 4;
  localparam integer EV_DUP = 0;
  localparam integer EV_LATE0 = 1;
  localparam integer EV_WORD = 3;
  localparam integer EVENT_DEPTH = 8;

  // entries
  reg [STATE_W-1:0] state_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] hop_reg;
  reg [`MPF_LINK_IDX_W-1:0] index_reg[0:ENTRIES-1];
  reg [`MPF_GEN_W-1:0] gen_reg[0:ENTRIES-1];
  reg [EGEN_W-1:0] egen_reg[0:ENTRIES-1];
  reg [`MPF_VA_W-1:0] va_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] va_ok_reg;
  reg [`MPF_FUNCT3_W-1:0] funct3_reg[0:ENTRIES-1];
  reg [`MPF_HOP_W-1:0] hops_reg[0:ENTRIES-1];
  reg [TIMER_W-1:0] timer_reg[0:ENTRIES-1];
  reg [IDX_W-1:0] leader_reg[0:ENTRIES-1];
  reg [`MPF_WORD_W-1:0] word_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] payload_lane_reg;

  reg [STATE_W-1:0] state_next[0:ENTRIES-1];

  // walk history and lifetime
  reg [READS_W-1:0] reads_reg[0:ENTRIES-1];
  reg [ENTRIES*RING*HASH_W-1:0] ring_reg;
  reg [ENTRIES-1:0] ending_reg;
  reg [LIFE_W-1:0] age_reg[0:ENTRIES-1];
  reg [LIFE_W-1:0] age_clock_reg;

  // producer ops ahead of a hop chase, oldest first
  reg [BEHIND_W-1:0] behind_reg[0:ENTRIES-1];
  reg [BEHIND_MAX*HASH_W-1:0] behind_hash_reg[0:ENTRIES-1];

  function automatic [HASH_W-1:0] va_hash;
    input [47:0] va;
    begin
      va_hash = va[15:0] ^ va[31:16] ^ va[47:32];
    end
  endfunction

  // a limit above the history depth would let the walk check lose its reference
  wire [`MPF_HOP_W-1:0] hop_limit = (ctrl_hop_limit > HOP_MAX) ? HOP_MAX : ctrl_hop_limit;


  // state decode
  reg [ENTRIES-1:0] is_free;
  reg [ENTRIES-1:0] is_wait;
  reg [ENTRIES-1:0] is_park;
  reg [ENTRIES-1:0] is_timed;
  reg [ENTRIES-1:0] is_pending;
  reg [ENTRIES-1:0] expire;

  always @(*) begin : p_is_free
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      is_free[i] = state_reg[i] == ST_FREE;
      is_wait[i] = state_reg[i] == ST_WAIT;
      is_park[i] = state_reg[i] == ST_PARK;
      is_pending[i] = (state_reg[i] == ST_ISSUE) | (state_reg[i] == ST_SENDING) |
          (state_reg[i] == ST_FOLLOW) | (state_reg[i] == ST_LOCAL) | (state_reg[i] == ST_WAIT);
      is_timed[i] = ~is_free[i] & (state_reg[i] != ST_SENDING) & (state_reg[i] != ST_BUSY);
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
      unpark[i] = is_park[i] & ~ending_reg[i] & (hops_reg[i] < hop_limit);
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
      ready_request[i] = (state_reg[i] == ST_READY) & ~expire[i] & ~ending_reg[i];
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

  // cycle and hop-count ends, on the next hop's VA
  reg [RING*HASH_W-1:0] done_ring;
  reg done_seen;
  wire [HASH_W-1:0] done_hash = va_hash(done_va[47:0]);
  wire [READS_W-1:0] done_reads = reads_reg[done_entry];

  always @(*) begin : p_done_seen
    integer i;
    integer k;

    done_ring = {(RING * HASH_W) {1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (done_entry == i[IDX_W-1:0]) begin
        done_ring = ring_reg[i*RING*HASH_W+:RING*HASH_W];
      end
    end
    done_seen = 1'b0;
    for (k = 0; k < RING; k = k + 1) begin
      if ((done_reads > k[READS_W-1:0]) & (done_ring[k*HASH_W+:HASH_W] == done_hash)) begin
        done_seen = 1'b1;
      end
    end
  end

  wire done_hop_next = done_valid & done_next & hop_reg[done_entry] & ~ending_reg[done_entry];
  wire done_cycle = done_hop_next & done_seen;
  wire done_life = done_hop_next & ~done_seen & (done_reads >= HOP_LIFE);
  wire done_continue = done_hop_next & ~done_seen & (done_reads < HOP_LIFE);
  wire done_below_limit = hops_reg[done_entry] < hop_limit;

  // probe hashes
  localparam integer PROBE_LINE_W = 48 - LINE_LSB;
  reg [LANES*HASH_W-1:0] probe_hash;
  reg [47:0] probe_va;

  always @(*) begin : p_probe_hash
    integer l;

    for (l = 0; l < LANES; l = l + 1) begin
      probe_va = {
        s_probe_line[l*`MPF_VA_LINE_W+:PROBE_LINE_W], s_probe_offset[l*LINE_LSB+:LINE_LSB]
      };
      probe_hash[l*HASH_W+:HASH_W] = va_hash(probe_va);
    end
  end

  // allocations; a grant is only counted when stale, because the probe of its op
  // already released the hop
  reg [LANES-1:0] alloc_live;
  reg [LANES-1:0] alloc_stale;
  reg [LANES-1:0] alloc_new;
  reg [LANES-1:0] alloc_hop;
  reg [LANES-1:0] alloc_held;
  reg [ENTRIES-1:0] live;
  reg [`MPF_LINK_IDX_W-1:0] alloc_index[0:LANES-1];
  reg [`MPF_ALLOC_KIND_W-1:0] alloc_kind[0:LANES-1];
  reg [LANES-1:0] alloc_probe;
  reg [HASH_W-1:0] alloc_probe_hash[0:LANES-1];

  // A hop allocation for a producer that a live hop entry already holds acts as a grant, and a
  // grant for a producer that none holds starts a chase. Ops close behind a hop-allocating op,
  // and the op that ended a chase off its walk, rely on this.
  always @(*) begin : p_alloc_kind
    integer i;
    integer l;
    integer m;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      live[i] = ~is_free[i] & ~ending_reg[i];
    end
    for (l = 0; l < LANES; l = l + 1) begin
      alloc_kind[l] = s_alloc_kind[l*`MPF_ALLOC_KIND_W+:`MPF_ALLOC_KIND_W];
      alloc_index[l] = s_alloc_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W];
      alloc_stale[l] = rst_n & s_alloc_valid[l] &
          (s_alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W] != ctx_gen);
      alloc_live[l] = rst_n & s_alloc_valid[l] & ~alloc_stale[l];
      alloc_hop[l] = (alloc_kind[l] == `MPF_ALLOC_HOP) | (alloc_kind[l] == `MPF_ALLOC_GRANT);

      // a probe beside a hop allocation comes from the op after the allocating one
      alloc_probe[l] = 1'b0;
      alloc_probe_hash[l] = probe_hash[0+:HASH_W];
      for (m = 0; m < LANES; m = m + 1) begin
        if (s_probe_valid[m] &
            (s_probe_index[m*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] == alloc_index[l]) &
            (s_probe_gen[m*`MPF_GEN_W+:`MPF_GEN_W] == s_alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W])) begin
          alloc_probe[l] = alloc_hop[l];
          alloc_probe_hash[l] = probe_hash[m*HASH_W+:HASH_W];
        end
      end

      alloc_held[l] = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (hop_reg[i] & live[i] & (index_reg[i] == alloc_index[l]) &
            (gen_reg[i] == s_alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W])) begin
          alloc_held[l] = 1'b1;
        end
      end
      alloc_new[l] = alloc_live[l] & ((alloc_kind[l] == `MPF_ALLOC_RUNAHEAD) |
                                      (alloc_hop[l] & ~alloc_held[l]));
    end
  end

  // An entry that timed out with its read still out stays unallocated until that read is
  // answered. Reusing it earlier would let its generation wrap and give two reads in flight
  // the same owner and owner_gen.
  reg  [ENTRIES-1:0] drain_reg;
  reg  [ENTRIES-1:0] drained;
  reg  [ENTRIES-1:0] end_free;
  reg  [ENTRIES-1:0] is_open;
  wire [ EGEN_W-1:0] word_old_gen = egen_reg[s_word_owner] - {{(EGEN_W - 1) {1'b0}}, 1'b1};
  wire [ EGEN_W-1:0] xnote_old_gen = egen_reg[s_xnote_owner] - {{(EGEN_W - 1) {1'b0}}, 1'b1};
  wire [ EGEN_W-1:0] rnote_old_gen = egen_reg[s_rnote_owner] - {{(EGEN_W - 1) {1'b0}}, 1'b1};

  always @(*) begin : p_drained
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      drained[i] = (s_word_valid & (s_word_owner == i[IDX_W-1:0]) &
                    (s_word_owner_gen == word_old_gen)) |
          (s_xnote_valid & (s_xnote_owner == i[IDX_W-1:0]) &
           (s_xnote_owner_gen == xnote_old_gen)) |
          (s_rnote_valid & (s_rnote_owner == i[IDX_W-1:0]) &
           (s_rnote_owner_gen == rnote_old_gen));
      is_open[i] = is_free[i] & ~drain_reg[i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n | ctx_switch) begin
      drain_reg <= {ENTRIES{1'b0}};
    end else begin
      drain_reg <= (drain_reg & ~drained) | ((expire | (end_free & ~answered)) & is_wait);
    end
  end

  // lane 0 takes the lowest free entry and lane 1 the highest
  reg [IDX_W-1:0] free_low;
  reg [IDX_W-1:0] free_high;

  always @(*) begin : p_free_low
    integer i;

    free_low  = {IDX_W{1'b0}};
    free_high = {IDX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (is_open[i]) begin
        free_low = i[IDX_W-1:0];
      end
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (is_open[i]) begin
        free_high = i[IDX_W-1:0];
      end
    end
  end

  wire any_free = |is_open;
  wire [LANES-1:0] alloc_take;
  wire [IDX_W-1:0] alloc_entry[0:LANES-1];

  assign alloc_take[0]  = alloc_new[0] & any_free;
  assign alloc_take[1]  = alloc_new[1] & any_free & ((free_low != free_high) | ~alloc_new[0]);
  assign alloc_entry[0] = free_low;
  assign alloc_entry[1] = free_high;

  wire [LANES-1:0] alloc_full = alloc_new & ~alloc_take;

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

  // late check
  reg [LANES-1:0] probe_late;

  always @(*) begin : p_probe_late
    integer i;
    integer l;

    for (l = 0; l < LANES; l = l + 1) begin
      probe_late[l] = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (s_probe_valid[l] & is_pending[i] & ~hop_reg[i] &
            (index_reg[i] == s_probe_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W]) &
            (gen_reg[i] == s_probe_gen[l*`MPF_GEN_W+:`MPF_GEN_W]) &
            (va_reg[i][`MPF_VA_W-1:LINE_LSB] ==
             s_probe_line[l*`MPF_VA_LINE_W+:`MPF_VA_LINE_W])) begin
          probe_late[l] = 1'b1;
        end
      end
    end
  end

  // walk check: each later op of the producer against the read made for its instance
  localparam [BEHIND_W-1:0] BEHIND_FULL = BEHIND_MAX[BEHIND_W-1:0];
  reg [ENTRIES*LANES-1:0] probe_own;
  reg [ENTRIES-1:0] probe_hit;
  reg [HASH_W-1:0] probe_pick;
  reg [ENTRIES-1:0] offwalk;
  reg [ENTRIES-1:0] sending;
  reg [ENTRIES-1:0] catch_up;
  reg [ENTRIES-1:0] hop_sent;
  reg [ENTRIES-1:0] behind_push;
  reg [HASH_W-1:0] probe_push_hash[0:ENTRIES-1];
  reg [BEHIND_W-1:0] behind_left[0:ENTRIES-1];
  reg [BEHIND_W-1:0] behind_next[0:ENTRIES-1];
  reg [`MPF_HOP_W-1:0] hops_sent;
  reg [`MPF_HOP_W-1:0] hops_next[0:ENTRIES-1];
  reg [RING_W-1:0] expect_slot;
  reg [HASH_W-1:0] slot_hash[0:RING-1];
  reg [HASH_W-1:0] expect_hash;
  reg [HASH_W-1:0] later_hash;
  reg expect_match;
  reg later_match;

  wire [HASH_W-1:0] send_hash = va_hash(send_va[47:0]);
  wire [HASH_W-1:0] send_behind_hash = behind_hash_reg[send_entry_reg][0+:HASH_W];

  always @(*) begin : p_offwalk
    integer i;
    integer k;
    integer l;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      probe_hit[i] = 1'b0;
      probe_pick   = probe_hash[0+:HASH_W];
      for (l = 0; l < LANES; l = l + 1) begin
        probe_own[i*LANES+l] = s_probe_valid[l] & hop_reg[i] & live[i] &
            (index_reg[i] == s_probe_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W]) &
            (gen_reg[i] == s_probe_gen[l*`MPF_GEN_W+:`MPF_GEN_W]);
        if (probe_own[i*LANES+l]) begin
          probe_hit[i] = 1'b1;
          probe_pick   = probe_hash[l*HASH_W+:HASH_W];
        end
      end
      probe_push_hash[i] = probe_pick;

      // the read sent this cycle counts before the probe
      sending[i] = send_valid_reg & (send_entry_reg == i[IDX_W-1:0]) & hop_reg[i];
      catch_up[i] = sending[i] & (behind_reg[i] != {BEHIND_W{1'b0}});
      hop_sent[i] = sending[i] & ~catch_up[i] & (hops_reg[i] != {`MPF_HOP_W{1'b1}});
      hops_sent = hops_reg[i] + {{(`MPF_HOP_W - 1) {1'b0}}, hop_sent[i]};
      behind_left[i] = behind_reg[i] - {{(BEHIND_W - 1) {1'b0}}, catch_up[i]};
      for (k = 0; k < RING; k = k + 1) begin
        slot_hash[k] = (hop_sent[i] & (reads_reg[i][RING_W-1:0] == k[RING_W-1:0])) ? send_hash :
            ring_reg[(i*RING+k)*HASH_W+:HASH_W];
      end
      expect_slot = reads_reg[i][RING_W-1:0] + {{(RING_W - 1) {1'b0}}, sending[i]} -
          hops_sent[RING_W-1:0];
      expect_hash = {HASH_W{1'b0}};
      later_hash = {HASH_W{1'b0}};
      for (k = 0; k < RING; k = k + 1) begin
        if (expect_slot == k[RING_W-1:0]) begin
          expect_hash = slot_hash[k];
        end
        if (expect_slot + 1'b1 == k[RING_W-1:0]) begin
          later_hash = slot_hash[k];
        end
      end
      expect_match = probe_pick == expect_hash;
      later_match = (hops_sent > {{(`MPF_HOP_W - 2) {1'b0}}, 2'd1}) & (probe_pick == later_hash);

      // Ahead of the producer, the op must load the read made for its instance, or the next one
      // when the op before it was dropped. Behind it, the op's hash waits for the read of its
      // node, up to BEHIND_MAX ops and only until the first read has left. A chase overtaken
      // after that reads one node per value-read latency and never catches up, so it ends and
      // the op's grant restarts it from the producer.
      behind_push[i] = 1'b0;
      hops_next[i] = hops_sent;
      offwalk[i] = catch_up[i] & (send_hash != send_behind_hash);
      if (probe_hit[i]) begin
        if (hops_sent != {`MPF_HOP_W{1'b0}}) begin
          hops_next[i] = hops_sent - ((later_match & ~expect_match) ? HOP_TWO : HOP_ONE);
          if (~expect_match & ~later_match) begin
            offwalk[i] = 1'b1;
          end
        end else if ((behind_left[i] == BEHIND_FULL) | (reads_reg[i] != {READS_W{1'b0}})) begin
          offwalk[i] = 1'b1;
        end else begin
          behind_push[i] = 1'b1;
        end
      end
      behind_next[i] = behind_left[i] + {{(BEHIND_W - 1) {1'b0}}, behind_push[i]};
    end
  end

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
      if ((state_reg[i] == ST_FOLLOW) & ~expire[i] & ~is_wait[leader_reg[i]]) begin
        state_next[i] = ST_LOCAL;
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

  always @(posedge clk) begin : p_behind
    integer i;
    integer k;
    integer l;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (!rst_n) begin
        behind_reg[i] <= {BEHIND_W{1'b0}};
      end else begin
        behind_reg[i] <= behind_next[i];
        for (l = 0; l < LANES; l = l + 1) begin
          if (alloc_take[l] & (alloc_entry[l] == i[IDX_W-1:0])) begin
            behind_reg[i] <= {{(BEHIND_W - 1) {1'b0}}, alloc_probe[l]};
          end
        end
      end
      for (k = 0; k < BEHIND_MAX; k = k + 1) begin
        if (catch_up[i] & (k < BEHIND_MAX - 1)) begin
          behind_hash_reg[i][k*HASH_W+:HASH_W] <= behind_hash_reg[i][(k+1)*HASH_W+:HASH_W];
        end
        if (behind_push[i] & (behind_left[i] == k[BEHIND_W-1:0])) begin
          behind_hash_reg[i][k*HASH_W+:HASH_W] <= probe_push_hash[i];
        end
      end
      for (l = 0; l < LANES; l = l + 1) begin
        if (alloc_take[l] & (alloc_entry[l] == i[IDX_W-1:0])) begin
          behind_hash_reg[i][0+:HASH_W] <= alloc_probe_hash[l];
        end
      end
    end
  end

  // entry fields
  always @(posedge clk) begin : p_word
    integer i;
    integer k;
    integer l;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (word_take & (s_word_owner == i[IDX_W-1:0])) begin
        word_reg[i] <= s_word_data;
      end
      if (send_valid_reg & (send_entry_reg == i[IDX_W-1:0])) begin
        leader_reg[i] <= leader_pick;
      end
      hops_reg[i] <= hops_next[i];
      if (age_tick[i] & live[i] & (age_reg[i] != LIFE_LAST)) begin
        age_reg[i] <= age_reg[i] + 1'b1;
      end
      if (send_valid_reg & (send_entry_reg == i[IDX_W-1:0]) & hop_reg[i]) begin
        reads_reg[i] <= reads_reg[i] + 1'b1;
        for (k = 0; k < RING; k = k + 1) begin
          if (reads_reg[i][RING_W-1:0] == k[RING_W-1:0]) begin
            ring_reg[(i*RING+k)*HASH_W+:HASH_W] <= va_hash(send_va[47:0]);
          end
        end
      end
      if (done_valid & done_continue & (done_entry == i[IDX_W-1:0])) begin
        va_reg[i]    <= done_va;
        va_ok_reg[i] <= done_va_ok;
      end
      for (l = 0; l < LANES; l = l + 1) begin
        if (alloc_take[l] & (alloc_entry[l] == i[IDX_W-1:0])) begin
          hop_reg[i] <= alloc_hop[l];
          reads_reg[i] <= {READS_W{1'b0}};
          age_reg[i] <= {LIFE_W{1'b0}};
          index_reg[i] <= alloc_index[l];
          gen_reg[i] <= s_alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W];
          va_reg[i] <= s_alloc_va[l*`MPF_VA_W+:`MPF_VA_W];
          va_ok_reg[i] <= s_alloc_va_ok[l];
          funct3_reg[i] <= s_alloc_funct3[l*`MPF_FUNCT3_W+:`MPF_FUNCT3_W];
          hops_reg[i] <= {`MPF_HOP_W{1'b0}};
          payload_lane_reg[i] <= l[0];
        end
      end
    end
  end

  // events toward the link table
  wire word_runahead = word_take & ~hop_reg[s_word_owner];
  wire dup_runahead = (rnote_take & ~hop_reg[s_rnote_owner] &
                       (s_rnote_reason == `MPF_NOTE_DUP)) |
      (xnote_take & ~hop_reg[s_xnote_owner] & (s_xnote_reason == `MPF_NOTE_DUP));
  wire [`MPF_LINK_IDX_W-1:0] dup_index = (rnote_take & (s_rnote_reason == `MPF_NOTE_DUP)) ?
      index_reg[s_rnote_owner] : index_reg[s_xnote_owner];

  reg [EVENTS-1:0] event_new;
  reg [EVENTS*`MPF_CEVT_W-1:0] event_new_kind;
  reg [EVENTS*`MPF_LINK_IDX_W-1:0] event_new_index;
  wire [2:0] lost_events;

  always @(*) begin : p_event_new
    integer l;

    event_new[EV_DUP] = dup_runahead;
    event_new_kind[EV_DUP*`MPF_CEVT_W+:`MPF_CEVT_W] = `MPF_CEVT_DUP;
    event_new_index[EV_DUP*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] = dup_index;
    for (l = 0; l < LANES; l = l + 1) begin
      event_new[EV_LATE0+l] = probe_late[l];
      event_new_kind[(EV_LATE0+l)*`MPF_CEVT_W+:`MPF_CEVT_W] = `MPF_CEVT_LATE;
      event_new_index[(EV_LATE0+l)*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] =
          s_probe_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W];
    end
    event_new[EV_WORD] = word_runahead;
    event_new_kind[EV_WORD*`MPF_CEVT_W+:`MPF_CEVT_W] = `MPF_CEVT_WORD;
    event_new_index[EV_WORD*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] = index_reg[s_word_owner];
  end

  mpf_chase_event #(
      .LANES(EVENTS),
      .DEPTH(EVENT_DEPTH)
  ) u_event (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (ctx_switch),
      .s_valid(event_new),
      .s_kind (event_new_kind),
      .s_index(event_new_index),
      .m_valid(m_cevt_valid),
      .m_index(m_cevt_index),
      .m_kind (m_cevt_kind),
      .lost   (lost_events)
  );

  // hop state toward the link table
  reg [ENTRIES-1:0] hop_valid;
  reg [ENTRIES*`MPF_LINK_IDX_W-1:0] hop_index;

  always @(*) begin : p_hop_valid
    integer i;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      hop_valid[i] = hop_reg[i] & live[i];
      hop_index[i*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] = index_reg[i];
    end
  end

  // event counts
  reg [5:0] timeout_backlog_reg;
  reg [5:0] timeout_total;
  reg [2:0] timeout_out;
  reg [2:0] hop_reads;
  reg [2:0] runahead_allocs;
  reg [2:0] offwalk_ends;
  reg [2:0] lifetime_ends;
  reg [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_next;
  reg [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_reg;

  // Several entries can time out in one cycle, so the count is drained
  // through a backlog at up to seven per cycle.
  always @(*) begin : p_timeout_total
    integer i;
    integer l;

    timeout_total = timeout_backlog_reg;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      timeout_total = timeout_total + {5'd0, expire[i] & ~ctx_switch};
    end
    timeout_out = (timeout_total > 6'd7) ? 3'd7 : timeout_total[2:0];
    hop_reads = {2'b00, send_valid_reg & hop_reg[send_entry_reg]};
    runahead_allocs = 3'd0;

    // one producer per live hop entry, so at most one off-walk end per probe lane and one for the
    // read being sent, and the staggered age ticks end at most one entry per cycle
    offwalk_ends = 3'd0;
    lifetime_ends = {2'b00, done_life};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      offwalk_ends  = offwalk_ends + {2'b00, end_offwalk[i]};
      lifetime_ends = lifetime_ends + {2'b00, end_age[i]};
    end
    for (l = 0; l < LANES; l = l + 1) begin
      runahead_allocs = runahead_allocs +
          {2'b00, alloc_take[l] & (alloc_kind[l] == `MPF_ALLOC_RUNAHEAD)};
    end
    cnt_next = {(`MPF_NUM_CNT * `MPF_CNT_INC_W) {1'b0}};
    cnt_next[`MPF_CNT_DROP_STALE*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] =
        {2'b00, alloc_stale[0]} + {2'b00, alloc_stale[1]};
    cnt_next[`MPF_CNT_DROP_CHASE_FULL*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] =
        {2'b00, alloc_full[0]} + {2'b00, alloc_full[1]};
    cnt_next[`MPF_CNT_DROP_TIMEOUT*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = timeout_out;
    cnt_next[`MPF_CNT_DROP_CHASE_EVT*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = lost_events;
    cnt_next[`MPF_CNT_RUNAHEAD*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = runahead_allocs;
    cnt_next[`MPF_CNT_HOPS*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = hop_reads;
    cnt_next[`MPF_CNT_CHASE_OFFWALK*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = offwalk_ends;
    cnt_next[`MPF_CNT_CHASE_CYCLE*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {2'b00, done_cycle};
    cnt_next[`MPF_CNT_CHASE_LIFETIME*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = lifetime_ends;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      timeout_backlog_reg <= 6'd0;
      cnt_reg <= {(`MPF_NUM_CNT * `MPF_CNT_INC_W) {1'b0}};
    end else begin
      timeout_backlog_reg <= timeout_total - {3'd0, timeout_out};
      cnt_reg <= cnt_next;
    end
  end

  // ports
  assign m_hop_valid       = hop_valid & {ENTRIES{rst_n}};
  assign m_hop_index       = hop_index;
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
  assign m_cnt_inc         = cnt_reg;

endmodule
