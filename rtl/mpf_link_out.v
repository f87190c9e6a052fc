`include "mpf_defs.vh"

// Outputs of one link bank from its third stage: run-ahead, hop and grant
// decisions, the allocation, probe and notice registers, and the direct
// candidates through mpf_link_direct
module mpf_link_out (
    input wire clk,
    input wire rst_n,

    input wire                  ctrl_direct_en,
    input wire                  ctrl_runahead_en,
    input wire                  ctrl_hop_en,
    input wire [  `MPF_K_W-1:0] ctrl_k_limit,
    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // the op in the third stage
    input wire                     op,
    input wire                     hit,
    input wire [  `MPF_HASH_W-1:0] hash,
    input wire [    `MPF_VA_W-1:0] va,
    input wire [`MPF_FUNCT3_W-1:0] funct3,
    input wire [   `MPF_GEN_W-1:0] gen,
    input wire                     lane,
    input wire [     `MPF_K_W-1:0] k,
    input wire                     hop_active,
    input wire                     proven,

    // its stride verdict, held or arriving now on its lane
    input wire                                    verdict_live,
    input wire                                    held_verdict_valid,
    input wire                                    held_verdict_conf,
    input wire [               `MPF_STRIDE_W-1:0] held_verdict_stride,
    input wire [              `MPF_REC_LANES-1:0] s_verdict_valid,
    input wire [              `MPF_REC_LANES-1:0] s_verdict_conf,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_W-1:0] s_verdict_stride,

    // predictions of the slots
    input wire [             `MPF_LINK_SLOTS-1:0] pred,
    input wire [             `MPF_LINK_SLOTS-1:0] pred_self,
    input wire [`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] pred_alpha,
    input wire [ `MPF_LINK_SLOTS*`MPF_BETA_W-1:0] pred_beta,
    input wire [   `MPF_LINK_SLOTS*`MPF_VA_W-1:0] pred_va,
    input wire [             `MPF_LINK_SLOTS-1:0] pred_va_ok,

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

    output wire [2:0] cnt_direct_drop,
    output wire [3:0] cnt_stale
);

  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer HW = `MPF_HASH_W;
  localparam integer VW = `MPF_VA_W;
  localparam integer BW = `MPF_BETA_W;
  localparam integer KW = `MPF_K_W;
  localparam integer IW = `MPF_LINK_BANK_IDX_W;
  localparam integer GW = `MPF_GEN_W;
  localparam integer SUM_W = `MPF_XLEN + 4;
  localparam integer CBUF_DEPTH = 4;

  // run-ahead and hop decisions
  wire verdict_valid = verdict_live ? s_verdict_valid[lane] : held_verdict_valid;
  wire verdict_conf = verdict_live ? s_verdict_conf[lane] : held_verdict_conf;
  wire [`MPF_STRIDE_W-1:0] verdict_stride = verdict_live ?
      s_verdict_stride[lane*`MPF_STRIDE_W+:`MPF_STRIDE_W] : held_verdict_stride;
  wire stride_conf = op && verdict_valid && verdict_conf;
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

  wire hop_try = ctrl_hop_en && op && self_pred && !stride_conf;
  wire hop = hop_try && !hop_active;
  wire grant = hop_try && hop_active;

  // k * stride by shift and add; the record address is added one cycle later
  localparam integer KS_W = `MPF_STRIDE_W + KW;
  wire [KW-1:0] k_use = (k > ctrl_k_limit) ? ctrl_k_limit : k;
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
      probe_valid_reg <= op && hit;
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
    ahead_gen_reg <= gen;
    ahead_va_reg <= runahead ? va : self_va;
    ahead_va_ok_reg <= self_va_ok;
    ahead_k_stride_reg <= k_stride;
    alloc_kind_reg <= ahead_kind_reg;
    alloc_gen_reg <= ahead_gen_reg;
    alloc_va_reg <= ahead_runahead_reg ? ahead_sum[VW-1:0] : ahead_va_reg;
    alloc_va_ok_reg <= ahead_runahead_reg ? ahead_ok : ahead_va_ok_reg;
    ahead_index_reg <= hash[IW:0];
    ahead_funct3_reg <= funct3;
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
    probe_index_reg <= hash[IW:0];
    probe_line_reg <= va[VW-1:`MPF_LINE_OFF_W];
    probe_offset_reg <= va[`MPF_LINE_OFF_W-1:0];
    probe_gen_reg <= gen;
    ra_hash_reg <= hash;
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
  wire direct_on = ctrl_direct_en && !(runahead && proven);
  wire hop_line_kill = self_pred && (hop_active || hop);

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
      .in_index    (hash[IW:0]),
      .in_gen      (gen),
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

endmodule
