`include "mpf_defs.vh"

module mpf_dep_select #(
    parameter integer CHAIN_W = 2 + `MPF_HASH_W + `MPF_STAMP_W,
    parameter integer ITEMS   = 5 * `MPF_LANES - 1
) (
    input  wire [      `MPF_STAMP_W-1:0] counter,
    input  wire [     ITEMS*CHAIN_W-1:0] item,
    input  wire [  `MPF_LANES*ITEMS-1:0] member,
    output wire [`MPF_LANES*CHAIN_W-1:0] youngest,
    output wire [`MPF_LANES*CHAIN_W-1:0] second
);

  localparam integer LANE_ITEMS = 4;
  localparam integer TABLE_ITEMS = LANE_ITEMS * `MPF_LANES;
  localparam integer HASH_LSB = `MPF_STAMP_W;
  localparam integer OLD_BIT = CHAIN_W - 2;
  localparam integer VALID_BIT = CHAIN_W - 1;

  // beats[x*ITEMS+y]: item x ranks above item y
  wire [ITEMS*ITEMS-1:0] beats;
  wire [ITEMS*ITEMS-1:0] same;

  genvar a;
  genvar b;
  genvar lane;

  // stamps above the counter are more than one lap behind it
  wire [TABLE_ITEMS-1:0] wrapped;

  generate
    for (a = 0; a < TABLE_ITEMS; a = a + 1) begin : g_wrap
      assign wrapped[a] = item[a*CHAIN_W+:`MPF_STAMP_W] > counter;
    end
  endgenerate

  // pairwise order
  generate
    for (a = 0; a < ITEMS; a = a + 1) begin : g_row
      assign beats[a*ITEMS+a] = 1'b0;
      assign same[a*ITEMS+a]  = 1'b1;
      for (b = a + 1; b < ITEMS; b = b + 1) begin : g_col
        if (b < TABLE_ITEMS) begin : g_table
          wire a_beats_b;
          wire b_beats_a;
          wire equal;

          mpf_dep_order u_order (
              .a_hash   (item[a*CHAIN_W+HASH_LSB+:`MPF_HASH_W]),
              .a_stamp  (item[a*CHAIN_W+:`MPF_STAMP_W]),
              .a_old    (item[a*CHAIN_W+OLD_BIT]),
              .a_wrapped(wrapped[a]),
              .b_hash   (item[b*CHAIN_W+HASH_LSB+:`MPF_HASH_W]),
              .b_stamp  (item[b*CHAIN_W+:`MPF_STAMP_W]),
              .b_old    (item[b*CHAIN_W+OLD_BIT]),
              .b_wrapped(wrapped[b]),
              .a_beats_b(a_beats_b),
              .b_beats_a(b_beats_a),
              .same     (equal)
          );

          assign beats[a*ITEMS+b] = a_beats_b;
          assign beats[b*ITEMS+a] = b_beats_a;
          assign same[a*ITEMS+b]  = equal;
          assign same[b*ITEMS+a]  = equal;
        end else if (a < TABLE_ITEMS) begin : g_new
          // a new load chain ranks above every chain read from the table
          wire equal = item[a*CHAIN_W+:HASH_LSB+`MPF_HASH_W] ==
              item[b*CHAIN_W+:HASH_LSB+`MPF_HASH_W];

          assign beats[a*ITEMS+b] = 1'b0;
          assign beats[b*ITEMS+a] = 1'b1;
          assign same[a*ITEMS+b]  = equal;
          assign same[b*ITEMS+a]  = equal;
        end else begin : g_loads
          assign beats[a*ITEMS+b] = 1'b0;
          assign beats[b*ITEMS+a] = 1'b1;
          assign same[a*ITEMS+b]  = 1'b0;
          assign same[b*ITEMS+a]  = 1'b0;
        end
      end
    end
  endgenerate

  // two youngest per lane
  generate
    for (lane = 0; lane < `MPF_LANES; lane = lane + 1) begin : g_lane
      wire    [      ITEMS-1:0] present;
      reg     [      ITEMS-1:0] pick_youngest;
      reg     [      ITEMS-1:0] pick_second;
      reg     [ITEMS*ITEMS-1:0] above;
      reg     [      ITEMS-1:0] above_other;
      reg     [    CHAIN_W-1:0] lane_youngest;
      reg     [    CHAIN_W-1:0] lane_second;
      integer                   x;
      integer                   y;
      integer                   m;

      // A lane can only take the table reads of its own and older lanes and
      // the new chains of older lanes. The other items are tied off here
      // because the member bits arrive through a port and the hierarchical
      // flow does not carry their constants across it.
      for (a = 0; a < ITEMS; a = a + 1) begin : g_present
        if ((a < TABLE_ITEMS && a < LANE_ITEMS * (lane + 1)) || (a >= TABLE_ITEMS && a < TABLE_ITEMS + lane))
        begin : g_reach
          assign present[a] = member[lane*ITEMS+a] && item[a*CHAIN_W+VALID_BIT];
        end else begin : g_out
          assign present[a] = 1'b0;
        end
      end

      // an item is second when it has a different chain above it, and no item above it has one
      always @* begin
        for (x = 0; x < ITEMS; x = x + 1) begin
          for (y = 0; y < ITEMS; y = y + 1) begin
            above[x*ITEMS+y] = present[y] && beats[y*ITEMS+x];
          end
          pick_youngest[x] = present[x] && above[x*ITEMS+:ITEMS] == 0;
          above_other[x]   = |(above[x*ITEMS+:ITEMS] & ~same[x*ITEMS+:ITEMS]);
        end

        for (x = 0; x < ITEMS; x = x + 1) begin
          pick_second[x] = present[x] && above_other[x] && !(|(above[x*ITEMS+:ITEMS] & above_other));
        end
      end

      always @* begin
        lane_youngest = {CHAIN_W{1'b0}};
        lane_second   = {CHAIN_W{1'b0}};
        for (m = 0; m < ITEMS; m = m + 1) begin
          lane_youngest = lane_youngest | ({CHAIN_W{pick_youngest[m]}} & item[m*CHAIN_W+:CHAIN_W]);
          lane_second   = lane_second | ({CHAIN_W{pick_second[m]}} & item[m*CHAIN_W+:CHAIN_W]);
        end
      end

      assign youngest[lane*CHAIN_W+:CHAIN_W] = lane_youngest;
      assign second[lane*CHAIN_W+:CHAIN_W]   = lane_second;
    end
  endgenerate

endmodule
