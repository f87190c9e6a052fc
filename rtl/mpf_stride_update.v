`include "mpf_defs.vh"

module mpf_stride_update #(
    parameter integer ENTRY_W   = 90,
    parameter integer RECENCY_W = 6
) (
    input wire [`MPF_D_W-1:0] ctrl_d,

    // read stage, per lane
    input wire [                         `MPF_REC_LANES-1:0] rd_valid,
    input wire [             `MPF_REC_LANES*`MPF_HASH_W-1:0] rd_hash,
    input wire [      `MPF_REC_LANES*`MPF_STRIDE_LAST_W-1:0] rd_va,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_WAYS*ENTRY_W-1:0] rd_entry,
    input wire [        `MPF_REC_LANES*`MPF_STRIDE_WAYS-1:0] rd_from_record,
    input wire [        `MPF_REC_LANES*`MPF_STRIDE_WAYS-1:0] rd_flag,
    input wire [               `MPF_REC_LANES*RECENCY_W-1:0] rd_recency,
    input wire [        `MPF_REC_LANES*`MPF_STRIDE_WAYS-1:0] rd_hit,
    input wire [        `MPF_REC_LANES*`MPF_STRIDE_WAYS-1:0] rd_match,
    input wire [       `MPF_REC_LANES*(`MPF_STRIDE_W+1)-1:0] rd_forward,
    input wire                                               rd_same_set,
    input wire                                               rd_same_hash,

    // write stage
    input wire [                  `MPF_REC_LANES-1:0] wr_valid,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_SET_W-1:0] wr_set,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_WAY_W-1:0] wr_way,
    input wire [          `MPF_REC_LANES*ENTRY_W-1:0] wr_entry,
    input wire [        `MPF_REC_LANES*RECENCY_W-1:0] wr_recency,
    input wire [                  `MPF_REC_LANES-1:0] wr_alloc,

    // results
    output reg [                  `MPF_REC_LANES-1:0] hit,
    output reg [`MPF_REC_LANES*`MPF_STRIDE_WAY_W-1:0] way,
    output reg [          `MPF_REC_LANES*ENTRY_W-1:0] entry,
    output reg [        `MPF_REC_LANES*RECENCY_W-1:0] recency,
    output reg [                  `MPF_REC_LANES-1:0] conf,
    output reg [    `MPF_REC_LANES*`MPF_STRIDE_W-1:0] verdict_stride,
    output reg [                  `MPF_REC_LANES-1:0] eligible,
    output reg [                  `MPF_REC_LANES-1:0] line_check
);

  localparam integer LANES = `MPF_REC_LANES;
  localparam integer WAYS = `MPF_STRIDE_WAYS;
  localparam integer WAY_W = `MPF_STRIDE_WAY_W;
  localparam integer SET_W = `MPF_STRIDE_SET_W;
  localparam integer TAG_W = `MPF_STRIDE_TAG_W;
  localparam integer HASH_W = `MPF_HASH_W;
  localparam integer LAST_W = `MPF_STRIDE_LAST_W;
  localparam integer STRIDE_W = `MPF_STRIDE_W;
  localparam integer DIFF_W = STRIDE_W + 1;
  localparam integer Q_W = `MPF_Q_W;
  localparam integer D_W = `MPF_D_W;

  // entry fields
  localparam integer Q_LSB = 0;
  localparam integer STRIDE_LSB = Q_LSB + Q_W;
  localparam integer LAST_LSB = STRIDE_LSB + STRIDE_W;
  localparam integer TAG_LSB = LAST_LSB + LAST_W;
  localparam integer ELIGIBLE_BIT = TAG_LSB + TAG_W;
  localparam integer D_LSB = ELIGIBLE_BIT + 1;

  localparam [Q_W-1:0] Q_MAX = {Q_W{1'b1}};

  function automatic [WAY_W-1:0] oldest_way(input [RECENCY_W-1:0] order);
    begin
      if (order[0] && order[1] && order[2]) begin
        oldest_way = 2'd0;
      end else if (!order[0] && order[3] && order[4]) begin
        oldest_way = 2'd1;
      end else if (!order[1] && !order[3] && order[5]) begin
        oldest_way = 2'd2;
      end else begin
        oldest_way = 2'd3;
      end
    end
  endfunction

  // bit set when the lower way of the pair is the less recent one
  function automatic [RECENCY_W-1:0] touch(input [RECENCY_W-1:0] order, input [WAY_W-1:0] used);
    begin
      touch = order;
      case (used)
        2'd0: begin
          touch[0] = 1'b0;
          touch[1] = 1'b0;
          touch[2] = 1'b0;
        end
        2'd1: begin
          touch[0] = 1'b1;
          touch[3] = 1'b0;
          touch[4] = 1'b0;
        end
        2'd2: begin
          touch[1] = 1'b1;
          touch[3] = 1'b1;
          touch[5] = 1'b0;
        end
        default: begin
          touch[2] = 1'b1;
          touch[4] = 1'b1;
          touch[5] = 1'b1;
        end
      endcase
    end
  endfunction

  function automatic [Q_W-1:0] q_step(input [Q_W-1:0] q, input up);
    begin
      if (up) begin
        q_step = (q == Q_MAX) ? q : q + 1'b1;
      end else begin
        q_step = (q == {Q_W{1'b0}}) ? q : q - 1'b1;
      end
    end
  endfunction

  // difference against the last va of the way hit in the read image
  reg  [LAST_W-1:0] image_last[0:LANES-1];
  wire [DIFF_W-1:0] image_diff[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_diff
      mpf_stride_diff u_diff (
          .va  (rd_va[lane*LAST_W+:LAST_W]),
          .last(image_last[lane]),
          .diff(image_diff[lane])
      );
    end
  endgenerate

  always @* begin : p_image_last
    integer l;
    integer w;

    for (l = 0; l < LANES; l = l + 1) begin
      image_last[l] = {LAST_W{1'b0}};
      for (w = 0; w < WAYS; w = w + 1) begin
        if (rd_hit[l*WAYS+w] && !rd_from_record[l*WAYS+w]) begin
          image_last[l] = image_last[l] | rd_entry[(l*WAYS+w)*ENTRY_W+LAST_LSB+:LAST_W];
        end
      end
    end
  end

  // ways of each lane with the write stage laid over the read image
  reg [ENTRY_W-1:0] way_entry[0:LANES*WAYS-1];
  reg [LANES*WAYS-1:0] way_hit;
  reg [LANES*WAYS-1:0] way_match;
  reg [LANES*WAYS-1:0] way_flag;
  reg [LANES*WAYS-1:0] way_from_record;
  reg [RECENCY_W-1:0] order[0:LANES-1];

  reg [SET_W-1:0] set[0:LANES-1];
  reg [TAG_W-1:0] tag[0:LANES-1];
  reg [DIFF_W-1:0] forward[0:LANES-1];

  always @* begin : p_overlay
    integer l;
    integer w;
    integer k;
    integer source;
    reg [STRIDE_W-1:0] way_stride;

    for (l = 0; l < LANES; l = l + 1) begin
      set[l] = rd_hash[l*HASH_W+:SET_W];
      tag[l] = rd_hash[l*HASH_W+SET_W+:TAG_W];
      forward[l] = rd_forward[l*DIFF_W+:DIFF_W];
      order[l] = rd_recency[l*RECENCY_W+:RECENCY_W];
      for (k = 0; k < LANES; k = k + 1) begin
        if (wr_valid[k] && wr_set[k*SET_W+:SET_W] == set[l]) begin
          order[l] = wr_recency[k*RECENCY_W+:RECENCY_W];
        end
      end

      for (w = 0; w < WAYS; w = w + 1) begin
        source = l * WAYS + w;
        way_entry[source] = rd_entry[source*ENTRY_W+:ENTRY_W];
        way_hit[source] = rd_hit[source];
        way_flag[source] = rd_flag[source];
        way_from_record[source] = rd_from_record[source];
        for (k = 0; k < LANES; k = k + 1) begin
          if (wr_valid[k] && wr_set[k*SET_W+:SET_W] == set[l] &&
              wr_way[k*WAY_W+:WAY_W] == w[WAY_W-1:0]) begin
            way_entry[source] = wr_entry[k*ENTRY_W+:ENTRY_W];
            way_hit[source] = (wr_entry[k*ENTRY_W+TAG_LSB+:TAG_W] == tag[l]);
            way_flag[source] = way_flag[source] && !wr_alloc[k];
            way_from_record[source] = 1'b1;
          end
        end

        // a way written by a record in flight was written by the newest
        // record of the same hash, against which the read stage formed the
        // difference
        way_stride = way_entry[source][STRIDE_LSB+:STRIDE_W];
        if (way_from_record[source]) begin
          way_match[source] = forward[l][STRIDE_W] && (forward[l][STRIDE_W-1:0] == way_stride);
        end else begin
          way_match[source] = rd_match[source];
        end
      end
    end
  end

  // lane 0
  reg hit_0;
  reg [WAY_W-1:0] hit_way_0;
  reg [WAY_W-1:0] way_0;
  reg [ENTRY_W-1:0] old_0;
  reg match_0;
  reg flag_0;
  reg from_record_0;
  reg [STRIDE_W-1:0] diff_0;
  reg [Q_W-1:0] q_0;
  reg [STRIDE_W-1:0] stride_0;
  reg keep_0;
  reg [Q_W-1:0] new_q_0;
  reg [STRIDE_W-1:0] new_stride_0;
  reg conf_0;
  reg eligible_0;
  reg [RECENCY_W-1:0] new_order_0;

  always @* begin : p_lane_0
    integer w;

    hit_0 = 1'b0;
    hit_way_0 = {WAY_W{1'b0}};
    old_0 = {ENTRY_W{1'b0}};
    match_0 = 1'b0;
    flag_0 = 1'b0;
    from_record_0 = 1'b0;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (way_hit[w]) begin
        hit_0 = 1'b1;
        hit_way_0 = hit_way_0 | w[WAY_W-1:0];
        old_0 = old_0 | way_entry[w];
        match_0 = match_0 | way_match[w];
        flag_0 = flag_0 | way_flag[w];
        from_record_0 = from_record_0 | way_from_record[w];
      end
    end
    // every field of old_0 is zero on a miss
    way_0 = hit_0 ? hit_way_0 : oldest_way(order[0]);
    new_order_0 = touch(order[0], way_0);

    diff_0 = from_record_0 ? forward[0][STRIDE_W-1:0] : image_diff[0][STRIDE_W-1:0];
    q_0 = old_0[Q_LSB+:Q_W];
    stride_0 = old_0[STRIDE_LSB+:STRIDE_W];
    keep_0 = match_0 || (q_0 == Q_MAX);
    if (hit_0) begin
      new_q_0 = q_step(q_0, match_0);
      new_stride_0 = keep_0 ? stride_0 : diff_0;
    end else begin
      new_q_0 = {Q_W{1'b0}};
      new_stride_0 = {STRIDE_W{1'b0}};
    end
    conf_0 = rd_valid[0] && q_0[Q_W-1] && match_0 && (stride_0 != {STRIDE_W{1'b0}});
    eligible_0 = conf_0 && !flag_0;
  end

  // lane 1: the ways of the write stage, then lane 0's way when both lanes
  // are in one set
  wire pair_set = rd_valid[0] && rd_same_set;
  wire pair_hash = rd_valid[0] && rd_same_hash;

  reg hit_1;
  reg [WAY_W-1:0] hit_way_1;
  reg [WAY_W-1:0] way_1;
  reg [ENTRY_W-1:0] old_1;
  reg match_1;
  reg flag_1;
  reg from_record_1;
  reg [STRIDE_W-1:0] diff_1;
  reg [Q_W-1:0] q_1;
  reg [STRIDE_W-1:0] stride_1;
  reg [Q_W-1:0] new_q_1;
  reg [STRIDE_W-1:0] new_stride_1;
  reg conf_1;
  reg eligible_1;
  reg line_check_1;
  reg [RECENCY_W-1:0] order_1;
  reg [RECENCY_W-1:0] new_order_1;
  reg same_as_new_0;
  reg same_as_old_0;

  always @* begin : p_lane_1
    integer w;

    // a way that lane 0 allocated is lost to lane 1
    hit_1 = 1'b0;
    hit_way_1 = {WAY_W{1'b0}};
    old_1 = {ENTRY_W{1'b0}};
    match_1 = 1'b0;
    flag_1 = 1'b0;
    from_record_1 = 1'b0;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (way_hit[WAYS+w] && !(pair_set && way_0 == w[WAY_W-1:0])) begin
        hit_1 = 1'b1;
        hit_way_1 = hit_way_1 | w[WAY_W-1:0];
        old_1 = old_1 | way_entry[WAYS+w];
        match_1 = match_1 | way_match[WAYS+w];
        flag_1 = flag_1 | way_flag[WAYS+w];
        from_record_1 = from_record_1 | way_from_record[WAYS+w];
      end
    end
    order_1 = pair_set ? new_order_0 : order[1];
    diff_1 = from_record_1 ? forward[1][STRIDE_W-1:0] : image_diff[1][STRIDE_W-1:0];
    q_1 = old_1[Q_LSB+:Q_W];
    stride_1 = old_1[STRIDE_LSB+:STRIDE_W];
    conf_1 = rd_valid[1] && q_1[Q_W-1] && match_1 && (stride_1 != {STRIDE_W{1'b0}});
    eligible_1 = conf_1 && !flag_1;
    line_check_1 = old_1[ELIGIBLE_BIT] && (old_1[D_LSB+:D_W] == ctrl_d);

    // Same PC on both lanes: lane 1 starts from lane 0's result, and its
    // difference was formed against lane 0's va. A stride change by lane 0
    // leaves Q below 2, so the verdict only needs the old stride.
    same_as_old_0 = forward[1][STRIDE_W] && (forward[1][STRIDE_W-1:0] == stride_0);
    same_as_new_0 = forward[1][STRIDE_W] && (forward[1][STRIDE_W-1:0] == diff_0);
    if (pair_hash) begin
      hit_1 = 1'b1;
      old_1 = {ENTRY_W{1'b0}};
      q_1 = new_q_0;
      stride_1 = new_stride_0;
      match_1 = keep_0 ? same_as_old_0 : hit_0 ? same_as_new_0 :
          forward[1][STRIDE_W] && (forward[1][STRIDE_W-1:0] == {STRIDE_W{1'b0}});
      flag_1 = flag_0;
      diff_1 = forward[1][STRIDE_W-1:0];
      conf_1 = rd_valid[1] && keep_0 && new_q_0[Q_W-1] && same_as_old_0 &&
          (stride_0 != {STRIDE_W{1'b0}});
      eligible_1 = conf_1 && !flag_1;
      line_check_1 = eligible_0;
    end

    way_1 = pair_hash ? way_0 : hit_1 ? hit_way_1 : oldest_way(order_1);
    new_order_1 = touch(order_1, way_1);
    if (hit_1) begin
      new_q_1 = q_step(q_1, match_1);
      new_stride_1 = (match_1 || q_1 == Q_MAX) ? stride_1 : diff_1;
    end else begin
      new_q_1 = {Q_W{1'b0}};
      new_stride_1 = {STRIDE_W{1'b0}};
    end
  end

  // results
  always @* begin
    hit = {hit_1, hit_0};
    way = {way_1, way_0};
    recency = {new_order_1, new_order_0};
    conf = {conf_1, conf_0};
    verdict_stride = {stride_1, stride_0};
    eligible = {eligible_1, eligible_0};
    line_check = {line_check_1, old_0[ELIGIBLE_BIT] && (old_0[D_LSB+:D_W] == ctrl_d)};
    entry = {
      ctrl_d,
      eligible_1,
      tag[1],
      rd_va[LAST_W+:LAST_W],
      new_stride_1,
      new_q_1,
      ctrl_d,
      eligible_0,
      tag[0],
      rd_va[0+:LAST_W],
      new_stride_0,
      new_q_0
    };
  end

endmodule
