`include "mpf_defs.vh"

module mpf_link (
    input wire clk,
    input wire rst_n,

    // control
    input wire                  ctrl_direct_en,
    input wire                  ctrl_runahead_en,
    input wire                  ctrl_hop_en,
    input wire [  `MPF_K_W-1:0] ctrl_k_limit,
    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // records
    input wire [              `MPF_REC_LANES-1:0] s_rec_valid,
    input wire [  `MPF_REC_LANES*`MPF_HASH_W-1:0] s_rec_hash,
    input wire [    `MPF_REC_LANES*`MPF_VA_W-1:0] s_rec_va,
    input wire [    `MPF_REC_LANES*`MPF_XLEN-1:0] s_rec_value,
    input wire [`MPF_REC_LANES*`MPF_FUNCT3_W-1:0] s_rec_funct3,
    input wire [              `MPF_REC_LANES-1:0] s_rec_int,
    input wire [ `MPF_REC_LANES*`MPF_STAMP_W-1:0] s_rec_stamp,
    input wire [   `MPF_REC_LANES*`MPF_GEN_W-1:0] s_rec_gen,
    input wire [              `MPF_REC_LANES-1:0] s_rec_obs_valid,
    input wire [  `MPF_REC_LANES*`MPF_HASH_W-1:0] s_rec_obs_hash,
    input wire [ `MPF_REC_LANES*`MPF_STAMP_W-1:0] s_rec_obs_stamp,

    // stride verdicts, two cycles after the record
    input wire [              `MPF_REC_LANES-1:0] s_verdict_valid,
    input wire [              `MPF_REC_LANES-1:0] s_verdict_conf,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_W-1:0] s_verdict_stride,

    // chain-select flips
    output wire [                `MPF_REC_LANES-1:0] m_csel_flip_valid,
    output wire [`MPF_REC_LANES*`MPF_CSEL_IDX_W-1:0] m_csel_flip_index,

    // run-ahead notices toward the stride table
    output wire [            `MPF_REC_LANES-1:0] m_ra_valid,
    output wire [`MPF_REC_LANES*`MPF_HASH_W-1:0] m_ra_hash,
    output wire [            `MPF_REC_LANES-1:0] m_ra_on,

    // direct candidates, one lane per bank
    output wire [             `MPF_REC_LANES-1:0] m_cand_valid,
    output wire [   `MPF_REC_LANES*`MPF_VA_W-1:0] m_cand_va,
    output wire [             `MPF_REC_LANES-1:0] m_cand_va_ok,
    output wire [             `MPF_REC_LANES-1:0] m_cand_canon,
    output wire [             `MPF_REC_LANES-1:0] m_cand_null,
    output wire [`MPF_REC_LANES*`MPF_PF_ID_W-1:0] m_cand_pf_id,
    output wire [  `MPF_REC_LANES*`MPF_GEN_W-1:0] m_cand_gen,

    // chase allocations and grants, one lane per bank
    output wire [                             `MPF_REC_LANES-1:0] m_alloc_valid,
    output wire [           `MPF_REC_LANES*`MPF_ALLOC_KIND_W-1:0] m_alloc_kind,
    output wire [             `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] m_alloc_index,
    output wire [                  `MPF_REC_LANES*`MPF_GEN_W-1:0] m_alloc_gen,
    output wire [                   `MPF_REC_LANES*`MPF_VA_W-1:0] m_alloc_va,
    output wire [                             `MPF_REC_LANES-1:0] m_alloc_va_ok,
    output wire [               `MPF_REC_LANES*`MPF_FUNCT3_W-1:0] m_alloc_funct3,
    output wire [             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] m_alloc_slot_valid,
    output wire [             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] m_alloc_slot_self,
    output wire [`MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] m_alloc_slot_alpha,
    output wire [ `MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_BETA_W-1:0] m_alloc_slot_beta,

    // retiring producer instances, for the late check
    output wire [                `MPF_REC_LANES-1:0] m_probe_valid,
    output wire [`MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] m_probe_index,
    output wire [ `MPF_REC_LANES*`MPF_VA_LINE_W-1:0] m_probe_line,
    output wire [`MPF_REC_LANES*`MPF_LINE_OFF_W-1:0] m_probe_offset,
    output wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0] m_probe_gen,

    // chain tracker state and events
    input wire [                `MPF_CHASE_ENTRIES-1:0] s_hop_valid,
    input wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0] s_hop_index,
    input wire                                          s_cevt_valid,
    input wire [                   `MPF_LINK_IDX_W-1:0] s_cevt_index,
    input wire [                       `MPF_CEVT_W-1:0] s_cevt_kind,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  localparam integer L = `MPF_REC_LANES;
  localparam integer HW = `MPF_HASH_W;
  localparam integer VW = `MPF_VA_W;
  localparam integer XW = `MPF_XLEN;
  localparam integer FW = `MPF_FUNCT3_W;
  localparam integer TW = `MPF_STAMP_W;
  localparam integer GW = `MPF_GEN_W;
  localparam integer SW = `MPF_STRIDE_W;
  localparam integer N = `MPF_OB_ENTRIES;
  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer SEQ_W = 8;
  localparam integer QPTR_W = `MPF_LINK_QUEUE_PTR_W;
  localparam integer CW = `MPF_CNT_INC_W;

  // queued op fields
  localparam integer P_HASH = 0;
  localparam integer P_VA = P_HASH + HW;
  localparam integer P_VALUE = P_VA + VW;
  localparam integer P_FUNCT3 = P_VALUE + XW;
  localparam integer P_STAMP = P_FUNCT3 + FW;
  localparam integer P_GEN = P_STAMP + TW;
  localparam integer P_SEQ = P_GEN + GW;
  localparam integer P_LANE = P_SEQ + SEQ_W;
  localparam integer P_SELF = P_LANE + 1;
  localparam integer P_SELF_STAMP = P_SELF + 1;
  localparam integer PAYLOAD_W = P_SELF_STAMP + TW;
  localparam integer VERDICT_W = 2 + SW;


  // group order for observation visibility
  reg [SEQ_W-1:0] seq_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg <= {SEQ_W{1'b0}};
    end else begin
      seq_reg <= seq_reg + {{(SEQ_W - 1) {1'b0}}, 1'b1};
    end
  end

  // records one cycle past the DT cycle
  reg [L-1:0] r_valid_reg;
  reg [L-1:0] r_int_reg;
  reg [L*HW-1:0] r_hash_reg;
  reg [L*VW-1:0] r_va_reg;
  reg [L*XW-1:0] r_value_reg;
  reg [L*FW-1:0] r_funct3_reg;
  reg [L*TW-1:0] r_stamp_reg;
  reg [L*GW-1:0] r_gen_reg;
  reg [SEQ_W-1:0] r_seq_reg;
  reg [L-1:0] r_obs_valid_reg;
  reg [L*HW-1:0] r_obs_hash_reg;
  reg [L*TW-1:0] r_obs_stamp_reg;
  reg [L-1:0] r_bypassed_reg;
  reg [L-1:0] bank_bypass_lane_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= {L{1'b0}};
    end else begin
      r_valid_reg <= s_rec_valid;
    end
  end

  always @(posedge clk) begin
    r_int_reg       <= s_rec_int;
    r_hash_reg      <= s_rec_hash;
    r_va_reg        <= s_rec_va;
    r_value_reg     <= s_rec_value;
    r_funct3_reg    <= s_rec_funct3;
    r_stamp_reg     <= s_rec_stamp;
    r_gen_reg       <= s_rec_gen;
    r_seq_reg       <= seq_reg;
    r_obs_valid_reg <= s_rec_obs_valid;
    r_obs_hash_reg  <= s_rec_obs_hash;
    r_obs_stamp_reg <= s_rec_obs_stamp;
  end

  // own observations travel with the op, the rest go to the buffer
  // records of an old generation still make ops, which drain and count their candidates stale
  reg [L-1:0] r_self;
  reg [L-1:0] stg_valid;
  always @(*) begin : p_r_self
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      r_self[l] = r_obs_valid_reg[l] && r_obs_hash_reg[l*HW+:HW] == r_hash_reg[l*HW+:HW];
      stg_valid[l] = r_valid_reg[l] && r_obs_valid_reg[l] && !r_self[l];
    end
  end

  // observation buffer
  wire [      L-1:0] look_has;
  wire [      L-1:0] ob_op_valid;
  wire [      L-1:0] ob_op_current;
  wire [   L*HW-1:0] ob_op_hash;
  wire [L*SEQ_W-1:0] ob_op_seq;
  wire [      L-1:0] ob_op_lane;
  wire [      L-1:0] ob_op_group;
  wire [   L*TW-1:0] ob_op_stamp;
  wire [L*(N+1)-1:0] ob_cand;
  wire [    L*S-1:0] ob_sel_valid;
  wire [ L*S*HW-1:0] ob_sel_cons_hash;
  wire [ L*S*VW-1:0] ob_sel_va;
  wire [L*(N+1)-1:0] ob_remove;
  wire [      L-1:0] ob_queued;
  wire [        4:0] ob_expire;
  wire [        1:0] ob_superseded;

  mpf_link_ob #(
      .SEQ_W(SEQ_W)
  ) u_ob (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_switch    (ctx_switch),
      .seq           (seq_reg),
      .stg_valid     (stg_valid),
      .stg_prod_hash (r_obs_hash_reg),
      .stg_prod_stamp(r_obs_stamp_reg),
      .stg_cons_hash (r_hash_reg),
      .stg_va        (r_va_reg),
      .stg_seq       (r_seq_reg),
      .look_hash     (r_hash_reg),
      .look_has      (look_has),
      .look_queued   (ob_queued),
      .op_valid      (ob_op_valid),
      .op_current    (ob_op_current),
      .op_hash       (ob_op_hash),
      .op_seq        (ob_op_seq),
      .op_lane       (ob_op_lane),
      .op_group      (ob_op_group),
      .op_stamp      (ob_op_stamp),
      .cand_vec      (ob_cand),
      .sel_valid     (ob_sel_valid),
      .sel_cons_hash (ob_sel_cons_hash),
      .sel_va        (ob_sel_va),
      .remove        (ob_remove),
      .expire_count  (ob_expire),
      .superseded    (ob_superseded)
  );

  // producer test: a valid entry or observations waiting for it
  wire [`MPF_LINK_BANK_ENTRIES-1:0] entry_valid[0:L-1];
  reg [`MPF_LINK_ENTRIES-1:0] producer_reg;
  reg [L-1:0] is_op;
  reg [L-1:0] r_bank;
  reg [`MPF_LINK_IDX_W-1:0] r_index[0:L-1];
  always @(*) begin : p_r_bank
    integer l;

    for (l = 0; l < L; l = l + 1) begin
      r_bank[l] = r_hash_reg[l*HW];
      r_index[l] = r_hash_reg[l*HW+:`MPF_LINK_IDX_W];
      is_op[l] = r_valid_reg[l] && r_int_reg[l] &&
          (entry_valid[r_bank[l]][r_hash_reg[l*HW+1+:`MPF_LINK_BANK_IDX_W]] ||
           producer_reg[r_index[l]] || look_has[l] || r_self[l]);
    end
  end

  // an issued op on an empty entry is bound to allocate it, so later
  // instances count as producers before the valid bit is written
  always @(posedge clk) begin : p_producer
    integer lane;

    if (!rst_n) begin
      producer_reg <= {`MPF_LINK_ENTRIES{1'b0}};
    end else begin
      for (lane = 0; lane < L; lane = lane + 1) begin
        if (is_op[lane]) begin
          producer_reg[r_index[lane]] <= 1'b1;
        end
      end
    end
  end

  // bank queues
  reg  [          L-1:0] q_push_valid  [0:L-1];
  reg  [2*PAYLOAD_W-1:0] q_push_data   [0:L-1];
  wire [            1:0] q_push_accept [0:L-1];
  wire [   2*QPTR_W-1:0] q_push_slot   [0:L-1];
  reg  [            1:0] q_vd_write    [0:L-1];
  reg  [   2*QPTR_W-1:0] q_vd_slot     [0:L-1];
  reg  [2*VERDICT_W-1:0] q_vd_data     [0:L-1];
  reg  [          L-1:0] q_pop;
  wire [          L-1:0] q_head_valid;
  wire [     QPTR_W-1:0] q_head_slot   [0:L-1];
  wire [  PAYLOAD_W-1:0] q_head_data   [0:L-1];
  wire [  VERDICT_W-1:0] q_head_verdict[0:L-1];

  reg  [  PAYLOAD_W-1:0] r_payload     [0:L-1];
  always @(*) begin : p_r_payload
    integer l;
    integer b;

    for (l = 0; l < L; l = l + 1) begin
      r_payload[l] = {
        r_obs_stamp_reg[l*TW+:TW],
        r_self[l],
        l[0],
        r_seq_reg,
        r_gen_reg[l*GW+:GW],
        r_stamp_reg[l*TW+:TW],
        r_funct3_reg[l*FW+:FW],
        r_value_reg[l*XW+:XW],
        r_va_reg[l*VW+:VW],
        r_hash_reg[l*HW+:HW]
      };
    end
    for (b = 0; b < L; b = b + 1) begin
      for (l = 0; l < L; l = l + 1) begin
        q_push_valid[b][l] = is_op[l] && !r_bypassed_reg[l] && r_bank[l] == b[0];
        q_push_data[b][l*PAYLOAD_W+:PAYLOAD_W] = r_payload[l];
      end
    end
  end

  assign ob_queued = q_push_accept[0] | q_push_accept[1];

  // verdicts follow their record into the queue, two cycles after it
  reg [L-1:0] vdest_valid_reg;
  reg [L-1:0] vdest_bank_reg;
  reg [L*QPTR_W-1:0] vdest_slot_reg;
  reg [VERDICT_W-1:0] head_verdict[0:L-1];

  always @(posedge clk) begin : p_vdest_valid
    integer lane;

    if (!rst_n) begin
      vdest_valid_reg <= {L{1'b0}};
    end else begin
      for (lane = 0; lane < L; lane = lane + 1) begin
        vdest_valid_reg[lane] <= q_push_accept[r_bank[lane]][lane];
      end
    end
  end

  always @(posedge clk) begin : p_vdest_bank
    integer lane;

    for (lane = 0; lane < L; lane = lane + 1) begin
      vdest_bank_reg[lane] <= r_bank[lane];
      vdest_slot_reg[lane*QPTR_W+:QPTR_W] <= q_push_slot[r_bank[lane]][lane*QPTR_W+:QPTR_W];
    end
  end

  always @(*) begin : p_q_pop
    integer l;
    integer b;

    for (b = 0; b < L; b = b + 1) begin
      q_pop[b] = q_head_valid[b];
      head_verdict[b] = q_head_verdict[b];
      q_vd_write[b] = 2'b00;
      q_vd_slot[b] = {(2 * QPTR_W) {1'b0}};
      q_vd_data[b] = {(2 * VERDICT_W) {1'b0}};
    end
    for (b = 0; b < L; b = b + 1) begin
      for (l = 0; l < L; l = l + 1) begin
        if (vdest_valid_reg[l] && vdest_bank_reg[l] == b[0]) begin
          if (q_pop[b] && q_head_slot[b] == vdest_slot_reg[l*QPTR_W+:QPTR_W]) begin
            head_verdict[b] = {s_verdict_stride[l*SW+:SW], s_verdict_conf[l], s_verdict_valid[l]};
          end else begin
            q_vd_write[b][l] = 1'b1;
          end
          q_vd_slot[b][l*QPTR_W+:QPTR_W] = vdest_slot_reg[l*QPTR_W+:QPTR_W];
          q_vd_data[b][l*VERDICT_W+:VERDICT_W] = {
            s_verdict_stride[l*SW+:SW], s_verdict_conf[l], s_verdict_valid[l]
          };
        end
      end
    end
  end

  // table read: queue head first, else the oldest record of the bank bypasses
  reg [L-1:0] limbo;
  reg [L-1:0] bypass;
  reg [L-1:0] bypass_lane;
  reg [L-1:0] s1_valid;
  reg [PAYLOAD_W-1:0] s1_payload[0:L-1];
  reg [VERDICT_W-1:0] s1_verdict[0:L-1];
  reg [L-1:0] s1_bypass;
  reg found;

  always @(*) begin : p_limbo
    integer l;
    integer b;

    for (b = 0; b < L; b = b + 1) begin
      limbo[b] = 1'b0;
      for (l = 0; l < L; l = l + 1) begin
        if (q_push_valid[b][l]) begin
          limbo[b] = 1'b1;
        end
      end
      found = 1'b0;
      bypass_lane[b] = 1'b0;
      for (l = L - 1; l >= 0; l = l - 1) begin
        if (s_rec_valid[l] && s_rec_int[l] && s_rec_hash[l*HW] == b[0]) begin
          found = 1'b1;
          bypass_lane[b] = l[0];
        end
      end
      bypass[b] = found && !q_pop[b] && !limbo[b];
      s1_valid[b] = q_pop[b] || bypass[b];
      s1_bypass[b] = bypass[b];
      if (q_pop[b]) begin
        s1_payload[b] = q_head_data[b];
        s1_verdict[b] = head_verdict[b];
      end else begin
        s1_payload[b] = {
          {TW{1'b0}},
          1'b0,
          bypass_lane[b],
          seq_reg,
          s_rec_gen[bypass_lane[b]*GW+:GW],
          s_rec_stamp[bypass_lane[b]*TW+:TW],
          s_rec_funct3[bypass_lane[b]*FW+:FW],
          s_rec_value[bypass_lane[b]*XW+:XW],
          s_rec_va[bypass_lane[b]*VW+:VW],
          s_rec_hash[bypass_lane[b]*HW+:HW]
        };
        s1_verdict[b] = {VERDICT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin : p_r_bypassed
    integer lane;

    if (!rst_n) begin
      r_bypassed_reg <= {L{1'b0}};
    end else begin
      for (lane = 0; lane < L; lane = lane + 1) begin
        r_bypassed_reg[lane] <= bypass[s_rec_hash[lane*HW]] && bypass_lane[s_rec_hash[lane*HW]] == lane[0];
      end
    end
  end

  always @(posedge clk) begin
    bank_bypass_lane_reg <= bypass_lane;
  end

  // banks
  wire [   L-1:0] cnt_allocated;
  wire [ 5*L-1:0] cnt_purge;
  wire [ 3*L-1:0] cnt_recognized;
  wire [ 3*L-1:0] cnt_direct_drop;
  wire [ 3*L-1:0] cnt_flip_drop;
  wire [ 4*L-1:0] cnt_stale;
  wire [   L-1:0] flip_valid;
  wire [L*`MPF_CSEL_IDX_W-1:0] flip_index;

  genvar g;
  generate
    for (g = 0; g < L; g = g + 1) begin : g_bank
      mpf_link_queue #(
          .DEPTH    (`MPF_LINK_QUEUE_DEPTH),
          .PTR_W    (QPTR_W),
          .DATA_W   (PAYLOAD_W),
          .VERDICT_W(VERDICT_W)
      ) u_queue (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (1'b0),
          .push_valid   (q_push_valid[g]),
          .push_data    (q_push_data[g]),
          .push_accept  (q_push_accept[g]),
          .push_slot    (q_push_slot[g]),
          .verdict_write(q_vd_write[g]),
          .verdict_slot (q_vd_slot[g]),
          .verdict_data (q_vd_data[g]),
          .pop          (q_pop[g]),
          .head_valid   (q_head_valid[g]),
          .head_slot    (q_head_slot[g]),
          .head_data    (q_head_data[g]),
          .head_verdict (q_head_verdict[g])
      );

      mpf_link_bank #(
          .BANK (g),
          .SEQ_W(SEQ_W)
      ) u_bank (
          .clk                 (clk),
          .rst_n               (rst_n),
          .ctrl_direct_en      (ctrl_direct_en),
          .ctrl_runahead_en    (ctrl_runahead_en),
          .ctrl_hop_en         (ctrl_hop_en),
          .ctrl_k_limit        (ctrl_k_limit),
          .ctx_switch          (ctx_switch),
          .ctx_gen             (ctx_gen),
          .s1_valid            (s1_valid[g]),
          .s1_bypass           (s1_bypass[g]),
          .s1_hash             (s1_payload[g][P_HASH+:HW]),
          .s1_va               (s1_payload[g][P_VA+:VW]),
          .s1_value            (s1_payload[g][P_VALUE+:XW]),
          .s1_funct3           (s1_payload[g][P_FUNCT3+:FW]),
          .s1_stamp            (s1_payload[g][P_STAMP+:TW]),
          .s1_gen              (s1_payload[g][P_GEN+:GW]),
          .s1_seq              (s1_payload[g][P_SEQ+:SEQ_W]),
          .s1_lane             (s1_payload[g][P_LANE]),
          .s1_self_valid       (s1_payload[g][P_SELF]),
          .s1_self_stamp       (s1_payload[g][P_SELF_STAMP+:TW]),
          .s1_verdict_valid    (s1_verdict[g][0]),
          .s1_verdict_conf     (s1_verdict[g][1]),
          .s1_verdict_stride   (s1_verdict[g][2+:SW]),
          .s2_keep             (is_op[bank_bypass_lane_reg[g]]),
          .s2_bypass_self_valid(r_self[bank_bypass_lane_reg[g]]),
          .s2_bypass_self_stamp(r_obs_stamp_reg[bank_bypass_lane_reg[g]*TW+:TW]),
          .s_verdict_valid     (s_verdict_valid),
          .s_verdict_conf      (s_verdict_conf),
          .s_verdict_stride    (s_verdict_stride),
          .ob_op_valid         (ob_op_valid[g]),
          .ob_op_current       (ob_op_current[g]),
          .ob_op_hash          (ob_op_hash[g*HW+:HW]),
          .ob_op_seq           (ob_op_seq[g*SEQ_W+:SEQ_W]),
          .ob_op_lane          (ob_op_lane[g]),
          .ob_op_group         (ob_op_group[g]),
          .ob_op_stamp         (ob_op_stamp[g*TW+:TW]),
          .ob_cand             (ob_cand[g*(N+1)+:N+1]),
          .ob_sel_valid        (ob_sel_valid[g*S+:S]),
          .ob_sel_cons_hash    (ob_sel_cons_hash[g*S*HW+:S*HW]),
          .ob_sel_va           (ob_sel_va[g*S*VW+:S*VW]),
          .ob_remove           (ob_remove[g*(N+1)+:N+1]),
          .entry_valid         (entry_valid[g]),
          .s_hop_valid         (s_hop_valid),
          .s_hop_index         (s_hop_index),
          .s_cevt_valid        (s_cevt_valid),
          .s_cevt_index        (s_cevt_index),
          .s_cevt_kind         (s_cevt_kind),
          .m_cand_valid        (m_cand_valid[g]),
          .m_cand_va           (m_cand_va[g*VW+:VW]),
          .m_cand_va_ok        (m_cand_va_ok[g]),
          .m_cand_canon        (m_cand_canon[g]),
          .m_cand_null         (m_cand_null[g]),
          .m_cand_pf_id        (m_cand_pf_id[g*`MPF_PF_ID_W+:`MPF_PF_ID_W]),
          .m_cand_gen          (m_cand_gen[g*GW+:GW]),
          .m_alloc_valid       (m_alloc_valid[g]),
          .m_alloc_kind        (m_alloc_kind[g*`MPF_ALLOC_KIND_W+:`MPF_ALLOC_KIND_W]),
          .m_alloc_index       (m_alloc_index[g*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W]),
          .m_alloc_gen         (m_alloc_gen[g*GW+:GW]),
          .m_alloc_va          (m_alloc_va[g*VW+:VW]),
          .m_alloc_va_ok       (m_alloc_va_ok[g]),
          .m_alloc_funct3      (m_alloc_funct3[g*FW+:FW]),
          .m_alloc_slot_valid  (m_alloc_slot_valid[g*S+:S]),
          .m_alloc_slot_self   (m_alloc_slot_self[g*S+:S]),
          .m_alloc_slot_alpha  (m_alloc_slot_alpha[g*S*`MPF_ALPHA_W+:S*`MPF_ALPHA_W]),
          .m_alloc_slot_beta   (m_alloc_slot_beta[g*S*`MPF_BETA_W+:S*`MPF_BETA_W]),
          .m_probe_valid       (m_probe_valid[g]),
          .m_probe_index       (m_probe_index[g*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W]),
          .m_probe_line        (m_probe_line[g*`MPF_VA_LINE_W+:`MPF_VA_LINE_W]),
          .m_probe_offset      (m_probe_offset[g*`MPF_LINE_OFF_W+:`MPF_LINE_OFF_W]),
          .m_probe_gen         (m_probe_gen[g*GW+:GW]),
          .m_ra_valid          (m_ra_valid[g]),
          .m_ra_hash           (m_ra_hash[g*HW+:HW]),
          .m_ra_on             (m_ra_on[g]),
          .m_flip_valid        (flip_valid[g]),
          .m_flip_index        (flip_index[g*`MPF_CSEL_IDX_W+:`MPF_CSEL_IDX_W]),
          .cnt_purge           (cnt_purge[g*5+:5]),
          .cnt_recognized      (cnt_recognized[g*3+:3]),
          .cnt_allocated       (cnt_allocated[g]),
          .cnt_direct_drop     (cnt_direct_drop[g*3+:3]),
          .cnt_flip_drop       (cnt_flip_drop[g*3+:3]),
          .cnt_stale           (cnt_stale[g*4+:4])
      );
    end
  endgenerate

  assign m_csel_flip_valid = flip_valid;
  assign m_csel_flip_index = flip_index;

  // event counts, carried over when a cycle brings more than a field holds
  reg [1:0] queue_drops;
  always @(*) begin : p_queue_drops
    integer l;
    integer b;

    queue_drops = 2'd0;
    for (b = 0; b < L; b = b + 1) begin
      for (l = 0; l < L; l = l + 1) begin
        if (q_push_valid[b][l] && !q_push_accept[b][l]) begin
          queue_drops = queue_drops + 2'd1;
        end
      end
    end
  end

  wire [7:0] purge_inc = {3'd0, cnt_purge[0+:5]} + {3'd0, cnt_purge[5+:5]};
  wire [7:0] recognized_inc = {5'd0, cnt_recognized[0+:3]} + {5'd0, cnt_recognized[3+:3]};
  wire [7:0] direct_inc = {5'd0, cnt_direct_drop[0+:3]} + {5'd0, cnt_direct_drop[3+:3]};
  wire [7:0] flip_inc = {5'd0, cnt_flip_drop[0+:3]} + {5'd0, cnt_flip_drop[3+:3]};
  wire [7:0] stale_inc = {4'd0, cnt_stale[0+:4]} + {4'd0, cnt_stale[4+:4]};
  wire [CW-1:0] purge_out;
  wire [CW-1:0] recognized_out;
  wire [CW-1:0] direct_out;
  wire [CW-1:0] flip_out;
  wire [CW-1:0] stale_out;

  mpf_link_count u_cnt_purge (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (purge_inc),
      .out  (purge_out)
  );

  mpf_link_count u_cnt_recognized (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (recognized_inc),
      .out  (recognized_out)
  );

  mpf_link_count u_cnt_direct (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (direct_inc),
      .out  (direct_out)
  );

  mpf_link_count u_cnt_flip (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (flip_inc),
      .out  (flip_out)
  );

  mpf_link_count u_cnt_stale (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (stale_inc),
      .out  (stale_out)
  );

  wire [CW-1:0] expire_out;
  wire [CW-1:0] superseded_out;

  mpf_link_count u_cnt_expire (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  ({3'd0, ob_expire}),
      .out  (expire_out)
  );

  mpf_link_count u_cnt_superseded (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  ({6'd0, ob_superseded}),
      .out  (superseded_out)
  );

  reg [`MPF_NUM_CNT*CW-1:0] cnt_inc;
  always @(*) begin
    cnt_inc = {(`MPF_NUM_CNT * CW) {1'b0}};
    cnt_inc[`MPF_CNT_DROP_OB_EXPIRE*CW+:CW] = expire_out;
    cnt_inc[`MPF_CNT_OB_SUPERSEDED*CW+:CW] = superseded_out;
    cnt_inc[`MPF_CNT_DROP_OB_PURGE*CW+:CW] = purge_out;
    cnt_inc[`MPF_CNT_DROP_LINK_QUEUE*CW+:CW] = {1'b0, queue_drops};
    cnt_inc[`MPF_CNT_OBS_RECOGNIZED*CW+:CW] = recognized_out;
    cnt_inc[`MPF_CNT_LINKS_ALLOCATED*CW+:CW] = {
      1'b0, {1'b0, cnt_allocated[0]} + {1'b0, cnt_allocated[1]}
    };
    cnt_inc[`MPF_CNT_DROP_QUEUE_DIRECT*CW+:CW] = direct_out;
    cnt_inc[`MPF_CNT_DROP_FLIP*CW+:CW] = flip_out;
    cnt_inc[`MPF_CNT_DROP_STALE*CW+:CW] = stale_out;
  end
  assign m_cnt_inc = cnt_inc;

endmodule
