`include "mpf_defs.vh"

module mpf_link_bank #(
    parameter integer BANK  = 0,
    parameter integer SEQ_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                  ctrl_direct_en,
    input wire                  ctrl_runahead_en,
    input wire                  ctrl_hop_en,
    input wire [  `MPF_K_W-1:0] ctrl_k_limit,
    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // op entering the table read
    input wire                     s1_valid,
    input wire                     s1_bypass,
    input wire [  `MPF_HASH_W-1:0] s1_hash,
    input wire [    `MPF_VA_W-1:0] s1_va,
    input wire [    `MPF_XLEN-1:0] s1_value,
    input wire [`MPF_FUNCT3_W-1:0] s1_funct3,
    input wire [ `MPF_STAMP_W-1:0] s1_stamp,
    input wire [   `MPF_GEN_W-1:0] s1_gen,
    input wire [        SEQ_W-1:0] s1_seq,
    input wire                     s1_lane,
    input wire                     s1_self_valid,
    input wire [ `MPF_STAMP_W-1:0] s1_self_stamp,
    input wire                     s1_verdict_valid,
    input wire                     s1_verdict_conf,
    input wire [`MPF_STRIDE_W-1:0] s1_verdict_stride,

    // late answers for a bypassed op
    input wire                                    s2_keep,
    input wire                                    s2_bypass_self_valid,
    input wire [                `MPF_STAMP_W-1:0] s2_bypass_self_stamp,
    input wire [              `MPF_REC_LANES-1:0] s_verdict_valid,
    input wire [              `MPF_REC_LANES-1:0] s_verdict_conf,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_W-1:0] s_verdict_stride,

    // observation buffer
    output wire                                    ob_op_valid,
    output wire                                    ob_op_current,
    output wire [                 `MPF_HASH_W-1:0] ob_op_hash,
    output wire [                       SEQ_W-1:0] ob_op_seq,
    output wire                                    ob_op_lane,
    output wire                                    ob_op_group,
    input  wire [               `MPF_OB_ENTRIES:0] ob_cand,
    input  wire [             `MPF_LINK_SLOTS-1:0] ob_sel_valid,
    input  wire [`MPF_LINK_SLOTS*`MPF_STAMP_W-1:0] ob_sel_stamp,
    input  wire [ `MPF_LINK_SLOTS*`MPF_HASH_W-1:0] ob_sel_cons_hash,
    input  wire [   `MPF_LINK_SLOTS*`MPF_VA_W-1:0] ob_sel_va,
    output wire [               `MPF_OB_ENTRIES:0] ob_remove,

    output wire [`MPF_LINK_BANK_ENTRIES-1:0] entry_valid,

    // chain tracker
    input wire [                `MPF_CHASE_ENTRIES-1:0] s_hop_valid,
    input wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0] s_hop_index,
    input wire                                          s_cevt_valid,
    input wire [                   `MPF_LINK_IDX_W-1:0] s_cevt_index,
    input wire [                       `MPF_CEVT_W-1:0] s_cevt_kind,

    // bank lane outputs
    output wire                    m_cand_valid,
    output wire [   `MPF_VA_W-1:0] m_cand_va,
    output wire                    m_cand_va_ok,
    output wire                    m_cand_canon,
    output wire                    m_cand_null,
    output wire [`MPF_PF_ID_W-1:0] m_cand_pf_id,
    output wire [  `MPF_GEN_W-1:0] m_cand_gen,

    output wire                                    m_alloc_valid,
    output wire [           `MPF_ALLOC_KIND_W-1:0] m_alloc_kind,
    output wire [             `MPF_LINK_IDX_W-1:0] m_alloc_index,
    output wire [                  `MPF_GEN_W-1:0] m_alloc_gen,
    output wire [                   `MPF_VA_W-1:0] m_alloc_va,
    output wire                                    m_alloc_va_ok,
    output wire [               `MPF_FUNCT3_W-1:0] m_alloc_funct3,
    output wire [             `MPF_LINK_SLOTS-1:0] m_alloc_slot_valid,
    output wire [             `MPF_LINK_SLOTS-1:0] m_alloc_slot_self,
    output wire [`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] m_alloc_slot_alpha,
    output wire [ `MPF_LINK_SLOTS*`MPF_BETA_W-1:0] m_alloc_slot_beta,

    output wire                       m_probe_valid,
    output wire [`MPF_LINK_IDX_W-1:0] m_probe_index,
    output wire [ `MPF_VA_LINE_W-1:0] m_probe_line,
    output wire [`MPF_LINE_OFF_W-1:0] m_probe_offset,
    output wire [     `MPF_GEN_W-1:0] m_probe_gen,

    output wire                   m_ra_valid,
    output wire [`MPF_HASH_W-1:0] m_ra_hash,
    output wire                   m_ra_on,

    output wire                       m_flip_valid,
    output wire [`MPF_CSEL_IDX_W-1:0] m_flip_index,

    // event counts
    output wire [4:0] cnt_purge,
    output wire [2:0] cnt_recognized,
    output wire       cnt_allocated,
    output wire [2:0] cnt_direct_drop,
    output wire [2:0] cnt_flip_drop,
    output wire [3:0] cnt_stale
);

  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer A = `MPF_ALPHAS;
  localparam integer N = `MPF_OB_ENTRIES;
  localparam integer HW = `MPF_HASH_W;
  localparam integer TW = `MPF_STAMP_W;
  localparam integer VW = `MPF_VA_W;
  localparam integer XW = `MPF_XLEN;
  localparam integer BW = `MPF_BETA_W;
  localparam integer KW = `MPF_K_W;
  localparam integer IW = `MPF_LINK_BANK_IDX_W;
  localparam integer GW = `MPF_GEN_W;
  localparam integer SUM_W = `MPF_XLEN + 4;

  // entry fields
  localparam integer SLOT_W = 1 + HW + A * (BW + `MPF_Q_W);
  localparam integer E_TAG = 0;
  localparam integer E_VALUE = E_TAG + `MPF_LINK_TAG_W;
  localparam integer E_STAMP = E_VALUE + XW;
  localparam integer E_K = E_STAMP + TW;
  localparam integer E_HYST = E_K + KW;
  localparam integer E_SLOTS = E_HYST + 1;
  localparam integer ENTRY_W = E_SLOTS + S * SLOT_W;

  localparam [BW-1:0] UNUSABLE = {1'b1, {(BW - 1) {1'b0}}};
  localparam integer CBUF_DEPTH = 4;
  localparam integer FLIP_DEPTH = 8;


  // table
  wire [ENTRY_W-1:0] ram_rdata;
  reg  [ENTRY_W-1:0] write_entry;
  wire               write_en;
  reg  [     IW-1:0] write_index;

  mpf_ram_1r1w #(
      .DEPTH (`MPF_LINK_BANK_ENTRIES),
      .WIDTH (ENTRY_W),
      .ADDR_W(IW)
  ) u_table (
      .clk  (clk),
      .ren  (s1_valid),
      .raddr(s1_hash[IW:1]),
      .rdata(ram_rdata),
      .wen  (write_en),
      .waddr(write_index),
      .wdata(write_entry)
  );

  reg [`MPF_LINK_BANK_ENTRIES-1:0] valid_reg;
  reg [`MPF_LINK_BANK_ENTRIES-1:0] pending_reg;
  reg [`MPF_LINK_BANK_ENTRIES-1:0] proven_reg;

  // second stage registers
  reg s2_valid_reg;
  reg s2_current_reg;
  reg s2_bypass_reg;
  reg [HW-1:0] s2_hash_reg;
  reg [VW-1:0] s2_va_reg;
  reg [XW-1:0] s2_value_reg;
  reg [`MPF_FUNCT3_W-1:0] s2_funct3_reg;
  reg [TW-1:0] s2_stamp_reg;
  reg [GW-1:0] s2_gen_reg;
  reg [SEQ_W-1:0] s2_seq_reg;
  reg s2_lane_reg;
  reg s2_self_valid_reg;
  reg [TW-1:0] s2_self_stamp_reg;
  reg s2_verdict_valid_reg;
  reg s2_verdict_conf_reg;
  reg [`MPF_STRIDE_W-1:0] s2_verdict_stride_reg;

  // third stage registers
  reg s3_op_reg;
  reg [HW-1:0] s3_hash_reg;
  reg [VW-1:0] s3_va_reg;
  reg [XW-1:0] s3_value_reg;
  reg [`MPF_FUNCT3_W-1:0] s3_funct3_reg;
  reg [TW-1:0] s3_stamp_reg;
  reg [GW-1:0] s3_gen_reg;
  reg s3_lane_reg;
  reg s3_verdict_live_reg;
  reg s3_verdict_valid_reg;
  reg s3_verdict_conf_reg;
  reg [`MPF_STRIDE_W-1:0] s3_verdict_stride_reg;
  reg s3_hit_reg;
  reg s3_has_obs_reg;
  reg s3_forward_reg;
  reg [ENTRY_W-1:0] s3_entry_reg;
  reg s3_valid_in_reg;
  reg [KW-1:0] s3_k_reg;
  reg s3_hop_active_reg;
  reg [4:0] s3_purge_reg;
  reg [S-1:0] s3_obs_valid_reg;
  reg [S*HW-1:0] s3_obs_hash_reg;
  reg [S*A*BW-1:0] s3_obs_beta_reg;
  reg [S*A-1:0] s3_obs_fits_reg;

  // write-back register, the op that left the third stage last cycle
  reg wb_valid_reg;
  reg [IW-1:0] wb_index_reg;
  reg [ENTRY_W-1:0] wb_entry_reg;
  reg wb_entry_valid_reg;

  wire [IW-1:0] s2_index = s2_hash_reg[IW:1];
  wire [IW-1:0] s3_index = s3_hash_reg[IW:1];
  wire [`MPF_LINK_TAG_W-1:0] s2_tag = s2_hash_reg[HW-1:IW+1];
  wire [`MPF_LINK_TAG_W-1:0] s3_tag = s3_hash_reg[HW-1:IW+1];

  // third stage entry, forwarded from the op ahead
  wire [ENTRY_W-1:0] s3_entry = s3_forward_reg ? wb_entry_reg : s3_entry_reg;
  wire s3_valid_in = s3_forward_reg ? wb_entry_valid_reg : s3_valid_in_reg;
  wire s3_hyst = s3_entry[E_HYST];
  wire s3_alloc = s3_op_reg && !s3_hit_reg && s3_has_obs_reg && !(s3_valid_in && s3_hyst);
  wire s3_protect = s3_op_reg && !s3_hit_reg && s3_has_obs_reg && s3_valid_in && s3_hyst;
  wire s3_renew = s3_hit_reg || s3_alloc;

  // second stage: entry header through forwarding
  wire s2_op = s2_valid_reg && (!s2_bypass_reg || s2_keep);
  wire from_s3 = s3_op_reg && s3_index == s2_index;
  wire from_wb = wb_valid_reg && wb_index_reg == s2_index;
  reg [ENTRY_W-1:0] s2_entry;
  reg s2_valid_in;
  reg [`MPF_LINK_TAG_W-1:0] s2_tag_in;
  reg [TW-1:0] s2_last_stamp;
  reg [XW-1:0] s2_last_value;
  reg [KW-1:0] s2_k_in;

  always @(*) begin
    s2_entry = from_wb ? wb_entry_reg : ram_rdata;
    s2_valid_in = from_wb ? wb_entry_valid_reg : valid_reg[s2_index];
    s2_tag_in = s2_entry[E_TAG+:`MPF_LINK_TAG_W];
    s2_last_stamp = s2_entry[E_STAMP+:TW];
    s2_last_value = s2_entry[E_VALUE+:XW];
    s2_k_in = s2_entry[E_K+:KW];
    if (from_s3) begin
      s2_valid_in = s3_valid_in || s3_alloc;
      s2_tag_in = s3_renew ? s3_tag : s3_entry[E_TAG+:`MPF_LINK_TAG_W];
      s2_last_stamp = s3_renew ? s3_stamp_reg : s3_entry[E_STAMP+:TW];
      s2_last_value = s3_renew ? s3_value_reg : s3_entry[E_VALUE+:XW];
      s2_k_in = s3_alloc ? {{(KW - 1) {1'b0}}, 1'b1} : s3_hit_reg ? s3_k_reg : s3_entry[E_K+:KW];
    end
  end

  wire s2_hit = s2_valid_in && s2_tag_in == s2_tag;

  // observation candidates, own observation first
  wire s2_self_valid = s2_bypass_reg ? s2_bypass_self_valid : s2_self_valid_reg;
  wire [TW-1:0] s2_self_stamp = s2_bypass_reg ? s2_bypass_self_stamp : s2_self_stamp_reg;

  assign ob_op_valid = s2_valid_reg;
  assign ob_op_current = s2_current_reg;
  assign ob_op_hash = s2_hash_reg;
  assign ob_op_seq = s2_seq_reg;
  assign ob_op_lane = s2_lane_reg;
  assign ob_op_group = s2_bypass_reg;

  reg [S-1:0] obs_valid;
  reg [S-1:0] obs_from_ob;
  reg [S*TW-1:0] obs_stamp;
  reg [S*HW-1:0] obs_hash;
  reg [S*VW-1:0] obs_va;
  reg [S-1:0] obs_apply;
  reg [4:0] cand_count;
  reg [4:0] purge_count;

  always @(*) begin : p_obs_valid
    integer i;
    integer c;

    if (s2_self_valid) begin
      obs_valid = {ob_sel_valid[S-2:0], 1'b1};
      obs_from_ob = {{(S - 1) {1'b1}}, 1'b0};
      obs_stamp = {ob_sel_stamp[(S-1)*TW-1:0], s2_self_stamp};
      obs_hash = {ob_sel_cons_hash[(S-1)*HW-1:0], s2_hash_reg};
      obs_va = {ob_sel_va[(S-1)*VW-1:0], s2_va_reg};
    end else begin
      obs_valid = ob_sel_valid;
      obs_from_ob = {S{1'b1}};
      obs_stamp = ob_sel_stamp;
      obs_hash = ob_sel_cons_hash;
      obs_va = ob_sel_va;
    end

    for (c = 0; c < S; c = c + 1) begin
      obs_apply[c] = obs_valid[c] && s2_hit && obs_stamp[c*TW+:TW] == s2_last_stamp;
    end

    // every other visible observation of this producer is stale, an unpaired
    // self-observation included, and the applied ones sit in distinct
    // candidate entries, so counting them is enough
    cand_count = 5'd0;
    for (i = 0; i <= N; i = i + 1) begin
      cand_count = cand_count + {4'd0, ob_cand[i]};
    end
    for (c = 0; c < S; c = c + 1) begin
      cand_count = cand_count - {4'd0, obs_apply[c] && obs_from_ob[c]};
    end
    cand_count  = cand_count + {4'd0, s2_self_valid && !obs_apply[0]};
    purge_count = (s2_op && s2_hit) ? cand_count : 5'd0;
  end

  assign ob_remove = (s2_op && s2_hit) ? ob_cand : {(N + 1) {1'b0}};

  // beta_i for each observation and alpha, at full width
  reg  [S*A*SUM_W-1:0] sub_a;
  reg  [S*A*SUM_W-1:0] sub_b;
  wire [S*A*SUM_W-1:0] diff;
  reg  [   S*A*BW-1:0] beta_i;
  reg  [      S*A-1:0] beta_fits;
  reg  [    SUM_W-1:0] high;

  always @(*) begin : p_sub_a
    integer c;
    integer a;

    for (c = 0; c < S; c = c + 1) begin
      for (a = 0; a < A; a = a + 1) begin
        sub_a[(c*A+a)*SUM_W+:SUM_W] = {{(SUM_W - VW) {obs_va[c*VW+VW-1]}}, obs_va[c*VW+:VW]};
        sub_b[(c*A+a)*SUM_W+:SUM_W] = ~({{(SUM_W - XW) {s2_last_value[XW-1]}}, s2_last_value} << a);
      end
    end
  end

  genvar gi;
  generate
    for (gi = 0; gi < S * A; gi = gi + 1) begin : g_sub
      mpf_link_add #(
          .WIDTH(SUM_W)
      ) u_sub (
          .a  (sub_a[gi*SUM_W+:SUM_W]),
          .b  (sub_b[gi*SUM_W+:SUM_W]),
          .cin(1'b1),
          .sum(diff[gi*SUM_W+:SUM_W])
      );
    end
  endgenerate

  // range check of beta_i; the marker test waits for the third stage
  always @(*) begin : p_high
    integer i;

    high = {SUM_W{1'b0}};
    for (i = 0; i < S * A; i = i + 1) begin
      high = diff[i*SUM_W+:SUM_W];
      beta_i[i*BW+:BW] = high[BW-1:0];
      beta_fits[i] = (high[SUM_W-1:BW-1] == {(SUM_W - BW + 1) {1'b0}}) ||
          (high[SUM_W-1:BW-1] == {(SUM_W - BW + 1) {1'b1}});
    end
  end

  // run-ahead distance
  wire s2_pending = pending_reg[s2_index];
  wire [KW-1:0] k_inc = s2_k_in + {{(KW - 1) {1'b0}}, 1'b1};
  wire [KW-1:0] s2_k_new = (s2_pending && s2_hit) ?
      ((k_inc > ctrl_k_limit) ? ctrl_k_limit : k_inc) : s2_k_in;

  // hop chase state for this producer
  reg hop_active;
  reg [`MPF_CHASE_ENTRIES-1:0] hop_match;
  always @(*) begin : p_hop_active
    integer i;

    for (i = 0; i < `MPF_CHASE_ENTRIES; i = i + 1) begin
      hop_match[i] = s_hop_valid[i] &&
          s_hop_index[i*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] == s2_hash_reg[IW:0];
    end
    hop_active = |hop_match;
  end

  // first and second stage registers
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid;
    end
  end

  // the generation is compared a cycle early so that the observation selection
  // reads a register, which is safe because a switch marks entries stale only at its end
  always @(posedge clk) begin
    s2_current_reg        <= s1_gen == ctx_gen;
    s2_bypass_reg         <= s1_bypass;
    s2_hash_reg           <= s1_hash;
    s2_va_reg             <= s1_va;
    s2_value_reg          <= s1_value;
    s2_funct3_reg         <= s1_funct3;
    s2_stamp_reg          <= s1_stamp;
    s2_gen_reg            <= s1_gen;
    s2_seq_reg            <= s1_seq;
    s2_lane_reg           <= s1_lane;
    s2_self_valid_reg     <= s1_self_valid;
    s2_self_stamp_reg     <= s1_self_stamp;
    s2_verdict_valid_reg  <= s1_verdict_valid;
    s2_verdict_conf_reg   <= s1_verdict_conf;
    s2_verdict_stride_reg <= s1_verdict_stride;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_op_reg    <= 1'b0;
      s3_purge_reg <= 5'd0;
    end else begin
      s3_op_reg    <= s2_op;
      s3_purge_reg <= purge_count;
    end
  end

  always @(posedge clk) begin
    s3_hash_reg           <= s2_hash_reg;
    s3_va_reg             <= s2_va_reg;
    s3_value_reg          <= s2_value_reg;
    s3_funct3_reg         <= s2_funct3_reg;
    s3_stamp_reg          <= s2_stamp_reg;
    s3_gen_reg            <= s2_gen_reg;
    s3_lane_reg           <= s2_lane_reg;
    s3_verdict_live_reg   <= s2_bypass_reg;
    s3_verdict_valid_reg  <= s2_verdict_valid_reg;
    s3_verdict_conf_reg   <= s2_verdict_conf_reg;
    s3_verdict_stride_reg <= s2_verdict_stride_reg;
    s3_hit_reg            <= s2_hit;
    s3_has_obs_reg        <= (ob_cand != {(N + 1) {1'b0}}) || s2_self_valid;
    s3_forward_reg        <= from_s3;
    s3_entry_reg          <= s2_entry;
    s3_valid_in_reg       <= s2_valid_in;
    s3_k_reg              <= s2_k_new;
    s3_hop_active_reg     <= hop_active;
    s3_obs_valid_reg      <= obs_apply;
    s3_obs_hash_reg       <= obs_hash;
    s3_obs_beta_reg       <= beta_i;
    s3_obs_fits_reg       <= beta_fits;
  end

  // third stage: compare and update

  // a beta_i of -2^47 is kept out because that value marks an unusable beta;
  // the test runs here, from registers, because after the sum it missed the cycle
  reg [S*A-1:0] s3_obs_ok;
  always @(*) begin : p_obs_ok
    integer i;

    for (i = 0; i < S * A; i = i + 1) begin
      s3_obs_ok[i] = s3_obs_fits_reg[i] && s3_obs_beta_reg[i*BW+:BW] != UNUSABLE;
    end
  end
  wire [S*SLOT_W-1:0] slots_next;
  wire confident;
  wire [S-1:0] pred;
  wire [S-1:0] pred_self;
  wire [S*`MPF_ALPHA_W-1:0] pred_alpha;
  wire [S*BW-1:0] pred_beta;
  wire [S*VW-1:0] pred_va;
  wire [S-1:0] pred_va_ok;
  wire [2:0] recognized;
  wire [2:0] unplaced;
  wire [S-1:0] flip;
  wire [S*`MPF_CSEL_IDX_W-1:0] flip_index;

  mpf_link_update #(
      .SLOT_W(SLOT_W)
  ) u_update (
      .hit          (s3_op_reg && s3_hit_reg),
      .slots        (s3_entry[E_SLOTS+:S*SLOT_W]),
      .own_hash     (s3_hash_reg),
      .value        (s3_value_reg),
      .obs_valid    (s3_obs_valid_reg),
      .obs_cons_hash(s3_obs_hash_reg),
      .obs_beta     (s3_obs_beta_reg),
      .obs_ok       (s3_obs_ok),
      .slots_next   (slots_next),
      .confident    (confident),
      .pred         (pred),
      .pred_self    (pred_self),
      .pred_alpha   (pred_alpha),
      .pred_beta    (pred_beta),
      .pred_va      (pred_va),
      .pred_va_ok   (pred_va_ok),
      .recognized   (recognized),
      .unplaced     (unplaced),
      .flip         (flip),
      .flip_index   (flip_index)
  );

  always @(*) begin
    write_entry = s3_entry;
    write_index = s3_index;
    if (s3_hit_reg) begin
      write_entry[E_VALUE+:XW] = s3_value_reg;
      write_entry[E_STAMP+:TW] = s3_stamp_reg;
      write_entry[E_K+:KW] = s3_k_reg;
      write_entry[E_HYST] = confident;
      write_entry[E_SLOTS+:S*SLOT_W] = slots_next;
    end else if (s3_alloc) begin
      write_entry = {ENTRY_W{1'b0}};
      write_entry[E_TAG+:`MPF_LINK_TAG_W] = s3_tag;
      write_entry[E_VALUE+:XW] = s3_value_reg;
      write_entry[E_STAMP+:TW] = s3_stamp_reg;
      write_entry[E_K+:KW] = {{(KW - 1) {1'b0}}, 1'b1};
    end else if (s3_protect) begin
      write_entry[E_HYST] = 1'b0;
    end
  end

  assign write_en = s3_op_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
    end else begin
      wb_valid_reg <= s3_op_reg;
    end
  end

  always @(posedge clk) begin
    wb_index_reg       <= s3_index;
    wb_entry_reg       <= write_entry;
    wb_entry_valid_reg <= s3_valid_in || s3_alloc;
  end

  // entry valid, pending K step and proven run-ahead
  wire cevt_here = s_cevt_valid && s_cevt_index[0] == BANK[0];
  wire [IW-1:0] cevt_bank_index = s_cevt_index[IW:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {`MPF_LINK_BANK_ENTRIES{1'b0}};
      pending_reg <= {`MPF_LINK_BANK_ENTRIES{1'b0}};
      proven_reg  <= {`MPF_LINK_BANK_ENTRIES{1'b0}};
    end else begin
      if (s2_op && s2_hit) begin
        pending_reg[s2_index] <= 1'b0;
      end
      if (cevt_here) begin
        if (s_cevt_kind == `MPF_CEVT_LATE || s_cevt_kind == `MPF_CEVT_DUP) begin
          pending_reg[cevt_bank_index] <= 1'b1;
        end
        if (s_cevt_kind == `MPF_CEVT_DUP) begin
          proven_reg[cevt_bank_index] <= 1'b0;
        end
        if (s_cevt_kind == `MPF_CEVT_WORD) begin
          proven_reg[cevt_bank_index] <= 1'b1;
        end
      end
      if (s3_alloc) begin
        valid_reg[s3_index]   <= 1'b1;
        pending_reg[s3_index] <= 1'b0;
        proven_reg[s3_index]  <= 1'b0;
      end
    end
  end

  assign entry_valid = valid_reg;

  // run-ahead and hop decisions
  wire verdict_valid = s3_verdict_live_reg ? s_verdict_valid[s3_lane_reg] : s3_verdict_valid_reg;
  wire verdict_conf = s3_verdict_live_reg ? s_verdict_conf[s3_lane_reg] : s3_verdict_conf_reg;
  wire [`MPF_STRIDE_W-1:0] verdict_stride = s3_verdict_live_reg ?
      s_verdict_stride[s3_lane_reg*`MPF_STRIDE_W+:`MPF_STRIDE_W] : s3_verdict_stride_reg;
  wire stride_conf = s3_op_reg && verdict_valid && verdict_conf;
  wire any_pred = (pred != {S{1'b0}});
  wire runahead = ctrl_runahead_en && stride_conf && any_pred;

  reg self_pred;
  reg [VW-1:0] self_va;
  reg self_va_ok;
  always @(*) begin : p_self_pred
    integer i;

    self_pred = 1'b0;
    self_va = {VW{1'b0}};
    self_va_ok = 1'b0;
    for (i = 0; i < S; i = i + 1) begin
      if (!self_pred && pred[i] && pred_self[i]) begin
        self_pred = 1'b1;
        self_va = pred_va[i*VW+:VW];
        self_va_ok = pred_va_ok[i];
      end
    end
  end

  wire hop_try = ctrl_hop_en && s3_op_reg && self_pred && !stride_conf;
  wire hop = hop_try && !s3_hop_active_reg;
  wire grant = hop_try && s3_hop_active_reg;

  // k * stride by shift and add; the record address is added one cycle later
  localparam integer KS_W = `MPF_STRIDE_W + KW;
  wire [KW-1:0] k_use = (s3_k_reg > ctrl_k_limit) ? ctrl_k_limit : s3_k_reg;
  wire [KS_W-1:0] stride_ext = {{KW{verdict_stride[`MPF_STRIDE_W-1]}}, verdict_stride};
  wire [KS_W-1:0] k_stride = (k_use[0] ? stride_ext : {KS_W{1'b0}}) +
      (k_use[1] ? (stride_ext << 1) : {KS_W{1'b0}}) + (k_use[2] ? (stride_ext << 2) : {KS_W{1'b0}}) +
      (k_use[3] ? (stride_ext << 3) : {KS_W{1'b0}}) + (k_use[4] ? (stride_ext << 4) : {KS_W{1'b0}});

  // outputs of the op
  reg ahead_valid_reg;
  reg ahead_runahead_reg;
  reg [`MPF_ALLOC_KIND_W-1:0] ahead_kind_reg;
  reg [GW-1:0] ahead_gen_reg;
  reg [VW-1:0] ahead_va_reg;
  reg ahead_va_ok_reg;
  reg [KS_W-1:0] ahead_k_stride_reg;
  reg [IW:0] ahead_index_reg;
  reg [`MPF_FUNCT3_W-1:0] ahead_funct3_reg;
  reg [S-1:0] ahead_slot_valid_reg;
  reg [S-1:0] ahead_slot_self_reg;
  reg [S*`MPF_ALPHA_W-1:0] ahead_slot_alpha_reg;
  reg [S*BW-1:0] ahead_slot_beta_reg;
  reg alloc_valid_reg;
  reg [`MPF_ALLOC_KIND_W-1:0] alloc_kind_reg;
  reg [IW:0] alloc_index_reg;
  reg [GW-1:0] alloc_gen_reg;
  reg [VW-1:0] alloc_va_reg;
  reg alloc_va_ok_reg;
  reg [`MPF_FUNCT3_W-1:0] alloc_funct3_reg;
  reg [S-1:0] alloc_slot_valid_reg;
  reg [S-1:0] alloc_slot_self_reg;
  reg [S*`MPF_ALPHA_W-1:0] alloc_slot_alpha_reg;
  reg [S*BW-1:0] alloc_slot_beta_reg;
  reg probe_valid_reg;
  reg [IW:0] probe_index_reg;
  reg [`MPF_VA_LINE_W-1:0] probe_line_reg;
  reg [`MPF_LINE_OFF_W-1:0] probe_offset_reg;
  reg [GW-1:0] probe_gen_reg;
  reg ra_valid_reg;
  reg [HW-1:0] ra_hash_reg;
  reg ra_on_reg;

  always @(posedge clk) begin
    if (!rst_n || ctx_switch) begin
      probe_valid_reg <= 1'b0;
    end else begin
      probe_valid_reg <= s3_op_reg && s3_hit_reg;
    end
  end

  // allocations of draining ops go on to the chain tracker, which drops and
  // counts them by generation, and their notices still reach the stride table
  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_valid_reg <= 1'b0;
      alloc_valid_reg <= 1'b0;
      ra_valid_reg    <= 1'b0;
    end else begin
      ahead_valid_reg <= runahead || hop || grant;
      alloc_valid_reg <= ahead_valid_reg;
      ra_valid_reg    <= stride_conf;
    end
  end

  // the allocation takes one more cycle for the run-ahead address
  wire [SUM_W-1:0] ahead_sum;

  mpf_link_add #(
      .WIDTH(SUM_W)
  ) u_ahead (
      .a  ({{(SUM_W - VW) {ahead_va_reg[VW-1]}}, ahead_va_reg}),
      .b  ({{(SUM_W - KS_W) {ahead_k_stride_reg[KS_W-1]}}, ahead_k_stride_reg}),
      .cin(1'b0),
      .sum(ahead_sum)
  );

  wire ahead_ok = (ahead_sum[SUM_W-1:VW-1] == {(SUM_W - VW + 1) {1'b0}}) ||
      (ahead_sum[SUM_W-1:VW-1] == {(SUM_W - VW + 1) {1'b1}});

  always @(posedge clk) begin
    ahead_runahead_reg <= runahead;
    ahead_kind_reg <= runahead ? `MPF_ALLOC_RUNAHEAD : hop ? `MPF_ALLOC_HOP : `MPF_ALLOC_GRANT;
    ahead_gen_reg <= s3_gen_reg;
    ahead_va_reg <= runahead ? s3_va_reg : self_va;
    ahead_va_ok_reg <= self_va_ok;
    ahead_k_stride_reg <= k_stride;
    alloc_kind_reg <= ahead_kind_reg;
    alloc_gen_reg <= ahead_gen_reg;
    alloc_va_reg <= ahead_runahead_reg ? ahead_sum[VW-1:0] : ahead_va_reg;
    alloc_va_ok_reg <= ahead_runahead_reg ? ahead_ok : ahead_va_ok_reg;
    ahead_index_reg <= s3_hash_reg[IW:0];
    ahead_funct3_reg <= s3_funct3_reg;
    ahead_slot_valid_reg <= pred;
    ahead_slot_self_reg <= pred_self & pred;
    ahead_slot_alpha_reg <= pred_alpha;
    ahead_slot_beta_reg <= pred_beta;
    alloc_index_reg <= ahead_index_reg;
    alloc_funct3_reg <= ahead_funct3_reg;
    alloc_slot_valid_reg <= ahead_slot_valid_reg;
    alloc_slot_self_reg <= ahead_slot_self_reg;
    alloc_slot_alpha_reg <= ahead_slot_alpha_reg;
    alloc_slot_beta_reg <= ahead_slot_beta_reg;
    probe_index_reg <= s3_hash_reg[IW:0];
    probe_line_reg <= s3_va_reg[VW-1:`MPF_LINE_OFF_W];
    probe_offset_reg <= s3_va_reg[`MPF_LINE_OFF_W-1:0];
    probe_gen_reg <= s3_gen_reg;
    ra_hash_reg <= s3_hash_reg;
    ra_on_reg <= runahead;
  end

  assign m_alloc_valid = alloc_valid_reg;
  assign m_alloc_kind = alloc_kind_reg;
  assign m_alloc_index = alloc_index_reg;
  assign m_alloc_gen = alloc_gen_reg;
  assign m_alloc_va = alloc_va_reg;
  assign m_alloc_va_ok = alloc_va_ok_reg;
  assign m_alloc_funct3 = alloc_funct3_reg;
  assign m_alloc_slot_valid = alloc_slot_valid_reg;
  assign m_alloc_slot_self = alloc_slot_self_reg;
  assign m_alloc_slot_alpha = alloc_slot_alpha_reg;
  assign m_alloc_slot_beta = alloc_slot_beta_reg;
  assign m_probe_valid = probe_valid_reg && probe_gen_reg == ctx_gen;
  assign m_probe_index = probe_index_reg;
  assign m_probe_line = probe_line_reg;
  assign m_probe_offset = probe_offset_reg;
  assign m_probe_gen = probe_gen_reg;
  assign m_ra_valid = ra_valid_reg;
  assign m_ra_hash = ra_hash_reg;
  assign m_ra_on = ra_on_reg;

  // direct candidates: suppression and the hop line
  wire direct_on = ctrl_direct_en && !(runahead && proven_reg[s3_index]);
  wire hop_line_kill = self_pred && (s3_hop_active_reg || hop);

  mpf_link_direct #(
      .DEPTH(CBUF_DEPTH)
  ) u_direct (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctx_switch),
      .ctx_gen     (ctx_gen),
      .in_valid    (direct_on ? pred : {S{1'b0}}),
      .in_va       (pred_va),
      .in_va_ok    (pred_va_ok),
      .in_index    (s3_hash_reg[IW:0]),
      .in_gen      (s3_gen_reg),
      .in_kill     (hop_line_kill),
      .in_kill_line(self_va[VW-1:`MPF_LINE_OFF_W]),
      .m_valid     (m_cand_valid),
      .m_va        (m_cand_va),
      .m_va_ok     (m_cand_va_ok),
      .m_canon     (m_cand_canon),
      .m_null      (m_cand_null),
      .m_pf_id     (m_cand_pf_id),
      .m_gen       (m_cand_gen),
      .drop_count  (cnt_direct_drop),
      .stale_count (cnt_stale)
  );

  // chain-select flips, one per cycle
  reg [`MPF_CSEL_IDX_W-1:0] flip_fifo_reg[0:FLIP_DEPTH-1];
  reg [2:0] flip_head_reg;
  reg [2:0] flip_tail_reg;
  reg [3:0] flip_count_reg;
  reg [2:0] flip_pushes;
  reg [2:0] flip_lost;
  reg [S-1:0] flip_write;
  reg [3*S-1:0] flip_write_ptr;
  wire flip_pop = (flip_count_reg != 4'd0);

  // flips beyond the free space are lost; each slot's place comes from a
  // count of the lower flips, so the slots do not wait on each other
  reg [3:0] flip_room;
  reg [2:0] flips_below;

  always @(*) begin : p_flip_pushes
    integer i;
    integer j;

    flip_room   = FLIP_DEPTH[3:0] - flip_count_reg;
    flip_pushes = 3'd0;
    flip_lost   = 3'd0;
    flips_below = 3'd0;
    for (i = 0; i < S; i = i + 1) begin
      flips_below = 3'd0;
      for (j = 0; j < i; j = j + 1) begin
        flips_below = flips_below + {2'b00, flip[j]};
      end
      flip_write[i] = flip[i] && ({1'b0, flips_below} < flip_room);
      flip_write_ptr[i*3+:3] = flip_tail_reg + flips_below;
      flip_pushes = flip_pushes + {2'b00, flip_write[i]};
      flip_lost = flip_lost + {2'b00, flip[i] && !flip_write[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flip_head_reg  <= 3'd0;
      flip_tail_reg  <= 3'd0;
      flip_count_reg <= 4'd0;
    end else begin
      flip_head_reg  <= flip_head_reg + {2'b00, flip_pop};
      flip_tail_reg  <= flip_tail_reg + flip_pushes;
      flip_count_reg <= flip_count_reg + {1'b0, flip_pushes} - {3'b000, flip_pop};
    end
  end

  always @(posedge clk) begin : p_flip_fifo
    integer slot;

    for (slot = 0; slot < S; slot = slot + 1) begin
      if (flip_write[slot]) begin
        flip_fifo_reg[flip_write_ptr[slot*3+:3]] <= flip_index[slot*`MPF_CSEL_IDX_W+:`MPF_CSEL_IDX_W];
      end
    end
  end

  assign m_flip_valid = flip_pop;
  assign m_flip_index = flip_fifo_reg[flip_head_reg];

  // event counts
  // purges of the op ahead are counted a cycle late to keep the count off the selection path
  assign cnt_purge = s3_purge_reg + {2'b00, (s3_op_reg && s3_hit_reg) ? unplaced : 3'd0};
  assign cnt_recognized = recognized;
  assign cnt_allocated = s3_alloc;
  assign cnt_flip_drop = flip_lost;

endmodule
