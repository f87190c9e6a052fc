`include "mpf_defs.vh"

module mpf_stride #(
    parameter integer MSHRS = 8
) (
    input wire clk,
    input wire rst_n,

    // control
    input wire                  ctrl_stride_en,
    input wire [  `MPF_D_W-1:0] ctrl_d,
    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // records
    input wire [            `MPF_REC_LANES-1:0] s_rec_valid,
    input wire [`MPF_REC_LANES*`MPF_HASH_W-1:0] s_rec_hash,
    input wire [  `MPF_REC_LANES*`MPF_VA_W-1:0] s_rec_va,
    input wire [            `MPF_REC_LANES-1:0] s_rec_int,
    input wire [ `MPF_REC_LANES*`MPF_GEN_W-1:0] s_rec_gen,

    // verdicts, two cycles after the record, same lane
    output wire [              `MPF_REC_LANES-1:0] m_verdict_valid,
    output wire [              `MPF_REC_LANES-1:0] m_verdict_conf,
    output wire [`MPF_REC_LANES*`MPF_STRIDE_W-1:0] m_verdict_stride,

    // stride candidates
    output wire                    m_cand_valid,
    output wire [   `MPF_VA_W-1:0] m_cand_va,
    output wire                    m_cand_va_ok,
    output wire [`MPF_PF_ID_W-1:0] m_cand_pf_id,
    output wire [  `MPF_GEN_W-1:0] m_cand_gen,

    // run-ahead suppression from the link banks
    input wire [            `MPF_REC_LANES-1:0] s_ra_valid,
    input wire [`MPF_REC_LANES*`MPF_HASH_W-1:0] s_ra_hash,
    input wire [            `MPF_REC_LANES-1:0] s_ra_on,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  localparam integer LANES = `MPF_REC_LANES;
  localparam integer SLOTS = `MPF_STRIDE_CACHE_ENTRIES;
  localparam integer SLOT_W = 4;
  localparam integer HASH_W = `MPF_HASH_W;
  localparam integer SET_W = `MPF_STRIDE_SET_W;
  localparam integer TAG_W = `MPF_STRIDE_TAG_W;
  localparam integer WAYS = `MPF_STRIDE_WAYS;
  localparam integer WAY_W = `MPF_STRIDE_WAY_W;
  localparam integer LAST_W = `MPF_STRIDE_LAST_W;
  localparam integer STRIDE_W = `MPF_STRIDE_W;
  localparam integer Q_W = `MPF_Q_W;
  localparam integer DIFF_W = STRIDE_W + 1;
  localparam integer VA_W = `MPF_VA_W;
  localparam integer GEN_W = `MPF_GEN_W;
  localparam integer CNT_W = `MPF_CNT_INC_W;
  localparam integer ENTRY_W = TAG_W + LAST_W + STRIDE_W + Q_W;

  // A fill reads the table at most MSHRS/2 cycles after its allocation and
  // installs three cycles after the read. A miss entry takes two records at
  // allocation and two per update cycle before the install, so it never
  // holds more than MSHRS + 6 records.
  localparam integer MSHR_W = $clog2(MSHRS);
  localparam integer LIST_DEPTH = MSHRS + 6;
  localparam integer LIST_STORE = LIST_DEPTH - 1;
  localparam integer COUNT_W = $clog2(LIST_DEPTH + 1);
  localparam integer CHAIN = LIST_DEPTH + LANES;
  localparam integer LIST_INDEX_W = $clog2(MSHRS * LIST_STORE);

  // at most MSHRS/2 fills wait for the read port
  localparam integer FQ_PTR_W = MSHR_W - 1;
  localparam integer FQ_DEPTH = 1 << FQ_PTR_W;
  localparam integer FQ_COUNT_W = FQ_PTR_W + 1;

  // Write-backs only read in cycles without a fill, so the queue is sized
  // to take the evictions of a burst that fills every miss entry.
  localparam integer WBQ_PTR_W = MSHR_W;
  localparam integer WBQ_DEPTH = 1 << WBQ_PTR_W;
  localparam integer WBQ_COUNT_W = WBQ_PTR_W + 1;
  localparam integer WBQ_USED_W = WBQ_COUNT_W + 1;

  localparam [1:0] SLOT_EMPTY = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_VALID = 2'd2;

  localparam [Q_W-1:0] Q_MAX = {Q_W{1'b1}};
  localparam [Q_W-1:0] Q_CONF = 2'd2;
  localparam [WBQ_USED_W-1:0] WBQ_SIZE = WBQ_DEPTH[WBQ_USED_W-1:0];
  localparam [SLOT_W:0] SET_LIMIT = WAYS[SLOT_W:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_PAIR = 2;


  // The enable is applied at translation, where the drop is counted. Every
  // record trains, and the table outlives a context switch because
  // candidates carry their record's generation.
  wire unused_inputs;

  assign unused_inputs = &{1'b0, ctrl_stride_en, ctx_switch, ctx_gen, s_rec_int};

  // cache slots
  reg [1:0] slot_state_reg[0:SLOTS-1];
  reg [HASH_W-1:0] slot_hash_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_way_known_reg;
  reg [WAY_W-1:0] slot_way_reg[0:SLOTS-1];
  reg [LAST_W-1:0] slot_last_reg[0:SLOTS-1];
  reg [STRIDE_W-1:0] slot_stride_reg[0:SLOTS-1];
  reg [Q_W-1:0] slot_q_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_ra_reg;
  reg [MSHR_W-1:0] slot_mshr_reg[0:SLOTS-1];
  // row s bit j set when slot s was used after slot j
  reg [SLOTS-1:0] slot_newer_reg[0:SLOTS-1];

  reg [1:0] slot_state_next[0:SLOTS-1];
  reg [HASH_W-1:0] slot_hash_next[0:SLOTS-1];
  reg [SLOTS-1:0] slot_way_known_next;
  reg [WAY_W-1:0] slot_way_next[0:SLOTS-1];
  reg [LAST_W-1:0] slot_last_next[0:SLOTS-1];
  reg [STRIDE_W-1:0] slot_stride_next[0:SLOTS-1];
  reg [Q_W-1:0] slot_q_next[0:SLOTS-1];
  reg [SLOTS-1:0] slot_ra_next;
  reg [MSHR_W-1:0] slot_mshr_next[0:SLOTS-1];
  reg [SLOTS-1:0] slot_newer_next[0:SLOTS-1];

  // miss entries
  reg [MSHRS-1:0] mshr_busy_reg;
  reg [COUNT_W-1:0] mshr_count_reg[0:MSHRS-1];
  reg [DIFF_W-1:0] mshr_list_reg[0:MSHRS*LIST_STORE-1];

  reg [MSHRS-1:0] mshr_busy_next;
  reg [COUNT_W-1:0] mshr_count_next[0:MSHRS-1];
  reg [DIFF_W-1:0] mshr_list_next[0:MSHRS*LIST_STORE-1];

  // update stage
  reg [LANES-1:0] u_valid_reg;
  reg [LANES-1:0] u_accept_reg;
  reg [LANES-1:0] u_alloc_reg;
  reg u_pair_reg;
  reg [LANES*SLOT_W-1:0] u_slot_reg;
  reg [LANES*MSHR_W-1:0] u_mshr_reg;
  reg [LANES*HASH_W-1:0] u_hash_reg;
  reg [LANES*VA_W-1:0] u_va_reg;
  reg [LANES*GEN_W-1:0] u_gen_reg;
  reg [LANES*DIFF_W-1:0] u_diff_reg;

  // run-ahead notices
  reg [LANES-1:0] ra_valid_reg;
  reg [LANES-1:0] ra_on_reg;
  reg [LANES*HASH_W-1:0] ra_hash_reg;

  // outputs
  reg [LANES-1:0] verdict_valid_reg;
  reg [LANES-1:0] verdict_conf_reg;
  reg [LANES*STRIDE_W-1:0] verdict_stride_reg;
  reg [1:0] drop_count_reg;

  // fill engine
  wire [WBQ_COUNT_W-1:0] wb_count;
  wire way_valid;
  wire [SLOT_W-1:0] way_slot;
  wire [WAY_W-1:0] way_given;
  wire inst_valid;
  wire [MSHR_W-1:0] inst_mshr;
  wire [SLOT_W-1:0] inst_slot;
  wire inst_found;
  wire [STRIDE_W-1:0] inst_stride;
  wire [Q_W-1:0] inst_q;
  wire [DIFF_W-1:0] inst_diff;

  // update stage summary
  reg [LANES-1:0] u_act;
  reg [LANES-1:0] u_alloc;
  reg [SLOT_W-1:0] u_victim[0:LANES-1];
  reg [MSHR_W-1:0] u_mshr[0:LANES-1];
  reg [SLOTS-1:0] u_victim_hot;
  reg [SLOTS-1:0] u_touch_hot;
  reg [LANES-1:0] u_wb_push;
  reg [WBQ_USED_W-1:0] u_wb_used;

  always @* begin : p_u_act
    integer i;
    integer s;

    for (i = 0; i < LANES; i = i + 1) begin
      u_act[i] = u_valid_reg[i] && u_accept_reg[i];
      u_alloc[i] = u_act[i] && u_alloc_reg[i];
      u_victim[i] = u_slot_reg[i*SLOT_W+:SLOT_W];
      u_mshr[i] = u_mshr_reg[i*MSHR_W+:MSHR_W];
    end
    u_victim_hot = {SLOTS{1'b0}};
    u_touch_hot  = {SLOTS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (u_alloc[i] && (u_victim[i] == s[SLOT_W-1:0])) begin
          u_victim_hot[s] = 1'b1;
        end
        if (u_act[i] && (u_slot_reg[i*SLOT_W+:SLOT_W] == s[SLOT_W-1:0])) begin
          u_touch_hot[s] = 1'b1;
        end
      end
    end
    u_wb_used = {1'b0, wb_count};
    for (i = 0; i < LANES; i = i + 1) begin
      u_wb_push[i] = u_alloc[i] && (slot_state_reg[u_victim[i]] == SLOT_VALID);
      u_wb_used = u_wb_used + {{(WBQ_USED_W - 1) {1'b0}}, u_wb_push[i]};
    end
  end

  // lookup
  reg [SLOTS-1:0] a_cam[0:LANES-1];
  reg [LANES-1:0] a_hit;
  reg [SLOT_W-1:0] a_slot[0:LANES-1];
  reg [LAST_W-1:0] a_prev[0:LANES-1];
  reg [HASH_W-1:0] a_hash[0:LANES-1];
  reg a_fwd;
  reg a_pair;

  always @* begin : p_a_hash
    integer i;
    integer k;
    integer s;

    for (i = 0; i < LANES; i = i + 1) begin
      a_hash[i] = s_rec_hash[i*HASH_W+:HASH_W];
      a_slot[i] = {SLOT_W{1'b0}};
      a_prev[i] = {LAST_W{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        a_cam[i][s] = (slot_state_reg[s] != SLOT_EMPTY) && !u_victim_hot[s] &&
            (slot_hash_reg[s] == a_hash[i]);
        if (a_cam[i][s]) begin
          a_slot[i] = a_slot[i] | s[SLOT_W-1:0];
          a_prev[i] = a_prev[i] | slot_last_reg[s];
        end
      end

      // records in the update stage are newer than the slot
      a_fwd = 1'b0;
      for (k = 0; k < LANES; k = k + 1) begin
        if (u_act[k] && (u_hash_reg[k*HASH_W+:HASH_W] == a_hash[i])) begin
          a_fwd = 1'b1;
          a_slot[i] = u_slot_reg[k*SLOT_W+:SLOT_W];
          a_prev[i] = u_va_reg[k*VA_W+:LAST_W];
        end
      end
      a_hit[i] = a_fwd || (|a_cam[i]);
    end
    a_pair = s_rec_valid[0] && s_rec_valid[1] && (a_hash[1] == a_hash[0]);
  end

  wire [DIFF_W-1:0] a_diff[0:LANES-1];

  mpf_stride_diff u_diff_lane0 (
      .va  (s_rec_va[LAST_W-1:0]),
      .last(a_prev[0]),
      .diff(a_diff[0])
  );

  mpf_stride_diff u_diff_lane1 (
      .va  (s_rec_va[VA_W+:LAST_W]),
      .last(a_pair ? s_rec_va[LAST_W-1:0] : a_prev[1]),
      .diff(a_diff[1])
  );

  // allocation, up to two per cycle
  reg [LANES-1:0] need;
  reg [SET_W-1:0] alloc_set[0:LANES-1];
  reg same_set;
  reg [SLOTS-1:0] a_busy;
  reg [SLOTS-1:0] in_set[0:LANES-1];
  reg [SLOT_W:0] set_count[0:LANES-1];
  reg [LANES-1:0] set_full;
  reg [LANES-1:0] wb_room;
  reg [SLOTS-1:0] eligible[0:LANES-1];
  reg [SLOTS-1:0] eligible_empty[0:LANES-1];
  reg [SLOTS-1:0] eligible_valid[0:LANES-1];
  reg [SLOTS-1:0] older_count_zero[0:LANES-1];
  reg [SLOTS-1:0] older_count_one[0:LANES-1];
  reg [SLOTS-1:0] older;
  reg [LANES-1:0] have_empty;
  reg [LANES-1:0] have_oldest;
  reg have_second;
  reg [SLOT_W-1:0] empty_pick[0:LANES-1];
  reg [SLOT_W-1:0] oldest[0:LANES-1];
  reg [SLOT_W-1:0] second;
  reg [LANES-1:0] victim_found;
  reg [SLOT_W-1:0] victim[0:LANES-1];
  reg [MSHRS-1:0] mshr_free;
  reg mshr_found;
  reg mshr_two;
  reg [MSHR_W-1:0] mshr_low;
  reg [MSHR_W-1:0] mshr_high;
  reg [LANES-1:0] mshr_ok;
  reg [MSHR_W-1:0] a_mshr[0:LANES-1];
  reg [LANES-1:0] a_accept;
  reg [LANES-1:0] a_alloc;
  reg [SLOT_W-1:0] a_target[0:LANES-1];

  always @* begin : p_need
    integer i;
    integer k;
    integer s;

    need[0] = s_rec_valid[0] && !a_hit[0];
    need[1] = s_rec_valid[1] && !a_hit[1] && !a_pair;
    a_busy  = a_cam[0] | a_cam[1];
    for (i = 0; i < LANES; i = i + 1) begin
      alloc_set[i] = a_hash[i][SET_W-1:0];
    end
    same_set = (alloc_set[0] == alloc_set[1]);

    // Lane 1 counts lane 0's miss in a shared set and its write-back whether
    // or not lane 0 allocates, which keeps the two victim searches parallel.
    for (i = 0; i < LANES; i = i + 1) begin
      set_count[i] = {(SLOT_W + 1) {1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        in_set[i][s] = (slot_state_reg[s] != SLOT_EMPTY) && !u_victim_hot[s] &&
            (slot_hash_reg[s][SET_W-1:0] == alloc_set[i]);
        set_count[i] = set_count[i] + {{SLOT_W{1'b0}}, in_set[i][s]};
      end
      for (k = 0; k < LANES; k = k + 1) begin
        if (u_alloc[k] && (u_hash_reg[k*HASH_W+:SET_W] == alloc_set[i])) begin
          set_count[i] = set_count[i] + 1'b1;
        end
      end
    end
    if (need[0] && same_set) begin
      set_count[1] = set_count[1] + 1'b1;
    end
    wb_room[0] = u_wb_used < WBQ_SIZE;
    wb_room[1] = (u_wb_used + {{(WBQ_USED_W - 1) {1'b0}}, need[0]}) < WBQ_SIZE;

    // with four slots in the set, only one of them can give up its way
    for (i = 0; i < LANES; i = i + 1) begin
      set_full[i] = (set_count[i] >= SET_LIMIT);
      for (s = 0; s < SLOTS; s = s + 1) begin
        eligible[i][s] = !u_touch_hot[s] && !a_busy[s] &&
            (((slot_state_reg[s] == SLOT_EMPTY) && !set_full[i]) ||
             ((slot_state_reg[s] == SLOT_VALID) && wb_room[i] && (!set_full[i] || in_set[i][s])));
        eligible_empty[i][s] = eligible[i][s] && (slot_state_reg[s] == SLOT_EMPTY);
        eligible_valid[i][s] = eligible[i][s] && (slot_state_reg[s] == SLOT_VALID);
      end
    end

    // rank of each eligible valid slot by recency, zero for the oldest
    for (i = 0; i < LANES; i = i + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        older = slot_newer_reg[s] & eligible_valid[i];
        older_count_zero[i][s] = eligible_valid[i][s] && (older == {SLOTS{1'b0}});
        older_count_one[i][s] = eligible_valid[i][s] && (older != {SLOTS{1'b0}}) &&
            ((older & (older - 1'b1)) == {SLOTS{1'b0}});
      end
    end

    // lane 0 takes the lowest empty slot, lane 1 the highest
    for (i = 0; i < LANES; i = i + 1) begin
      have_empty[i] = |eligible_empty[i];
      have_oldest[i] = |older_count_zero[i];
      empty_pick[i] = {SLOT_W{1'b0}};
      oldest[i] = {SLOT_W{1'b0}};
      for (s = SLOTS - 1; s >= 0; s = s - 1) begin
        if (older_count_zero[i][s]) begin
          oldest[i] = s[SLOT_W-1:0];
        end
      end
    end
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (eligible_empty[0][s]) begin
        empty_pick[0] = s[SLOT_W-1:0];
      end
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (eligible_empty[1][s]) begin
        empty_pick[1] = s[SLOT_W-1:0];
      end
    end
    have_second = |older_count_one[1];
    second = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (older_count_one[1][s]) begin
        second = s[SLOT_W-1:0];
      end
    end

    // an entry installing now is free for an allocation made next cycle
    mshr_free = ~mshr_busy_reg;
    if (inst_valid) begin
      mshr_free[inst_mshr] = 1'b1;
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if (u_alloc[i]) begin
        mshr_free[u_mshr[i]] = 1'b0;
      end
    end
    mshr_found = |mshr_free;
    mshr_low   = {MSHR_W{1'b0}};
    mshr_high  = {MSHR_W{1'b0}};
    for (k = MSHRS - 1; k >= 0; k = k - 1) begin
      if (mshr_free[k]) begin
        mshr_low = k[MSHR_W-1:0];
      end
    end
    for (k = 0; k < MSHRS; k = k + 1) begin
      if (mshr_free[k]) begin
        mshr_high = k[MSHR_W-1:0];
      end
    end
    mshr_two = mshr_found && (mshr_low != mshr_high);

    // lane 0
    victim_found[0] = have_empty[0] || have_oldest[0];
    victim[0] = have_empty[0] ? empty_pick[0] : oldest[0];
    mshr_ok[0] = mshr_found;
    a_mshr[0] = mshr_low;
    a_alloc[0] = need[0] && victim_found[0] && mshr_ok[0];

    // lane 1 steps past the slot and miss entry lane 0 takes
    victim_found[1] = 1'b1;
    if (have_empty[1] && !(a_alloc[0] && (empty_pick[1] == victim[0]))) begin
      victim[1] = empty_pick[1];
    end else if (have_oldest[1] && !(a_alloc[0] && (oldest[1] == victim[0]))) begin
      victim[1] = oldest[1];
    end else begin
      victim[1] = second;
      victim_found[1] = have_second && have_oldest[1] && a_alloc[0] && (oldest[1] == victim[0]);
    end
    mshr_ok[1]  = a_alloc[0] ? mshr_two : mshr_found;
    a_mshr[1]   = a_alloc[0] ? mshr_high : mshr_low;
    a_alloc[1]  = need[1] && victim_found[1] && mshr_ok[1];

    a_accept[0] = s_rec_valid[0] && (a_hit[0] || a_alloc[0]);
    a_accept[1] = s_rec_valid[1] && (a_pair ? a_accept[0] : (a_hit[1] || a_alloc[1]));
    a_target[0] = a_alloc[0] ? victim[0] : a_slot[0];
    a_target[1] = a_pair ? a_target[0] : (a_alloc[1] ? victim[1] : a_slot[1]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      u_valid_reg  <= {LANES{1'b0}};
      u_accept_reg <= {LANES{1'b0}};
      u_alloc_reg  <= {LANES{1'b0}};
      u_pair_reg   <= 1'b0;
    end else begin
      u_valid_reg  <= s_rec_valid;
      u_accept_reg <= a_accept;
      u_alloc_reg  <= a_alloc;
      u_pair_reg   <= a_pair;
    end
  end

  always @(posedge clk) begin : p_u_slot_2
    integer i;

    for (i = 0; i < LANES; i = i + 1) begin
      u_slot_reg[i*SLOT_W+:SLOT_W] <= a_target[i];
      u_diff_reg[i*DIFF_W+:DIFF_W] <= a_diff[i];
    end
    u_mshr_reg <= {a_mshr[1], a_mshr[0]};
    u_hash_reg <= s_rec_hash;
    u_va_reg   <= s_rec_va;
    u_gen_reg  <= s_rec_gen;
  end

  // update
  reg [LANES-1:0] u_follow;
  reg [LANES-1:0] u_plain;
  reg [LANES-1:0] u_hit;
  reg [LANES-1:0] u_join;
  reg [LANES-1:0] u_append;
  reg [SLOT_W-1:0] u_slot[0:LANES-1];
  reg [DIFF_W-1:0] u_diff[0:LANES-1];
  reg [STRIDE_W-1:0] base_stride[0:LANES-1];
  reg [Q_W-1:0] base_q[0:LANES-1];
  reg [LANES-1:0] match;
  reg [LANES-1:0] conf;
  reg [STRIDE_W-1:0] new_stride[0:LANES-1];
  reg [Q_W-1:0] new_q[0:LANES-1];
  reg chained;
  reg replaced0;

  always @* begin : p_u_slot
    integer i;

    for (i = 0; i < LANES; i = i + 1) begin
      u_slot[i] = u_slot_reg[i*SLOT_W+:SLOT_W];
      u_diff[i] = u_diff_reg[i*DIFF_W+:DIFF_W];
      u_follow[i] = (i == 1) && u_pair_reg && u_alloc_reg[0];
      u_plain[i] = u_act[i] && !u_alloc_reg[i] && !u_follow[i];
      u_hit[i] = u_plain[i] && (slot_state_reg[u_slot[i]] == SLOT_VALID);
      u_join[i] = u_plain[i] && (slot_state_reg[u_slot[i]] == SLOT_FILL) && inst_valid &&
          (inst_slot == u_slot[i]);
      u_append[i] = u_plain[i] && (slot_state_reg[u_slot[i]] == SLOT_FILL) && !u_join[i];
      base_stride[i] = slot_stride_reg[u_slot[i]];
      base_q[i] = slot_q_reg[u_slot[i]];
    end

    // lane 0
    match[0] = u_diff[0][STRIDE_W] && (u_diff[0][STRIDE_W-1:0] == base_stride[0]);
    replaced0 = !match[0] && (base_q[0] != Q_MAX);
    new_stride[0] = replaced0 ? u_diff[0][STRIDE_W-1:0] : base_stride[0];
    new_q[0] = match[0] ? ((base_q[0] == Q_MAX) ? Q_MAX : base_q[0] + 1'b1) :
        ((base_q[0] == {Q_W{1'b0}}) ? {Q_W{1'b0}} : base_q[0] - 1'b1);
    conf[0] = (base_q[0] >= Q_CONF) && match[0] && (base_stride[0] != {STRIDE_W{1'b0}});

    // lane 1 applies after lane 0 when both name one entry
    chained = u_pair_reg && u_hit[0];
    if (chained) begin
      base_stride[1] = new_stride[0];
      base_q[1] = new_q[0];
      match[1] = u_diff[1][STRIDE_W] && (replaced0 ?
          (u_diff[1][STRIDE_W-1:0] == u_diff[0][STRIDE_W-1:0]) :
          (u_diff[1][STRIDE_W-1:0] == base_stride[0]));
    end else begin
      match[1] = u_diff[1][STRIDE_W] && (u_diff[1][STRIDE_W-1:0] == base_stride[1]);
    end
    new_stride[1] = (!match[1] && (base_q[1] != Q_MAX)) ? u_diff[1][STRIDE_W-1:0] : base_stride[1];
    new_q[1] = match[1] ? ((base_q[1] == Q_MAX) ? Q_MAX : base_q[1] + 1'b1) :
        ((base_q[1] == {Q_W{1'b0}}) ? {Q_W{1'b0}} : base_q[1] - 1'b1);
    conf[1] = (base_q[1] >= Q_CONF) && match[1] && (base_stride[1] != {STRIDE_W{1'b0}});
  end

  // install, records applied in order
  reg [CHAIN-1:0] chain_en;
  reg [DIFF_W-1:0] chain_diff[0:CHAIN-1];
  reg [STRIDE_W-1:0] source[0:CHAIN];
  reg [CHAIN:0] chain_src;
  reg [CHAIN:0] eq_row;
  reg chain_match;
  reg [Q_W-1:0] chain_q;
  reg [STRIDE_W-1:0] chain_stride;
  reg [MSHR_W-1:0] inst_m;

  always @* begin : p_inst_m
    integer i;
    integer p;
    integer j;

    inst_m = inst_mshr;
    chain_en[0] = inst_found;
    chain_diff[0] = inst_diff;
    for (p = 1; p < LIST_DEPTH; p = p + 1) begin
      chain_en[p]   = (p < mshr_count_reg[inst_m]);
      chain_diff[p] = mshr_list_reg[inst_m*LIST_STORE+p-1];
    end
    for (i = 0; i < LANES; i = i + 1) begin
      chain_en[LIST_DEPTH+i]   = u_join[i];
      chain_diff[LIST_DEPTH+i] = u_diff[i];
    end

    // the current stride is tracked as a one-hot pick of its source so that
    // every compare runs in parallel and only the pick ripples
    source[0] = inst_found ? inst_stride : {STRIDE_W{1'b0}};
    for (p = 0; p < CHAIN; p = p + 1) begin
      source[p+1] = chain_diff[p][STRIDE_W-1:0];
    end
    chain_src = {{CHAIN{1'b0}}, 1'b1};
    chain_match = 1'b0;
    chain_q = inst_found ? inst_q : {Q_W{1'b0}};
    for (p = 0; p < CHAIN; p = p + 1) begin
      for (j = 0; j <= CHAIN; j = j + 1) begin
        eq_row[j] = (j <= p) && chain_diff[p][STRIDE_W] &&
            (chain_diff[p][STRIDE_W-1:0] == source[j]);
      end
      if (chain_en[p]) begin
        chain_match = |(chain_src & eq_row);
        if (chain_match) begin
          chain_q = (chain_q == Q_MAX) ? Q_MAX : chain_q + 1'b1;
        end else begin
          if (chain_q != Q_MAX) begin
            chain_src = {{CHAIN{1'b0}}, 1'b1} << (p + 1);
          end
          chain_q = (chain_q == {Q_W{1'b0}}) ? {Q_W{1'b0}} : chain_q - 1'b1;
        end
      end
    end
    chain_stride = {STRIDE_W{1'b0}};
    for (j = 0; j <= CHAIN; j = j + 1) begin
      if (chain_src[j]) begin
        chain_stride = chain_stride | source[j];
      end
    end
  end

  // slot and miss entry next state
  reg [MSHR_W-1:0] append_mshr[0:LANES-1];
  reg [COUNT_W-1:0] append_pos[0:LANES-1];
  reg [LIST_INDEX_W-1:0] list_index[0:LANES-1];

  always @* begin : p_slot_state_2
    integer i;
    integer k;
    integer s;

    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_state_next[s]  = slot_state_reg[s];
      slot_hash_next[s]   = slot_hash_reg[s];
      slot_way_next[s]    = slot_way_reg[s];
      slot_last_next[s]   = slot_last_reg[s];
      slot_stride_next[s] = slot_stride_reg[s];
      slot_q_next[s]      = slot_q_reg[s];
      slot_mshr_next[s]   = slot_mshr_reg[s];
      slot_newer_next[s]  = slot_newer_reg[s];
    end
    slot_way_known_next = slot_way_known_reg;
    slot_ra_next = slot_ra_reg;
    mshr_busy_next = mshr_busy_reg;
    for (k = 0; k < MSHRS; k = k + 1) begin
      mshr_count_next[k] = mshr_count_reg[k];
    end
    for (k = 0; k < MSHRS * LIST_STORE; k = k + 1) begin
      mshr_list_next[k] = mshr_list_reg[k];
    end

    // run-ahead flags
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (k = 0; k < LANES; k = k + 1) begin
        if (ra_valid_reg[k] && (slot_state_reg[s] != SLOT_EMPTY) &&
            (slot_hash_reg[s] == ra_hash_reg[k*HASH_W+:HASH_W])) begin
          slot_ra_next[s] = ra_on_reg[k];
        end
      end
    end

    // way found or allocated in the ram
    if (way_valid) begin
      slot_way_next[way_slot] = way_given;
      slot_way_known_next[way_slot] = 1'b1;
    end

    // install
    if (inst_valid) begin
      slot_state_next[inst_slot] = SLOT_VALID;
      slot_stride_next[inst_slot] = chain_stride;
      slot_q_next[inst_slot] = chain_q;
      mshr_busy_next[inst_m] = 1'b0;
      mshr_count_next[inst_m] = {COUNT_W{1'b0}};
    end

    // hits, appends and joins, lane order
    for (i = 0; i < LANES; i = i + 1) begin
      append_mshr[i] = slot_mshr_reg[u_slot[i]];
      append_pos[i]  = mshr_count_reg[append_mshr[i]];
      if ((i == 1) && u_append[0] && (append_mshr[0] == append_mshr[1])) begin
        append_pos[i] = append_pos[i] + 1'b1;
      end
      list_index[i] = append_mshr[i] * LIST_STORE[LIST_INDEX_W-1:0] +
          {{(LIST_INDEX_W - COUNT_W) {1'b0}}, append_pos[i]} - 1'b1;
      if (u_hit[i]) begin
        slot_stride_next[u_slot[i]] = new_stride[i];
        slot_q_next[u_slot[i]] = new_q[i];
      end
      if (u_append[i]) begin
        mshr_list_next[list_index[i]]   = u_diff[i];
        mshr_count_next[append_mshr[i]] = append_pos[i] + 1'b1;
      end
      if (u_hit[i] || u_append[i] || u_join[i]) begin
        slot_last_next[u_slot[i]] = u_va_reg[i*VA_W+:LAST_W];
      end
    end

    // allocations
    for (i = 0; i < LANES; i = i + 1) begin
      if (u_alloc[i]) begin
        slot_state_next[u_victim[i]] = SLOT_FILL;
        slot_hash_next[u_victim[i]] = u_hash_reg[i*HASH_W+:HASH_W];
        slot_way_known_next[u_victim[i]] = 1'b0;
        slot_ra_next[u_victim[i]] = 1'b0;
        slot_mshr_next[u_victim[i]] = u_mshr[i];
        mshr_busy_next[u_mshr[i]] = 1'b1;
        if ((i == 0) && u_follow[1]) begin
          slot_last_next[u_victim[i]] = u_va_reg[VA_W+:LAST_W];
          mshr_list_next[u_mshr[i]*LIST_STORE] = u_diff[1];
          mshr_count_next[u_mshr[i]] = COUNT_PAIR;
        end else begin
          slot_last_next[u_victim[i]] = u_va_reg[i*VA_W+:LAST_W];
          mshr_count_next[u_mshr[i]]  = COUNT_ONE;
        end
      end
    end

    // recency
    for (i = 0; i < LANES; i = i + 1) begin
      if (u_act[i]) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
          slot_newer_next[s][u_slot[i]] = 1'b0;
        end
        slot_newer_next[u_slot[i]] = ~({{(SLOTS - 1) {1'b0}}, 1'b1} << u_slot[i]);
      end
    end
  end

  always @(posedge clk) begin : p_slot_state
    integer k;
    integer s;

    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_state_reg[s] <= SLOT_EMPTY;
        slot_newer_reg[s] <= {SLOTS{1'b0}};
      end
      slot_way_known_reg <= {SLOTS{1'b0}};
      slot_ra_reg <= {SLOTS{1'b0}};
      mshr_busy_reg <= {MSHRS{1'b0}};
      for (k = 0; k < MSHRS; k = k + 1) begin
        mshr_count_reg[k] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_state_reg[s] <= slot_state_next[s];
        slot_newer_reg[s] <= slot_newer_next[s];
      end
      slot_way_known_reg <= slot_way_known_next;
      slot_ra_reg <= slot_ra_next;
      mshr_busy_reg <= mshr_busy_next;
      for (k = 0; k < MSHRS; k = k + 1) begin
        mshr_count_reg[k] <= mshr_count_next[k];
      end
    end
  end

  always @(posedge clk) begin : p_slot_hash
    integer k;
    integer s;

    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_hash_reg[s]   <= slot_hash_next[s];
      slot_way_reg[s]    <= slot_way_next[s];
      slot_last_reg[s]   <= slot_last_next[s];
      slot_stride_reg[s] <= slot_stride_next[s];
      slot_q_reg[s]      <= slot_q_next[s];
      slot_mshr_reg[s]   <= slot_mshr_next[s];
    end
    for (k = 0; k < MSHRS * LIST_STORE; k = k + 1) begin
      mshr_list_reg[k] <= mshr_list_next[k];
    end
  end

  // fill and write-back
  reg [SLOTS-1:0] slot_held;
  reg [SLOTS*SET_W-1:0] slot_set_flat;
  reg [SLOTS*WAY_W-1:0] slot_way_flat;
  reg [LANES*SLOT_W-1:0] fill_slot;
  reg [LANES*SET_W-1:0] fill_set;
  reg [LANES*TAG_W-1:0] fill_tag;
  reg [LANES*LAST_W-1:0] fill_va;
  reg [LANES*SET_W-1:0] wb_set;
  reg [LANES*WAY_W-1:0] wb_way;
  reg [LANES*ENTRY_W-1:0] wb_entry;

  always @* begin : p_slot_held
    integer i;
    integer s;

    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_held[s] = (slot_state_reg[s] == SLOT_VALID) ||
          ((slot_state_reg[s] == SLOT_FILL) && slot_way_known_reg[s]);
      slot_set_flat[s*SET_W+:SET_W] = slot_hash_reg[s][SET_W-1:0];
      slot_way_flat[s*WAY_W+:WAY_W] = slot_way_reg[s];
    end
    for (i = 0; i < LANES; i = i + 1) begin
      fill_slot[i*SLOT_W+:SLOT_W] = u_victim[i];
      fill_set[i*SET_W+:SET_W] = u_hash_reg[i*HASH_W+:SET_W];
      fill_tag[i*TAG_W+:TAG_W] = u_hash_reg[i*HASH_W+SET_W+:TAG_W];
      fill_va[i*LAST_W+:LAST_W] = u_va_reg[i*VA_W+:LAST_W];
      wb_set[i*SET_W+:SET_W] = slot_hash_reg[u_victim[i]][SET_W-1:0];
      wb_way[i*WAY_W+:WAY_W] = slot_way_reg[u_victim[i]];
      wb_entry[i*ENTRY_W+:ENTRY_W] = {
        slot_hash_reg[u_victim[i]][HASH_W-1:SET_W],
        slot_last_reg[u_victim[i]],
        slot_stride_reg[u_victim[i]],
        slot_q_reg[u_victim[i]]
      };
    end
  end

  mpf_stride_fill #(
      .SLOTS      (SLOTS),
      .SLOT_W     (SLOT_W),
      .MSHR_W     (MSHR_W),
      .WBQ_DEPTH  (WBQ_DEPTH),
      .WBQ_PTR_W  (WBQ_PTR_W),
      .WBQ_COUNT_W(WBQ_COUNT_W),
      .FQ_DEPTH   (FQ_DEPTH),
      .FQ_PTR_W   (FQ_PTR_W),
      .FQ_COUNT_W (FQ_COUNT_W),
      .ENTRY_W    (ENTRY_W)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .s_fill_valid(u_alloc),
      .s_fill_mshr(u_mshr_reg),
      .s_fill_slot(fill_slot),
      .s_fill_set(fill_set),
      .s_fill_tag(fill_tag),
      .s_fill_va(fill_va),
      .s_wb_valid(u_wb_push),
      .s_wb_set(wb_set),
      .s_wb_way(wb_way),
      .s_wb_entry(wb_entry),
      .m_wb_count(wb_count),
      .s_slot_held(slot_held),
      .s_slot_set(slot_set_flat),
      .s_slot_way(slot_way_flat),
      .m_way_valid(way_valid),
      .m_way_slot(way_slot),
      .m_way(way_given),
      .m_inst_valid(inst_valid),
      .m_inst_mshr(inst_mshr),
      .m_inst_slot(inst_slot),
      .m_inst_found(inst_found),
      .m_inst_stride(inst_stride),
      .m_inst_q(inst_q),
      .m_inst_diff(inst_diff)
  );

  // verdicts and drops
  reg [LANES*STRIDE_W-1:0] verdict_stride;
  reg [1:0] drop_count;

  always @* begin : p_drop_count
    integer i;

    drop_count = 2'd0;
    for (i = 0; i < LANES; i = i + 1) begin
      verdict_stride[i*STRIDE_W+:STRIDE_W] = u_hit[i] ? base_stride[i] : {STRIDE_W{1'b0}};
      if (u_valid_reg[i] && !u_accept_reg[i]) begin
        drop_count = drop_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_reg <= {LANES{1'b0}};
      verdict_conf_reg <= {LANES{1'b0}};
      drop_count_reg <= 2'd0;
      ra_valid_reg <= {LANES{1'b0}};
    end else begin
      verdict_valid_reg <= u_valid_reg;
      verdict_conf_reg <= u_hit & conf;
      drop_count_reg <= drop_count;
      ra_valid_reg <= s_ra_valid;
    end
  end

  always @(posedge clk) begin
    verdict_stride_reg <= verdict_stride;
    ra_on_reg <= s_ra_on;
    ra_hash_reg <= s_ra_hash;
  end

  assign m_verdict_valid  = verdict_valid_reg;
  assign m_verdict_conf   = verdict_conf_reg;
  assign m_verdict_stride = verdict_stride_reg;

  // candidates
  reg [LANES-1:0] cand_valid;
  reg [LANES*STRIDE_W-1:0] cand_stride;
  reg [LANES*SLOT_W-1:0] cand_slot;
  reg [LANES*WAY_W-1:0] cand_way;
  wire [1:0] cand_drop_count;

  always @* begin : p_cand_valid
    integer i;

    for (i = 0; i < LANES; i = i + 1) begin
      cand_valid[i] = u_hit[i] && conf[i] && !slot_ra_reg[u_slot[i]];
      cand_stride[i*STRIDE_W+:STRIDE_W] = base_stride[i];
      cand_slot[i*SLOT_W+:SLOT_W] = u_slot[i];
      cand_way[i*WAY_W+:WAY_W] = slot_way_reg[u_slot[i]];
    end
  end

  mpf_stride_cand #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_cand (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl_d      (ctrl_d),
      .s_valid     (cand_valid),
      .s_va        (u_va_reg),
      .s_stride    (cand_stride),
      .s_slot      (cand_slot),
      .s_hash      (u_hash_reg),
      .s_way       (cand_way),
      .s_gen       (u_gen_reg),
      .m_cand_valid(m_cand_valid),
      .m_cand_va   (m_cand_va),
      .m_cand_va_ok(m_cand_va_ok),
      .m_cand_pf_id(m_cand_pf_id),
      .m_cand_gen  (m_cand_gen),
      .m_drop_count(cand_drop_count)
  );

  // event counts
  reg [`MPF_NUM_CNT*CNT_W-1:0] cnt_inc;

  always @* begin
    cnt_inc = {(`MPF_NUM_CNT * CNT_W) {1'b0}};
    cnt_inc[`MPF_CNT_DROP_STRIDE_QUEUE*CNT_W+:CNT_W] = {1'b0, drop_count_reg};
    cnt_inc[`MPF_CNT_DROP_QUEUE_STRIDE*CNT_W+:CNT_W] = {1'b0, cand_drop_count};
  end

  assign m_cnt_inc = cnt_inc;

endmodule
