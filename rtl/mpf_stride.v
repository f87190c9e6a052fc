`include "mpf_defs.vh"

module mpf_stride (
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

    // run-ahead notices from the link banks
    input wire [            `MPF_REC_LANES-1:0] s_ra_valid,
    input wire [`MPF_REC_LANES*`MPF_HASH_W-1:0] s_ra_hash,
    input wire [            `MPF_REC_LANES-1:0] s_ra_on,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  localparam integer LANES = `MPF_REC_LANES;
  localparam integer SETS = `MPF_STRIDE_SETS;
  localparam integer SET_W = `MPF_STRIDE_SET_W;
  localparam integer WAYS = `MPF_STRIDE_WAYS;
  localparam integer WAY_W = `MPF_STRIDE_WAY_W;
  localparam integer ENTRIES = SETS * WAYS;
  localparam integer TAG_W = `MPF_STRIDE_TAG_W;
  localparam integer HASH_W = `MPF_HASH_W;
  localparam integer LAST_W = `MPF_STRIDE_LAST_W;
  localparam integer STRIDE_W = `MPF_STRIDE_W;
  localparam integer DIFF_W = STRIDE_W + 1;
  localparam integer Q_W = `MPF_Q_W;
  localparam integer D_W = `MPF_D_W;
  localparam integer VA_W = `MPF_VA_W;
  localparam integer GEN_W = `MPF_GEN_W;
  localparam integer CNT_W = `MPF_CNT_INC_W;

  // entry: Q, stride, last va, tag, eligible bit, D (from bit 0)
  localparam integer Q_LSB = 0;
  localparam integer STRIDE_LSB = Q_LSB + Q_W;
  localparam integer LAST_LSB = STRIDE_LSB + STRIDE_W;
  localparam integer TAG_LSB = LAST_LSB + LAST_W;
  localparam integer ENTRY_W = TAG_LSB + TAG_W + 1 + D_W;

  // one bit per pair of ways, see mpf_stride_update
  localparam integer RECENCY_W = 6;
  localparam [RECENCY_W-1:0] RECENCY_RESET = {RECENCY_W{1'b1}};

  // set word: entries, valid bits, recency, run-ahead flags
  localparam integer VALID_LSB = WAYS * ENTRY_W;
  localparam integer RECENCY_LSB = VALID_LSB + WAYS;
  localparam integer FLAG_LSB = RECENCY_LSB + RECENCY_W;
  localparam integer SET_WORD_W = FLAG_LSB + WAYS;
  localparam integer TAG_WORD_W = WAYS * (TAG_W + 1);

  // The enable is applied at translation, where the drop is counted. Every
  // record trains, and the table outlives a context switch because
  // candidates carry their record's generation.
  wire unused_inputs;

  assign unused_inputs = &{1'b0, ctrl_stride_en, ctx_switch, ctx_gen, s_rec_int};

  // table
  reg [ENTRIES*ENTRY_W-1:0] entry_reg;
  reg [ENTRIES-1:0] valid_reg;
  reg [SETS*RECENCY_W-1:0] recency_reg;
  reg [ENTRIES-1:0] flag_reg;

  wire [SETS*SET_WORD_W-1:0] set_data;
  wire [SETS*TAG_WORD_W-1:0] tag_data;

  genvar set_index;
  genvar way_index;
  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_set_data
      assign set_data[set_index*SET_WORD_W+:SET_WORD_W] = {
        flag_reg[set_index*WAYS+:WAYS],
        recency_reg[set_index*RECENCY_W+:RECENCY_W],
        valid_reg[set_index*WAYS+:WAYS],
        entry_reg[set_index*WAYS*ENTRY_W+:WAYS*ENTRY_W]
      };
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_tag_data
        assign tag_data[(set_index*WAYS+way_index)*(TAG_W+1)+:TAG_W+1] = {
          valid_reg[set_index*WAYS+way_index],
          entry_reg[(set_index*WAYS+way_index)*ENTRY_W+TAG_LSB+:TAG_W]
        };
      end
    end
  endgenerate

  // update stage registers (filled by the read stage)
  reg [LANES-1:0] rd_valid_reg;
  reg [LANES*HASH_W-1:0] rd_hash_reg;
  reg [LANES*VA_W-1:0] rd_va_reg;
  reg [LANES*GEN_W-1:0] rd_gen_reg;
  reg [LANES*WAYS*ENTRY_W-1:0] rd_entry_reg;
  reg [LANES*WAYS-1:0] rd_from_record_reg;
  reg [LANES*WAYS-1:0] rd_flag_reg;
  reg [LANES*RECENCY_W-1:0] rd_recency_reg;
  reg [LANES*WAYS-1:0] rd_hit_reg;
  reg [LANES*WAYS-1:0] rd_match_reg;
  reg [LANES*DIFF_W-1:0] rd_forward_reg;
  reg rd_same_set_reg;
  reg rd_same_hash_reg;

  // write stage registers
  reg [LANES-1:0] wr_valid_reg;
  reg [LANES*SET_W-1:0] wr_set_reg;
  reg [LANES*WAY_W-1:0] wr_way_reg;
  reg [LANES*ENTRY_W-1:0] wr_entry_reg;
  reg [LANES*RECENCY_W-1:0] wr_recency_reg;
  reg [LANES-1:0] wr_alloc_reg;
  reg [LANES*HASH_W-1:0] wr_hash_reg;

  // read stage: set of each lane, with the write stage merged in
  wire [SET_WORD_W-1:0] read_word[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_read
      mpf_stride_read #(
          .WIDTH(SET_WORD_W)
      ) u_read (
          .data(set_data),
          .set (s_rec_hash[lane*HASH_W+:SET_W]),
          .word(read_word[lane])
      );
    end
  endgenerate

  reg [WAYS*ENTRY_W-1:0] image_entry[0:LANES-1];
  reg [WAYS-1:0] image_valid[0:LANES-1];
  reg [WAYS-1:0] image_from_record[0:LANES-1];
  reg [WAYS-1:0] image_flag[0:LANES-1];
  reg [RECENCY_W-1:0] image_recency[0:LANES-1];
  reg [WAYS-1:0] image_hit[0:LANES-1];
  wire [WAYS-1:0] image_match[0:LANES-1];

  always @* begin : p_merge
    integer l;
    integer w;
    integer k;
    reg [SET_W-1:0] set;

    for (l = 0; l < LANES; l = l + 1) begin
      set = s_rec_hash[l*HASH_W+:SET_W];
      image_entry[l] = read_word[l][0+:WAYS*ENTRY_W];
      image_valid[l] = read_word[l][VALID_LSB+:WAYS];
      image_recency[l] = read_word[l][RECENCY_LSB+:RECENCY_W];
      image_flag[l] = read_word[l][FLAG_LSB+:WAYS];
      image_from_record[l] = {WAYS{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        if (wr_valid_reg[k] && wr_set_reg[k*SET_W+:SET_W] == set) begin
          image_recency[l] = wr_recency_reg[k*RECENCY_W+:RECENCY_W];
        end
        for (w = 0; w < WAYS; w = w + 1) begin
          if (wr_valid_reg[k] && wr_set_reg[k*SET_W+:SET_W] == set &&
              wr_way_reg[k*WAY_W+:WAY_W] == w[WAY_W-1:0]) begin
            image_entry[l][w*ENTRY_W+:ENTRY_W] = wr_entry_reg[k*ENTRY_W+:ENTRY_W];
            image_valid[l][w] = 1'b1;
            image_from_record[l][w] = 1'b1;
            image_flag[l][w] = image_flag[l][w] && !wr_alloc_reg[k];
          end
        end
      end
      for (w = 0; w < WAYS; w = w + 1) begin
        image_hit[l][w] = image_valid[l][w] &&
            (image_entry[l][w*ENTRY_W+TAG_LSB+:TAG_W] == s_rec_hash[l*HASH_W+SET_W+:TAG_W]);
      end
    end
  end

  // the match of a way read from the table; a merged way takes the
  // forwarded difference in the update stage instead
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_match
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_way_match
        mpf_stride_match u_match (
            .va    (s_rec_va[lane*VA_W+:LAST_W]),
            .last  (read_word[lane][way_index*ENTRY_W+LAST_LSB+:LAST_W]),
            .stride(read_word[lane][way_index*ENTRY_W+STRIDE_LSB+:STRIDE_W]),
            .match (image_match[lane][way_index])
        );
      end
    end
  endgenerate

  // difference against the newest older record of the same hash still in
  // flight: lane 0 of this cycle, then the update stage, then the write stage
  reg  [LAST_W-1:0] forward_last[0:LANES-1];
  wire [DIFF_W-1:0] forward_diff[0:LANES-1];

  always @* begin : p_forward
    integer l;
    integer k;
    reg [HASH_W-1:0] hash;

    for (l = 0; l < LANES; l = l + 1) begin
      hash = s_rec_hash[l*HASH_W+:HASH_W];
      forward_last[l] = {LAST_W{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        if (wr_valid_reg[k] && wr_hash_reg[k*HASH_W+:HASH_W] == hash) begin
          forward_last[l] = wr_entry_reg[k*ENTRY_W+LAST_LSB+:LAST_W];
        end
      end
      for (k = 0; k < LANES; k = k + 1) begin
        if (rd_valid_reg[k] && rd_hash_reg[k*HASH_W+:HASH_W] == hash) begin
          forward_last[l] = rd_va_reg[k*VA_W+:LAST_W];
        end
      end
      if (l == 1 && s_rec_valid[0] && s_rec_hash[0+:HASH_W] == hash) begin
        forward_last[l] = s_rec_va[0+:LAST_W];
      end
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_forward
      mpf_stride_diff u_diff (
          .va  (s_rec_va[lane*VA_W+:LAST_W]),
          .last(forward_last[lane]),
          .diff(forward_diff[lane])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= {LANES{1'b0}};
    end else begin
      rd_valid_reg <= s_rec_valid;
    end
  end

  always @(posedge clk) begin : p_read_stage
    integer l;

    rd_hash_reg <= s_rec_hash;
    rd_va_reg   <= s_rec_va;
    rd_gen_reg  <= s_rec_gen;
    for (l = 0; l < LANES; l = l + 1) begin
      rd_entry_reg[l*WAYS*ENTRY_W+:WAYS*ENTRY_W] <= image_entry[l];
      rd_from_record_reg[l*WAYS+:WAYS] <= image_from_record[l];
      rd_flag_reg[l*WAYS+:WAYS] <= image_flag[l];
      rd_recency_reg[l*RECENCY_W+:RECENCY_W] <= image_recency[l];
      rd_hit_reg[l*WAYS+:WAYS] <= image_hit[l];
      rd_match_reg[l*WAYS+:WAYS] <= image_match[l];
      rd_forward_reg[l*DIFF_W+:DIFF_W] <= forward_diff[l];
    end
    rd_same_set_reg  <= (s_rec_hash[0+:SET_W] == s_rec_hash[HASH_W+:SET_W]);
    rd_same_hash_reg <= (s_rec_hash[0+:HASH_W] == s_rec_hash[HASH_W+:HASH_W]);
  end

  // update stage
  wire [LANES-1:0] up_hit;
  wire [LANES*WAY_W-1:0] up_way;
  wire [LANES*ENTRY_W-1:0] up_entry;
  wire [LANES*RECENCY_W-1:0] up_recency;
  wire [LANES-1:0] up_conf;
  wire [LANES*STRIDE_W-1:0] up_stride;
  wire [LANES-1:0] up_eligible;
  wire [LANES-1:0] up_line_check;
  reg [LANES*LAST_W-1:0] up_va;

  always @* begin : p_up_va
    integer l;

    for (l = 0; l < LANES; l = l + 1) begin
      up_va[l*LAST_W+:LAST_W] = rd_va_reg[l*VA_W+:LAST_W];
    end
  end

  mpf_stride_update #(
      .ENTRY_W  (ENTRY_W),
      .RECENCY_W(RECENCY_W)
  ) u_update (
      .ctrl_d        (ctrl_d),
      .rd_valid      (rd_valid_reg),
      .rd_hash       (rd_hash_reg),
      .rd_va         (up_va),
      .rd_entry      (rd_entry_reg),
      .rd_from_record(rd_from_record_reg),
      .rd_flag       (rd_flag_reg),
      .rd_recency    (rd_recency_reg),
      .rd_hit        (rd_hit_reg),
      .rd_match      (rd_match_reg),
      .rd_forward    (rd_forward_reg),
      .rd_same_set   (rd_same_set_reg),
      .rd_same_hash  (rd_same_hash_reg),
      .wr_valid      (wr_valid_reg),
      .wr_set        (wr_set_reg),
      .wr_way        (wr_way_reg),
      .wr_entry      (wr_entry_reg),
      .wr_recency    (wr_recency_reg),
      .wr_alloc      (wr_alloc_reg),
      .hit           (up_hit),
      .way           (up_way),
      .entry         (up_entry),
      .recency       (up_recency),
      .conf          (up_conf),
      .verdict_stride(up_stride),
      .eligible      (up_eligible),
      .line_check    (up_line_check)
  );

  reg [LANES-1:0] verdict_valid_reg;
  reg [LANES-1:0] verdict_conf_reg;
  reg [LANES*STRIDE_W-1:0] verdict_stride_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= {LANES{1'b0}};
      verdict_valid_reg <= {LANES{1'b0}};
      verdict_conf_reg <= {LANES{1'b0}};
    end else begin
      wr_valid_reg <= rd_valid_reg;
      verdict_valid_reg <= rd_valid_reg;
      verdict_conf_reg <= up_conf & rd_valid_reg;
    end
  end

  always @(posedge clk) begin : p_write_stage
    integer l;

    for (l = 0; l < LANES; l = l + 1) begin
      wr_set_reg[l*SET_W+:SET_W] <= rd_hash_reg[l*HASH_W+:SET_W];
    end
    wr_way_reg <= up_way;
    wr_entry_reg <= up_entry;
    wr_recency_reg <= up_recency;
    wr_alloc_reg <= ~up_hit;
    wr_hash_reg <= rd_hash_reg;
    verdict_stride_reg <= up_stride;
  end

  // run-ahead notices, looked up in the table one cycle later
  reg [LANES-1:0] ra_valid_reg;
  reg [LANES*HASH_W-1:0] ra_hash_reg;
  reg [LANES-1:0] ra_on_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ra_valid_reg <= {LANES{1'b0}};
    end else begin
      ra_valid_reg <= s_ra_valid;
    end
  end

  always @(posedge clk) begin
    ra_hash_reg <= s_ra_hash;
    ra_on_reg   <= s_ra_on;
  end

  wire [TAG_WORD_W-1:0] notice_word[0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_notice
      mpf_stride_read #(
          .WIDTH(TAG_WORD_W)
      ) u_read (
          .data(tag_data),
          .set (ra_hash_reg[lane*HASH_W+:SET_W]),
          .word(notice_word[lane])
      );
    end
  endgenerate

  reg [LANES-1:0] notice_hit;
  reg [WAY_W-1:0] notice_way [0:LANES-1];

  always @* begin : p_notice
    integer l;
    integer w;
    reg [TAG_W:0] slot;

    for (l = 0; l < LANES; l = l + 1) begin
      notice_hit[l] = 1'b0;
      notice_way[l] = {WAY_W{1'b0}};
      for (w = 0; w < WAYS; w = w + 1) begin
        slot = notice_word[l][w*(TAG_W+1)+:TAG_W+1];
        if (ra_valid_reg[l] && slot[TAG_W] &&
            slot[TAG_W-1:0] == ra_hash_reg[l*HASH_W+SET_W+:TAG_W]) begin
          notice_hit[l] = 1'b1;
          notice_way[l] = w[WAY_W-1:0];
        end
      end
    end
  end

  // table writes: notices, then the write stage in lane order, so that an
  // allocation clears a flag set in the same cycle
  always @(posedge clk) begin : p_table
    integer e;
    integer s;
    integer l;

    for (e = 0; e < ENTRIES; e = e + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (wr_valid_reg[l] && {wr_set_reg[l*SET_W+:SET_W], wr_way_reg[l*WAY_W+:WAY_W]} == e[SET_W+WAY_W-1:0]) begin
          entry_reg[e*ENTRY_W+:ENTRY_W] <= wr_entry_reg[l*ENTRY_W+:ENTRY_W];
        end
      end
    end

    if (!rst_n) begin
      valid_reg   <= {ENTRIES{1'b0}};
      flag_reg    <= {ENTRIES{1'b0}};
      recency_reg <= {SETS{RECENCY_RESET}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        for (l = 0; l < LANES; l = l + 1) begin
          if (notice_hit[l] && {ra_hash_reg[l*HASH_W+:SET_W], notice_way[l]} == e[SET_W+WAY_W-1:0]) begin
            flag_reg[e] <= ra_on_reg[l];
          end
        end
        for (l = 0; l < LANES; l = l + 1) begin
          if (wr_valid_reg[l] && {wr_set_reg[l*SET_W+:SET_W], wr_way_reg[l*WAY_W+:WAY_W]} == e[SET_W+WAY_W-1:0]) begin
            valid_reg[e] <= 1'b1;
            if (wr_alloc_reg[l]) begin
              flag_reg[e] <= 1'b0;
            end
          end
        end
      end
      for (s = 0; s < SETS; s = s + 1) begin
        for (l = 0; l < LANES; l = l + 1) begin
          if (wr_valid_reg[l] && wr_set_reg[l*SET_W+:SET_W] == s[SET_W-1:0]) begin
            recency_reg[s*RECENCY_W+:RECENCY_W] <= wr_recency_reg[l*RECENCY_W+:RECENCY_W];
          end
        end
      end
    end
  end

  // candidates
  reg [LANES*WAY_W-1:0] cand_way;
  reg [LANES*SET_W-1:0] cand_set;
  wire [1:0] cand_drop_count;

  always @* begin : p_cand
    integer l;

    for (l = 0; l < LANES; l = l + 1) begin
      cand_set[l*SET_W+:SET_W] = rd_hash_reg[l*HASH_W+:SET_W];
    end
    cand_way = up_way;
  end

  mpf_stride_cand u_cand (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl_d      (ctrl_d),
      .s_valid     (up_eligible & rd_valid_reg),
      .s_check     (up_line_check),
      .s_va        (rd_va_reg),
      .s_stride    (up_stride),
      .s_set       (cand_set),
      .s_way       (cand_way),
      .s_gen       (rd_gen_reg),
      .m_cand_valid(m_cand_valid),
      .m_cand_va   (m_cand_va),
      .m_cand_va_ok(m_cand_va_ok),
      .m_cand_pf_id(m_cand_pf_id),
      .m_cand_gen  (m_cand_gen),
      .m_drop_count(cand_drop_count)
  );

  assign m_verdict_valid  = verdict_valid_reg;
  assign m_verdict_conf   = verdict_conf_reg;
  assign m_verdict_stride = verdict_stride_reg;

  reg [`MPF_NUM_CNT*CNT_W-1:0] cnt_inc;

  always @* begin
    cnt_inc = {(`MPF_NUM_CNT * CNT_W) {1'b0}};
    cnt_inc[`MPF_CNT_DROP_QUEUE_STRIDE*CNT_W+:CNT_W] = {1'b0, cand_drop_count};
  end

  assign m_cnt_inc = cnt_inc;

endmodule
