`include "mpf_defs.vh"

module mpf_chase_report (
    input wire clk,
    input wire rst_n,
    input wire ctx_switch,

    // retiring producer instances
    input wire [                `MPF_REC_LANES-1:0] s_probe_valid,
    input wire [`MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_probe_index,
    input wire [ `MPF_REC_LANES*`MPF_VA_LINE_W-1:0] s_probe_line,
    input wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0] s_probe_gen,

    // entries
    input wire [                `MPF_CHASE_ENTRIES-1:0] pending,
    input wire [                `MPF_CHASE_ENTRIES-1:0] hop,
    input wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0] index,
    input wire [     `MPF_CHASE_ENTRIES*`MPF_GEN_W-1:0] gen,
    input wire [ `MPF_CHASE_ENTRIES*`MPF_VA_LINE_W-1:0] va_line,

    // answers taken
    input wire                        word_take,
    input wire [`MPF_CHASE_IDX_W-1:0] s_word_owner,
    input wire                        xnote_take,
    input wire [`MPF_CHASE_IDX_W-1:0] s_xnote_owner,
    input wire [     `MPF_NOTE_W-1:0] s_xnote_reason,
    input wire                        rnote_take,
    input wire [`MPF_CHASE_IDX_W-1:0] s_rnote_owner,
    input wire [     `MPF_NOTE_W-1:0] s_rnote_reason,

    // allocations, reads and ends
    input wire [    `MPF_REC_LANES-1:0] alloc_stale,
    input wire [    `MPF_REC_LANES-1:0] alloc_full,
    input wire [    `MPF_REC_LANES-1:0] alloc_take,
    input wire [    `MPF_REC_LANES-1:0] alloc_runahead,
    input wire                          hop_read,
    input wire [`MPF_CHASE_ENTRIES-1:0] expire,
    input wire [`MPF_CHASE_ENTRIES-1:0] end_offwalk,
    input wire [`MPF_CHASE_ENTRIES-1:0] end_age,
    input wire                          done_cycle,
    input wire                          done_life,

    // events toward the link banks
    output wire                       m_cevt_valid,
    output wire [`MPF_LINK_IDX_W-1:0] m_cevt_index,
    output wire [    `MPF_CEVT_W-1:0] m_cevt_kind,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  localparam integer ENTRIES = `MPF_CHASE_ENTRIES;
  localparam integer LANES = `MPF_REC_LANES;

  // event lanes, in queue order
  localparam integer EVENTS = 4;
  localparam integer EV_DUP = 0;
  localparam integer EV_LATE0 = 1;
  localparam integer EV_WORD = 3;
  localparam integer EVENT_DEPTH = 8;

  // late check
  reg [LANES-1:0] probe_late;
  reg [`MPF_LINK_IDX_W-1:0] index_entry[0:ENTRIES-1];

  always @(*) begin : p_probe_late
    integer i;
    integer l;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      index_entry[i] = index[i*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W];
    end
    for (l = 0; l < LANES; l = l + 1) begin
      probe_late[l] = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (s_probe_valid[l] & pending[i] & ~hop[i] &
            (index[i*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] ==
             s_probe_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W]) &
            (gen[i*`MPF_GEN_W+:`MPF_GEN_W] == s_probe_gen[l*`MPF_GEN_W+:`MPF_GEN_W]) &
            (va_line[i*`MPF_VA_LINE_W+:`MPF_VA_LINE_W] ==
             s_probe_line[l*`MPF_VA_LINE_W+:`MPF_VA_LINE_W])) begin
          probe_late[l] = 1'b1;
        end
      end
    end
  end

  // events toward the link table
  wire word_runahead = word_take & ~hop[s_word_owner];
  wire dup_runahead = (rnote_take & ~hop[s_rnote_owner] &
                       (s_rnote_reason == `MPF_NOTE_DUP)) |
      (xnote_take & ~hop[s_xnote_owner] & (s_xnote_reason == `MPF_NOTE_DUP));
  wire [`MPF_CHASE_IDX_W-1:0] dup_owner = (rnote_take & (s_rnote_reason == `MPF_NOTE_DUP)) ?
      s_rnote_owner : s_xnote_owner;

  reg [EVENTS-1:0] event_new;
  reg [EVENTS*`MPF_CEVT_W-1:0] event_new_kind;
  reg [EVENTS*`MPF_LINK_IDX_W-1:0] event_new_index;
  wire [2:0] lost_events;

  always @(*) begin : p_event_new
    integer l;

    event_new[EV_DUP] = dup_runahead;
    event_new_kind[EV_DUP*`MPF_CEVT_W+:`MPF_CEVT_W] = `MPF_CEVT_DUP;
    event_new_index[EV_DUP*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] = index_entry[dup_owner];
    for (l = 0; l < LANES; l = l + 1) begin
      event_new[EV_LATE0+l] = probe_late[l];
      event_new_kind[(EV_LATE0+l)*`MPF_CEVT_W+:`MPF_CEVT_W] = `MPF_CEVT_LATE;
      event_new_index[(EV_LATE0+l)*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] =
          s_probe_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W];
    end
    event_new[EV_WORD] = word_runahead;
    event_new_kind[EV_WORD*`MPF_CEVT_W+:`MPF_CEVT_W] = `MPF_CEVT_WORD;
    event_new_index[EV_WORD*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] = index_entry[s_word_owner];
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

  // event counts
  reg [5:0] timeout_backlog_reg;
  reg [5:0] timeout_total;
  reg [2:0] timeout_out;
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
      runahead_allocs = runahead_allocs + {2'b00, alloc_take[l] & alloc_runahead[l]};
    end
    cnt_next = {(`MPF_NUM_CNT * `MPF_CNT_INC_W) {1'b0}};
    cnt_next[`MPF_CNT_DROP_STALE*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] =
        {2'b00, alloc_stale[0]} + {2'b00, alloc_stale[1]};
    cnt_next[`MPF_CNT_DROP_CHASE_FULL*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] =
        {2'b00, alloc_full[0]} + {2'b00, alloc_full[1]};
    cnt_next[`MPF_CNT_DROP_TIMEOUT*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = timeout_out;
    cnt_next[`MPF_CNT_DROP_CHASE_EVT*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = lost_events;
    cnt_next[`MPF_CNT_RUNAHEAD*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = runahead_allocs;
    cnt_next[`MPF_CNT_HOPS*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {2'b00, hop_read};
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

  assign m_cnt_inc = cnt_reg;

endmodule
