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
    output wire                                   ob_op_valid,
    output wire                                   ob_op_current,
    output wire [                `MPF_HASH_W-1:0] ob_op_hash,
    output wire [                      SEQ_W-1:0] ob_op_seq,
    output wire                                   ob_op_lane,
    output wire                                   ob_op_group,
    output wire [               `MPF_STAMP_W-1:0] ob_op_stamp,
    input  wire [              `MPF_OB_ENTRIES:0] ob_cand,
    input  wire [            `MPF_LINK_SLOTS-1:0] ob_sel_valid,
    input  wire [`MPF_LINK_SLOTS*`MPF_HASH_W-1:0] ob_sel_cons_hash,
    input  wire [  `MPF_LINK_SLOTS*`MPF_VA_W-1:0] ob_sel_va,
    output wire [              `MPF_OB_ENTRIES:0] ob_remove,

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

  // entry fields
  localparam integer SLOT_W = 1 + HW + A * (BW + `MPF_Q_W);
  localparam integer E_TAG = 0;
  localparam integer E_VALUE = E_TAG + `MPF_LINK_TAG_W;
  localparam integer E_STAMP = E_VALUE + XW;
  localparam integer E_K = E_STAMP + TW;
  localparam integer E_HYST = E_K + KW;
  localparam integer E_SLOTS = E_HYST + 1;
  localparam integer ENTRY_W = E_SLOTS + S * SLOT_W;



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
  reg [S*VW-1:0] s3_obs_va_reg;
  reg [XW-1:0] s3_last_reg;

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
  assign ob_op_stamp = s2_last_stamp;

  wire [   S-1:0] obs_apply;
  wire [S*HW-1:0] obs_hash;
  wire [S*VW-1:0] obs_va;
  wire [     4:0] purge_count;

  mpf_link_select u_select (
      .op              (s2_op),
      .hit             (s2_hit),
      .hash            (s2_hash_reg),
      .va              (s2_va_reg),
      .last_stamp      (s2_last_stamp),
      .self_valid      (s2_self_valid),
      .self_stamp      (s2_self_stamp),
      .ob_cand         (ob_cand),
      .ob_sel_valid    (ob_sel_valid),
      .ob_sel_cons_hash(ob_sel_cons_hash),
      .ob_sel_va       (ob_sel_va),
      .obs_apply       (obs_apply),
      .obs_hash        (obs_hash),
      .obs_va          (obs_va),
      .purge_count     (purge_count),
      .ob_remove       (ob_remove)
  );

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
    s3_obs_va_reg         <= obs_va;
    s3_last_reg           <= s2_last_value;
  end

  // third stage: compare and update

  // beta_i of the registered observations and its range and marker test
  wire [S*A*BW-1:0] beta_i;
  wire [   S*A-1:0] s3_obs_ok;

  mpf_link_beta u_beta (
      .obs_va    (s3_obs_va_reg),
      .last_value(s3_last_reg),
      .beta_i    (beta_i),
      .obs_ok    (s3_obs_ok)
  );

  // the compare reads the low 48 bits of the addresses
  reg [S*BW-1:0] s3_obs_va_low;
  always @(*) begin : p_obs_va_low
    integer c;

    for (c = 0; c < S; c = c + 1) begin
      s3_obs_va_low[c*BW+:BW] = s3_obs_va_reg[c*VW+:BW];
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
      .hit           (s3_op_reg && s3_hit_reg),
      .slots         (s3_entry[E_SLOTS+:S*SLOT_W]),
      .own_hash      (s3_hash_reg),
      .value         (s3_value_reg),
      .obs_valid     (s3_obs_valid_reg),
      .obs_cons_hash (s3_obs_hash_reg),
      .obs_va_low    (s3_obs_va_low),
      .last_value_low(s3_last_reg[BW-1:0]),
      .obs_beta      (beta_i),
      .obs_ok        (s3_obs_ok),
      .slots_next    (slots_next),
      .confident     (confident),
      .pred          (pred),
      .pred_self     (pred_self),
      .pred_alpha    (pred_alpha),
      .pred_beta     (pred_beta),
      .pred_va       (pred_va),
      .pred_va_ok    (pred_va_ok),
      .recognized    (recognized),
      .unplaced      (unplaced),
      .flip          (flip),
      .flip_index    (flip_index)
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

  // run-ahead, hop and grant decisions, allocations, probes, notices and direct candidates
  mpf_link_out u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_direct_en     (ctrl_direct_en),
      .ctrl_runahead_en   (ctrl_runahead_en),
      .ctrl_hop_en        (ctrl_hop_en),
      .ctrl_k_limit       (ctrl_k_limit),
      .ctx_switch         (ctx_switch),
      .ctx_gen            (ctx_gen),
      .op                 (s3_op_reg),
      .hit                (s3_hit_reg),
      .hash               (s3_hash_reg),
      .va                 (s3_va_reg),
      .funct3             (s3_funct3_reg),
      .gen                (s3_gen_reg),
      .lane               (s3_lane_reg),
      .k                  (s3_k_reg),
      .hop_active         (s3_hop_active_reg),
      .proven             (proven_reg[s3_index]),
      .verdict_live       (s3_verdict_live_reg),
      .held_verdict_valid (s3_verdict_valid_reg),
      .held_verdict_conf  (s3_verdict_conf_reg),
      .held_verdict_stride(s3_verdict_stride_reg),
      .s_verdict_valid    (s_verdict_valid),
      .s_verdict_conf     (s_verdict_conf),
      .s_verdict_stride   (s_verdict_stride),
      .pred               (pred),
      .pred_self          (pred_self),
      .pred_alpha         (pred_alpha),
      .pred_beta          (pred_beta),
      .pred_va            (pred_va),
      .pred_va_ok         (pred_va_ok),
      .m_cand_valid       (m_cand_valid),
      .m_cand_va          (m_cand_va),
      .m_cand_va_ok       (m_cand_va_ok),
      .m_cand_canon       (m_cand_canon),
      .m_cand_null        (m_cand_null),
      .m_cand_pf_id       (m_cand_pf_id),
      .m_cand_gen         (m_cand_gen),
      .m_alloc_valid      (m_alloc_valid),
      .m_alloc_kind       (m_alloc_kind),
      .m_alloc_index      (m_alloc_index),
      .m_alloc_gen        (m_alloc_gen),
      .m_alloc_va         (m_alloc_va),
      .m_alloc_va_ok      (m_alloc_va_ok),
      .m_alloc_funct3     (m_alloc_funct3),
      .m_alloc_slot_valid (m_alloc_slot_valid),
      .m_alloc_slot_self  (m_alloc_slot_self),
      .m_alloc_slot_alpha (m_alloc_slot_alpha),
      .m_alloc_slot_beta  (m_alloc_slot_beta),
      .m_probe_valid      (m_probe_valid),
      .m_probe_index      (m_probe_index),
      .m_probe_line       (m_probe_line),
      .m_probe_offset     (m_probe_offset),
      .m_probe_gen        (m_probe_gen),
      .m_ra_valid         (m_ra_valid),
      .m_ra_hash          (m_ra_hash),
      .m_ra_on            (m_ra_on),
      .cnt_direct_drop    (cnt_direct_drop),
      .cnt_stale          (cnt_stale)
  );

  // chain-select flips, one per cycle
  wire [2:0] flip_lost;

  mpf_link_flip u_flip (
      .clk         (clk),
      .rst_n       (rst_n),
      .flip        (flip),
      .flip_index  (flip_index),
      .m_flip_valid(m_flip_valid),
      .m_flip_index(m_flip_index),
      .lost        (flip_lost)
  );

  // event counts
  // purges of the op ahead are counted a cycle late to keep the count off the selection path
  assign cnt_purge = s3_purge_reg + {2'b00, (s3_op_reg && s3_hit_reg) ? unplaced : 3'd0};
  assign cnt_recognized = recognized;
  assign cnt_allocated = s3_alloc;
  assign cnt_flip_drop = flip_lost;

endmodule
