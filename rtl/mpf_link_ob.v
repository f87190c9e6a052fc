`include "mpf_defs.vh"

module mpf_link_ob #(
    parameter integer SEQ_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire ctx_switch,
    input wire [SEQ_W-1:0] seq,

    // registered observations of the group one cycle past its DT cycle
    input wire [             `MPF_REC_LANES-1:0] stg_valid,
    input wire [ `MPF_REC_LANES*`MPF_HASH_W-1:0] stg_prod_hash,
    input wire [`MPF_REC_LANES*`MPF_STAMP_W-1:0] stg_prod_stamp,
    input wire [ `MPF_REC_LANES*`MPF_HASH_W-1:0] stg_cons_hash,
    input wire [   `MPF_REC_LANES*`MPF_VA_W-1:0] stg_va,
    input wire [                      SEQ_W-1:0] stg_seq,

    // producer test for the records of the same group
    input  wire [`MPF_REC_LANES*`MPF_HASH_W-1:0] look_hash,
    output wire [            `MPF_REC_LANES-1:0] look_has,
    input  wire [            `MPF_REC_LANES-1:0] look_queued,

    // selection for the op in each bank's second stage
    input  wire [                            `MPF_REC_LANES-1:0] op_valid,
    input  wire [                            `MPF_REC_LANES-1:0] op_current,
    input  wire [                `MPF_REC_LANES*`MPF_HASH_W-1:0] op_hash,
    input  wire [                      `MPF_REC_LANES*SEQ_W-1:0] op_seq,
    input  wire [                            `MPF_REC_LANES-1:0] op_lane,
    input  wire [                            `MPF_REC_LANES-1:0] op_group,
    input  wire [               `MPF_REC_LANES*`MPF_STAMP_W-1:0] op_stamp,
    output wire [        `MPF_REC_LANES*(`MPF_OB_ENTRIES+1)-1:0] cand_vec,
    output wire [            `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] sel_valid,
    output wire [`MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_HASH_W-1:0] sel_cons_hash,
    output wire [  `MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_VA_W-1:0] sel_va,

    // entries used or purged by the ops
    input wire [`MPF_REC_LANES*(`MPF_OB_ENTRIES+1)-1:0] remove,

    output wire [4:0] expire_count,
    output wire [1:0] superseded
);

  localparam integer N = `MPF_OB_ENTRIES;
  localparam integer C = `MPF_OB_ENTRIES + 1;
  localparam integer L = `MPF_REC_LANES;
  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer HW = `MPF_HASH_W;
  localparam integer TW = `MPF_STAMP_W;
  localparam integer VW = `MPF_VA_W;
  localparam integer P = N * (N - 1) / 2;

  function integer pair;
    input integer i;
    input integer j;
    pair = i * N - i * (i + 1) / 2 + j - i - 1;
  endfunction

  reg [    N-1:0] valid_reg;
  reg [    N-1:0] old_reg;
  reg [    N-1:0] stale_reg;
  reg [   HW-1:0] prod_hash_reg [0:N-1];
  reg [   TW-1:0] prod_stamp_reg[0:N-1];
  reg [   HW-1:0] cons_hash_reg [0:N-1];
  reg [   VW-1:0] va_reg        [0:N-1];
  reg [SEQ_W-1:0] seq_reg       [0:N-1];
  reg [    N-1:0] lane_reg;
  // bit of the pair i < j set when entry i is older than entry j
  reg [    P-1:0] order_reg;
  reg [    N-1:0] awaited_reg;


  // age order, row i with bit j set when entry i is older than entry j; only
  // pairs of live entries are read, and for those it is antisymmetric
  reg [    N-1:0] older         [0:N-1];
  always @(*) begin : p_older
    integer i;
    integer j;

    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        if (i < j) begin
          older[i][j] = order_reg[pair(i, j)];
        end else if (i > j) begin
          older[i][j] = !order_reg[pair(j, i)];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  // producer test
  reg [N-1:0] look_hit   [0:L-1];
  reg [L-1:0] look_has_c;
  always @(*) begin : p_look_hit
    integer i;
    integer b;

    for (b = 0; b < L; b = b + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        look_hit[b][i] = valid_reg[i] && !stale_reg[i] && prod_hash_reg[i] == look_hash[b*HW+:HW];
      end
    end
  end

  always @(*) begin : p_look_has_c
    integer b;

    for (b = 0; b < L; b = b + 1) begin
      look_has_c[b] = look_hit[b] != {N{1'b0}};
    end
    if (stg_valid[0] && stg_prod_hash[0+:HW] == look_hash[HW+:HW]) begin
      look_has_c[1] = 1'b1;
    end
  end
  assign look_has = look_has_c;

  // entries of one stamp; with the hash compare of the candidates this is the
  // instance, and it comes from the registers alone, so the late entry stamp of
  // the op enters the selection only after the ranks
  reg [N-1:0] same_stamp[0:N-1];
  always @(*) begin : p_same_stamp
    integer i;
    integer j;

    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        same_stamp[i][j] = prod_stamp_reg[i] == prod_stamp_reg[j];
      end
    end
  end

  // candidates and newest-first selection among those of the entry's stamp
  reg [C*L-1:0] cand_c;
  reg [N*L-1:0] stamp_hit;
  reg [L-1:0] group_hit;
  reg [S*L-1:0] sel_valid_c;
  reg [HW*S*L-1:0] sel_cons_c;
  reg [VW*S*L-1:0] sel_va_c;
  reg [SEQ_W-1:0] age;
  reg visible;
  reg [4:0] rank;
  reg [N-1:0] younger;
  reg [S-1:0] rank_is[0:N-1];
  reg [S-1:0] at_rank;

  // the rank is a popcount and the choice an and-or over one-hot ranks,
  // because a serial count and a priority chain here ran into the subtraction
  always @(*) begin : p_cand_c
    integer i;
    integer j;
    integer b;
    integer k;

    cand_c = {(C * L) {1'b0}};
    stamp_hit = {(N * L) {1'b0}};
    group_hit = {L{1'b0}};
    sel_valid_c = {(S * L) {1'b0}};
    sel_cons_c = {(HW * S * L) {1'b0}};
    sel_va_c = {(VW * S * L) {1'b0}};
    age = {SEQ_W{1'b0}};
    visible = 1'b0;
    rank = 5'd0;
    younger = {N{1'b0}};
    at_rank = {S{1'b0}};
    for (b = 0; b < L; b = b + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        age = op_seq[b*SEQ_W+:SEQ_W] - seq_reg[i];
        visible = (old_reg[i] ||
            (!age[SEQ_W-1] && !(age == {SEQ_W{1'b0}} && lane_reg[i] >= op_lane[b]))) &&
            !(stale_reg[i] && op_current[b]);
        cand_c[b*C+i] = op_valid[b] && valid_reg[i] && visible &&
            prod_hash_reg[i] == op_hash[b*HW+:HW];
        stamp_hit[b*N+i] = prod_stamp_reg[i] == op_stamp[b*TW+:TW];
      end
      cand_c[b*C+N] = op_valid[b] && op_group[b] && op_lane[b] && stg_valid[0] &&
          stg_prod_hash[0+:HW] == op_hash[b*HW+:HW];
      group_hit[b] = cand_c[b*C+N] && stg_prod_stamp[0+:TW] == op_stamp[b*TW+:TW];
    end

    // bank b takes only ops with hash bit 0 equal to b, so an entry is a
    // candidate of that one bank at most and one rank serves both
    for (i = 0; i < N; i = i + 1) begin
      younger = (prod_hash_reg[i][0] ? cand_c[C+:N] : cand_c[0+:N]) & older[i] & same_stamp[i];
      rank = 5'd0;
      for (j = 0; j < N; j = j + 1) begin
        rank = rank + {4'd0, younger[j]};
      end
      for (k = 0; k < S; k = k + 1) begin
        rank_is[i][k] = rank == k[4:0];
      end
    end

    for (b = 0; b < L; b = b + 1) begin
      // the same-group entry is the newest
      sel_valid_c[b*S] = group_hit[b];
      sel_cons_c[(b*S)*HW+:HW] = {HW{group_hit[b]}} & stg_cons_hash[0+:HW];
      sel_va_c[(b*S)*VW+:VW] = {VW{group_hit[b]}} & stg_va[0+:VW];

      for (i = 0; i < N; i = i + 1) begin
        // the same-group entry moves every rank up by one; it selects late
        // because it depends on the record registers and the generation
        at_rank[0] = cand_c[b*C+i] && stamp_hit[b*N+i] && !group_hit[b] && rank_is[i][0];
        for (k = 1; k < S; k = k + 1) begin
          at_rank[k] = cand_c[b*C+i] && stamp_hit[b*N+i] &&
              (group_hit[b] ? rank_is[i][k-1] : rank_is[i][k]);
        end
        for (k = 0; k < S; k = k + 1) begin
          sel_valid_c[b*S+k] = sel_valid_c[b*S+k] | at_rank[k];
          sel_cons_c[(b*S+k)*HW+:HW] = sel_cons_c[(b*S+k)*HW+:HW] |
              ({HW{at_rank[k]}} & cons_hash_reg[i]);
          sel_va_c[(b*S+k)*VW+:VW] = sel_va_c[(b*S+k)*VW+:VW] | ({VW{at_rank[k]}} & va_reg[i]);
        end
      end
    end
  end

  assign cand_vec = cand_c;
  assign sel_valid = sel_valid_c;
  assign sel_cons_hash = sel_cons_c;
  assign sel_va = sel_va_c;

  // exactly one bit set, from a tree of any and many flags
  function single;
    input [N-1:0] bits;
    reg [N-1:0] any;
    reg [N-1:0] many;
    integer width;
    integer k;
    begin
      any  = bits;
      many = {N{1'b0}};
      for (width = N / 2; width >= 1; width = width / 2) begin
        for (k = 0; k < width; k = k + 1) begin
          many[k] = many[2*k] || many[2*k+1] || (any[2*k] && any[2*k+1]);
          any[k]  = any[2*k] || any[2*k+1];
        end
      end
      single = any[0] && !many[0];
    end
  endfunction

  // insertion in lane order: replace, take the place of the instance's
  // oldest, take a free entry, or expire the oldest
  reg [N-1:0] kept;
  reg [L-1:0] insert;
  reg [N-1:0] older_than[0:N-1];
  reg [N-1:0] same_instance[0:L-1];
  reg [N-1:0] instance_kept[0:L-1];
  reg [N-1:0] replace_hit[0:L-1];
  reg [N-1:0] instance_oldest[0:L-1];
  reg [N-1:0] instance_second;
  reg [4:0] instance_count[0:L-1];
  reg [N-1:0] older_kept;
  reg [N-1:0] older_instance;
  reg [N-1:0] oldest;
  reg [N-1:0] second;
  reg [N-1:0] free;
  reg [N-1:0] rest;
  reg [N-1:0] below;
  reg [N-1:0] first_free;
  reg [N-1:0] second_free;
  reg [1:0] free_seen;
  reg lanes_same;
  reg [L-1:0] replace;
  reg [L-1:0] supersede;
  reg [L-1:0] take_free;
  reg [L-1:0] evict;
  reg [N-1:0] target[0:L-1];
  reg lost_oldest;
  reg lost_own;
  reg lost_own_oldest;
  reg lost_replace;
  reg grows;
  reg full_after;
  reg free_left;

  always @(*) begin : p_kept
    integer i;
    integer j;
    integer b;

    kept = valid_reg & ~remove[0+:N] & ~remove[C+:N];
    insert[0] = stg_valid[0] && !remove[N] && !remove[C+N];
    insert[1] = stg_valid[1];
    lanes_same = stg_prod_hash[0+:HW] == stg_prod_hash[HW+:HW] &&
        stg_prod_stamp[0+:TW] == stg_prod_stamp[TW+:TW];

    // the younger lane replaces an older one of its instance and consumer,
    // which takes the same places as writing both in lane order
    if (insert[1] && lanes_same && stg_cons_hash[0+:HW] == stg_cons_hash[HW+:HW]) begin
      insert[0] = 1'b0;
    end

    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        older_than[i][j] = older[j][i];
      end
    end

    // instance sets; stale entries belong to no live instance
    for (b = 0; b < L; b = b + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        same_instance[b][i] = valid_reg[i] && !stale_reg[i] &&
            prod_hash_reg[i] == stg_prod_hash[b*HW+:HW] &&
            prod_stamp_reg[i] == stg_prod_stamp[b*TW+:TW];
        replace_hit[b][i] = same_instance[b][i] && cons_hash_reg[i] == stg_cons_hash[b*HW+:HW];
      end
      instance_kept[b] = same_instance[b] & kept;
      replace_hit[b] = replace_hit[b] & kept;
      instance_count[b] = 5'd0;
      for (i = 0; i < N; i = i + 1) begin
        instance_count[b] = instance_count[b] + {4'd0, instance_kept[b][i]};
      end
    end

    // oldest and second oldest entries of each set, from the older ones
    for (i = 0; i < N; i = i + 1) begin
      older_kept = kept & older_than[i];
      older_instance = instance_kept[1] & older_than[i];
      oldest[i] = kept[i] && older_kept == {N{1'b0}};
      second[i] = kept[i] && single(older_kept);
      instance_oldest[0][i] = instance_kept[0][i] &&
          (instance_kept[0] & older_than[i]) == {N{1'b0}};
      instance_oldest[1][i] = instance_kept[1][i] && older_instance == {N{1'b0}};
      instance_second[i] = instance_kept[1][i] && single(older_instance);
    end

    free = ~kept;
    for (i = 0; i < N; i = i + 1) begin
      below = {N{1'b0}};
      for (j = 0; j < i; j = j + 1) begin
        below[j] = free[j];
      end
      first_free[i] = free[i] && below == {N{1'b0}};
    end
    rest = free & ~first_free;
    for (i = 0; i < N; i = i + 1) begin
      below = {N{1'b0}};
      for (j = 0; j < i; j = j + 1) begin
        below[j] = rest[j];
      end
      second_free[i] = rest[i] && below == {N{1'b0}};
    end
    free_seen = (free == {N{1'b0}}) ? 2'd0 : (rest == {N{1'b0}}) ? 2'd1 : 2'd2;

    // lane 0
    replace[0] = insert[0] && replace_hit[0] != {N{1'b0}};
    supersede[0] = insert[0] && !replace[0] && instance_count[0] >= 5'd4;
    take_free[0] = insert[0] && !replace[0] && !supersede[0] && free_seen != 2'd0;
    evict[0] = insert[0] && !replace[0] && !supersede[0] && free_seen == 2'd0;
    target[0] = ({N{replace[0]}} & replace_hit[0]) | ({N{supersede[0]}} & instance_oldest[0]) |
        ({N{take_free[0]}} & first_free) | ({N{evict[0]}} & oldest);

    // lane 1 sees the buffer after lane 0, whose victim is told apart by
    // flags from the same counts rather than by its target, to keep the two
    // lanes side by side
    lost_oldest = evict[0] || (replace[0] && (replace_hit[0] & oldest) != {N{1'b0}}) ||
        (supersede[0] && (instance_kept[0] & oldest) != {N{1'b0}});
    lost_own = (lanes_same && (replace[0] || supersede[0])) ||
        (evict[0] && (instance_kept[1] & oldest) != {N{1'b0}});
    lost_own_oldest = (lanes_same && (supersede[0] ||
        (replace[0] && (replace_hit[0] & instance_oldest[1]) != {N{1'b0}}))) ||
        (evict[0] && (instance_kept[1] & oldest) != {N{1'b0}});
    lost_replace = (lanes_same && supersede[0] &&
        (replace_hit[1] & instance_oldest[1]) != {N{1'b0}}) ||
        (evict[0] && (replace_hit[1] & oldest) != {N{1'b0}});
    grows = insert[0] && lanes_same;
    full_after = (instance_count[1] >= 5'd4 && !(lost_own && !grows)) ||
        (instance_count[1] == 5'd3 && grows && !lost_own);
    free_left = take_free[0] ? free_seen == 2'd2 : free_seen != 2'd0;

    replace[1] = insert[1] && replace_hit[1] != {N{1'b0}} && !lost_replace;
    supersede[1] = insert[1] && !replace[1] && full_after;
    take_free[1] = insert[1] && !replace[1] && !supersede[1] && free_left;
    evict[1] = insert[1] && !replace[1] && !supersede[1] && !free_left;
    target[1] = ({N{replace[1]}} & replace_hit[1]) |
        ({N{supersede[1]}} & (lost_own_oldest ? instance_second : instance_oldest[1])) |
        ({N{take_free[1]}} & (take_free[0] ? second_free : first_free)) |
        ({N{evict[1]}} & (lost_oldest ? second : oldest));
  end

  // entries seen by a queued op in its second stage, which frees them
  // verilator lint_off UNUSEDSIGNAL // read only by the bound checker
  reg [N-1:0] seen;
  // verilator lint_on UNUSEDSIGNAL
  always @(*) begin : p_seen
    integer b;

    seen = {N{1'b0}};
    for (b = 0; b < L; b = b + 1) begin
      if (!op_group[b]) begin
        seen = seen | cand_c[b*C+:N];
      end
    end
  end

  // counts: an expired live entry, and a stale one that its op still waits
  // for; the victims are registered and summed a cycle later to keep the
  // reductions off the write path
  reg [L-1:0] expire;
  reg [N-1:0] freed;
  reg [L-1:0] expire_reg;
  reg [N-1:0] freed_reg;
  reg [  4:0] expire_sum;
  always @(*) begin : p_expire
    integer i;
    integer b;

    for (b = 0; b < L; b = b + 1) begin
      expire[b] = evict[b] && (target[b] & (~stale_reg | awaited_reg)) != {N{1'b0}};
    end
    for (i = 0; i < N; i = i + 1) begin
      freed[i] = ctx_switch && kept[i] && stale_reg[i] && !target[0][i] && !target[1][i] &&
          awaited_reg[i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expire_reg <= {L{1'b0}};
      freed_reg  <= {N{1'b0}};
    end else begin
      expire_reg <= expire;
      freed_reg  <= freed;
    end
  end

  always @(*) begin : p_expire_sum
    integer i;

    expire_sum = {4'd0, expire_reg[0]} + {4'd0, expire_reg[1]};
    for (i = 0; i < N; i = i + 1) begin
      expire_sum = expire_sum + {4'd0, freed_reg[i]};
    end
  end

  assign expire_count = expire_sum;
  assign superseded   = {1'b0, supersede[0]} + {1'b0, supersede[1]};

  // flat copy of the age order
  // verilator lint_off UNUSEDSIGNAL // read only by the bound checker
  reg [N*N-1:0] older_flat;
  // verilator lint_on UNUSEDSIGNAL
  always @(*) begin : p_older_flat
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      older_flat[i*N+:N] = older[i];
    end
  end

  // state update
  reg [N-1:0] valid_next;
  reg [P-1:0] order_next;
  reg [N-1:0] old_next;
  reg [N-1:0] stale_next;
  reg [N-1:0] awaited_next;
  reg first_seen;

  always @(*) begin : p_insert
    integer i;
    integer j;
    integer b;

    j = 0;
    valid_next = kept;
    old_next = old_reg;
    stale_next = stale_reg;
    order_next = order_reg;
    awaited_next = kept & (awaited_reg | ({N{look_queued[0]}} & look_hit[0]) |
        ({N{look_queued[1]}} & look_hit[1]));

    // a younger lane's op queued beside the group sees the older lane's observation
    first_seen = look_queued[1] && stg_prod_hash[0+:HW] == look_hash[HW+:HW];

    // quarter roll of the sequence counter ages the oldest quarter
    if (seq[SEQ_W-3:0] == {(SEQ_W - 2) {1'b1}}) begin
      for (i = 0; i < N; i = i + 1) begin
        if (seq_reg[i][SEQ_W-1:SEQ_W-2] == seq[SEQ_W-1:SEQ_W-2] + 2'd3) begin
          old_next[i] = 1'b1;
        end
      end
    end

    for (b = 0; b < L; b = b + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (target[b][i]) begin
          valid_next[i]  = 1'b1;
          old_next[i]    = 1'b0;
          stale_next[i] = 1'b0;
          awaited_next[i] = b == 0 && first_seen;
          for (j = 0; j < N; j = j + 1) begin
            if (j < i) begin
              order_next[pair(j, i)] = 1'b1;
            end else if (j > i) begin
              order_next[pair(i, j)] = 1'b0;
            end
          end
        end
      end
    end

    if (ctx_switch) begin
      awaited_next = awaited_next & ~stale_next;
    end
  end

  // a switch frees the entries that an earlier switch left stale and marks the
  // rest stale, so that ops of the old generation can still drain against them
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {N{1'b0}};
      old_reg     <= {N{1'b0}};
      stale_reg   <= {N{1'b0}};
      awaited_reg <= {N{1'b0}};
    end else if (ctx_switch) begin
      valid_reg   <= valid_next & ~stale_next;
      old_reg     <= old_next;
      stale_reg   <= {N{1'b1}};
      awaited_reg <= awaited_next;
    end else begin
      valid_reg   <= valid_next;
      old_reg     <= old_next;
      stale_reg   <= stale_next;
      awaited_reg <= awaited_next;
    end
  end

  always @(posedge clk) begin
    order_reg <= order_next;
  end

  always @(posedge clk) begin : p_fields
    integer entry;
    integer port;

    for (entry = 0; entry < N; entry = entry + 1) begin
      for (port = 0; port < L; port = port + 1) begin
        if (target[port][entry]) begin
          prod_hash_reg[entry]  <= stg_prod_hash[port*HW+:HW];
          prod_stamp_reg[entry] <= stg_prod_stamp[port*TW+:TW];
          cons_hash_reg[entry]  <= stg_cons_hash[port*HW+:HW];
          va_reg[entry]         <= stg_va[port*VW+:VW];
          seq_reg[entry]        <= stg_seq;
          lane_reg[entry]       <= port[0];
        end
      end
    end
  end

endmodule
