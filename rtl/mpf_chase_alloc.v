`include "mpf_defs.vh"

module mpf_chase_alloc (
    input wire                  rst_n,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // allocations and grants from the link banks
    input wire [                  `MPF_REC_LANES-1:0] s_alloc_valid,
    input wire [`MPF_REC_LANES*`MPF_ALLOC_KIND_W-1:0] s_alloc_kind,
    input wire [  `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_alloc_index,
    input wire [       `MPF_REC_LANES*`MPF_GEN_W-1:0] s_alloc_gen,

    // entries
    input wire [                `MPF_CHASE_ENTRIES-1:0] hop,
    input wire [                `MPF_CHASE_ENTRIES-1:0] live,
    input wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0] index,
    input wire [     `MPF_CHASE_ENTRIES*`MPF_GEN_W-1:0] gen,
    input wire [                `MPF_CHASE_ENTRIES-1:0] open,

    output reg  [                 `MPF_REC_LANES-1:0] alloc_stale,
    output reg  [                 `MPF_REC_LANES-1:0] alloc_hop,
    output reg  [                 `MPF_REC_LANES-1:0] alloc_runahead,
    output wire [                 `MPF_REC_LANES-1:0] alloc_take,
    output wire [`MPF_REC_LANES*`MPF_CHASE_IDX_W-1:0] alloc_entry,
    output wire [                 `MPF_REC_LANES-1:0] alloc_full
);

  localparam integer ENTRIES = `MPF_CHASE_ENTRIES;
  localparam integer IDX_W = `MPF_CHASE_IDX_W;
  localparam integer LANES = `MPF_REC_LANES;

  reg [LANES-1:0] alloc_live;
  reg [LANES-1:0] alloc_new;
  reg [LANES-1:0] alloc_held;
  reg [`MPF_LINK_IDX_W-1:0] alloc_index[0:LANES-1];
  reg [`MPF_ALLOC_KIND_W-1:0] alloc_kind[0:LANES-1];

  // A hop allocation for a producer that a live hop entry already holds acts as a grant, and a
  // grant for a producer that none holds starts a chase. Ops close behind a hop-allocating op,
  // and the op that ended a chase off its walk, rely on this.
  always @(*) begin : p_alloc_kind
    integer i;
    integer l;

    for (l = 0; l < LANES; l = l + 1) begin
      alloc_kind[l] = s_alloc_kind[l*`MPF_ALLOC_KIND_W+:`MPF_ALLOC_KIND_W];
      alloc_index[l] = s_alloc_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W];
      alloc_stale[l] = rst_n & s_alloc_valid[l] &
          (s_alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W] != ctx_gen);
      alloc_live[l] = rst_n & s_alloc_valid[l] & ~alloc_stale[l];
      alloc_hop[l] = (alloc_kind[l] == `MPF_ALLOC_HOP) | (alloc_kind[l] == `MPF_ALLOC_GRANT);
      alloc_runahead[l] = alloc_kind[l] == `MPF_ALLOC_RUNAHEAD;

      alloc_held[l] = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (hop[i] & live[i] & (index[i*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] == alloc_index[l]) &
            (gen[i*`MPF_GEN_W+:`MPF_GEN_W] == s_alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W])) begin
          alloc_held[l] = 1'b1;
        end
      end
      alloc_new[l] = alloc_live[l] & ((alloc_kind[l] == `MPF_ALLOC_RUNAHEAD) |
                                      (alloc_hop[l] & ~alloc_held[l]));
    end
  end

  // lane 0 takes the lowest free entry and lane 1 the highest
  reg [IDX_W-1:0] free_low;
  reg [IDX_W-1:0] free_high;

  always @(*) begin : p_free_low
    integer i;

    free_low  = {IDX_W{1'b0}};
    free_high = {IDX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (open[i]) begin
        free_low = i[IDX_W-1:0];
      end
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (open[i]) begin
        free_high = i[IDX_W-1:0];
      end
    end
  end

  wire any_free = |open;

  assign alloc_take[0] = alloc_new[0] & any_free;
  assign alloc_take[1] = alloc_new[1] & any_free & ((free_low != free_high) | ~alloc_new[0]);
  assign alloc_full    = alloc_new & ~alloc_take;
  assign alloc_entry   = {free_high, free_low};

endmodule
