`include "mpf_defs.vh"

module mpf_chase_walk (
    input wire clk,
    input wire rst_n,

    // retiring producer instances
    input wire [                `MPF_REC_LANES-1:0] s_probe_valid,
    input wire [`MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_probe_index,
    input wire [ `MPF_REC_LANES*`MPF_VA_LINE_W-1:0] s_probe_line,
    input wire [`MPF_REC_LANES*`MPF_LINE_OFF_W-1:0] s_probe_offset,
    input wire [     `MPF_REC_LANES*`MPF_GEN_W-1:0] s_probe_gen,

    // entries
    input wire [                `MPF_CHASE_ENTRIES-1:0] hop,
    input wire [                `MPF_CHASE_ENTRIES-1:0] live,
    input wire [`MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0] index,
    input wire [     `MPF_CHASE_ENTRIES*`MPF_GEN_W-1:0] gen,

    // allocations taken this cycle
    input wire [                 `MPF_REC_LANES-1:0] alloc_take,
    input wire [`MPF_REC_LANES*`MPF_CHASE_IDX_W-1:0] alloc_entry,
    input wire [                 `MPF_REC_LANES-1:0] alloc_hop,
    input wire [ `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] alloc_index,
    input wire [      `MPF_REC_LANES*`MPF_GEN_W-1:0] alloc_gen,

    // read in the coalescing stage
    input wire                        send_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] send_entry,
    input wire [                47:0] send_va,

    // next hop leaving the engine
    input wire [`MPF_CHASE_IDX_W-1:0] done_entry,
    input wire [47:0] done_va,

    output reg  [           `MPF_CHASE_ENTRIES-1:0] offwalk,
    output reg  [`MPF_CHASE_ENTRIES*`MPF_HOP_W-1:0] hops,
    output reg                                      done_seen,
    output wire [           `MPF_CHASE_READS_W-1:0] done_reads
);

  localparam integer ENTRIES = `MPF_CHASE_ENTRIES;
  localparam integer IDX_W = `MPF_CHASE_IDX_W;
  localparam integer LANES = `MPF_REC_LANES;
  localparam integer LINE_LSB = `MPF_LINE_OFF_W;
  localparam integer READS_W = `MPF_CHASE_READS_W;
  localparam integer RING = `MPF_CHASE_RING;
  localparam integer RING_W = 3;
  localparam integer HASH_W = `MPF_CHASE_HASH_W;
  localparam integer BEHIND_MAX = 2;
  localparam integer BEHIND_W = 2;
  localparam [`MPF_HOP_W-1:0] HOP_ONE = 1;
  localparam [`MPF_HOP_W-1:0] HOP_TWO = 2;

  // walk history, hop counts and producer ops ahead of a hop chase, oldest first
  reg [READS_W-1:0] reads_reg[0:ENTRIES-1];
  reg [ENTRIES*RING*HASH_W-1:0] ring_reg;
  reg [`MPF_HOP_W-1:0] hops_reg[0:ENTRIES-1];
  reg [BEHIND_W-1:0] behind_reg[0:ENTRIES-1];
  reg [BEHIND_MAX*HASH_W-1:0] behind_hash_reg[0:ENTRIES-1];

  function automatic [HASH_W-1:0] va_hash;
    input [47:0] va;
    begin
      va_hash = va[15:0] ^ va[31:16] ^ va[47:32];
    end
  endfunction

  // probe hashes
  localparam integer PROBE_LINE_W = 48 - LINE_LSB;
  reg [LANES*HASH_W-1:0] probe_hash;
  reg [47:0] probe_va;

  always @(*) begin : p_probe_hash
    integer l;

    for (l = 0; l < LANES; l = l + 1) begin
      probe_va = {
        s_probe_line[l*`MPF_VA_LINE_W+:PROBE_LINE_W], s_probe_offset[l*LINE_LSB+:LINE_LSB]
      };
      probe_hash[l*HASH_W+:HASH_W] = va_hash(probe_va);
    end
  end

  // a probe beside a hop allocation comes from the op after the allocating one
  reg [ LANES-1:0] alloc_probe;
  reg [HASH_W-1:0] alloc_probe_hash[0:LANES-1];

  always @(*) begin : p_alloc_probe
    integer l;
    integer m;

    for (l = 0; l < LANES; l = l + 1) begin
      alloc_probe[l] = 1'b0;
      alloc_probe_hash[l] = probe_hash[0+:HASH_W];
      for (m = 0; m < LANES; m = m + 1) begin
        if (s_probe_valid[m] &
            (s_probe_index[m*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] ==
             alloc_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W]) &
            (s_probe_gen[m*`MPF_GEN_W+:`MPF_GEN_W] == alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W])) begin
          alloc_probe[l] = alloc_hop[l];
          alloc_probe_hash[l] = probe_hash[m*HASH_W+:HASH_W];
        end
      end
    end
  end

  // cycle check on the next hop's VA
  reg [RING*HASH_W-1:0] done_ring;
  wire [HASH_W-1:0] done_hash = va_hash(done_va);

  assign done_reads = reads_reg[done_entry];

  always @(*) begin : p_done_seen
    integer i;
    integer k;

    done_ring = {(RING * HASH_W) {1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (done_entry == i[IDX_W-1:0]) begin
        done_ring = ring_reg[i*RING*HASH_W+:RING*HASH_W];
      end
    end
    done_seen = 1'b0;
    for (k = 0; k < RING; k = k + 1) begin
      if ((done_reads > k[READS_W-1:0]) & (done_ring[k*HASH_W+:HASH_W] == done_hash)) begin
        done_seen = 1'b1;
      end
    end
  end

  // walk check: each later op of the producer against the read made for its instance
  localparam [BEHIND_W-1:0] BEHIND_FULL = BEHIND_MAX[BEHIND_W-1:0];
  reg [ENTRIES*LANES-1:0] probe_own;
  reg [ENTRIES-1:0] probe_hit;
  reg [HASH_W-1:0] probe_pick;
  reg [ENTRIES-1:0] sending;
  reg [ENTRIES-1:0] catch_up;
  reg [ENTRIES-1:0] hop_sent;
  reg [ENTRIES-1:0] behind_push;
  reg [HASH_W-1:0] probe_push_hash[0:ENTRIES-1];
  reg [BEHIND_W-1:0] behind_left[0:ENTRIES-1];
  reg [BEHIND_W-1:0] behind_next[0:ENTRIES-1];
  reg [`MPF_HOP_W-1:0] hops_sent;
  reg [`MPF_HOP_W-1:0] hops_next[0:ENTRIES-1];
  reg [RING_W-1:0] expect_slot;
  reg [RING-1:0] slot_match;
  reg send_match;
  reg expect_match;
  reg later_match;

  wire [HASH_W-1:0] send_hash = va_hash(send_va);
  wire [HASH_W-1:0] send_behind_hash = behind_hash_reg[send_entry][0+:HASH_W];

  always @(*) begin : p_offwalk
    integer i;
    integer k;
    integer l;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      probe_hit[i] = 1'b0;
      probe_pick   = probe_hash[0+:HASH_W];
      for (l = 0; l < LANES; l = l + 1) begin
        probe_own[i*LANES+l] = s_probe_valid[l] & hop[i] & live[i] &
            (index[i*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W] ==
             s_probe_index[l*`MPF_LINK_IDX_W+:`MPF_LINK_IDX_W]) &
            (gen[i*`MPF_GEN_W+:`MPF_GEN_W] == s_probe_gen[l*`MPF_GEN_W+:`MPF_GEN_W]);
        if (probe_own[i*LANES+l]) begin
          probe_hit[i] = 1'b1;
          probe_pick   = probe_hash[l*HASH_W+:HASH_W];
        end
      end
      probe_push_hash[i] = probe_pick;

      // the read sent this cycle counts before the probe
      sending[i] = send_valid & (send_entry == i[IDX_W-1:0]) & hop[i];
      catch_up[i] = sending[i] & (behind_reg[i] != {BEHIND_W{1'b0}});
      hop_sent[i] = sending[i] & ~catch_up[i] & (hops_reg[i] != {`MPF_HOP_W{1'b1}});
      hops_sent = hops_reg[i] + {{(`MPF_HOP_W - 1) {1'b0}}, hop_sent[i]};
      behind_left[i] = behind_reg[i] - {{(BEHIND_W - 1) {1'b0}}, catch_up[i]};

      // probe against every history slot, the read sent this cycle in its own slot
      send_match = probe_pick == send_hash;
      for (k = 0; k < RING; k = k + 1) begin
        slot_match[k] = (hop_sent[i] & (reads_reg[i][RING_W-1:0] == k[RING_W-1:0])) ? send_match :
            (probe_pick == ring_reg[(i*RING+k)*HASH_W+:HASH_W]);
      end
      expect_slot = reads_reg[i][RING_W-1:0] + {{(RING_W - 1) {1'b0}}, sending[i]} -
          hops_sent[RING_W-1:0];
      expect_match = slot_match[expect_slot];
      later_match = (hops_sent > {{(`MPF_HOP_W - 2) {1'b0}}, 2'd1}) & slot_match[expect_slot+1'b1];

      // Ahead of the producer, the op must load the read made for its instance, or the next one
      // when the op before it was dropped. Behind it, the op's hash waits for the read of its
      // node, up to BEHIND_MAX ops and only until the first read has left. A chase overtaken
      // after that reads one node per value-read latency and never catches up, so it ends and
      // the op's grant restarts it from the producer.
      behind_push[i] = 1'b0;
      hops_next[i] = hops_sent;
      offwalk[i] = catch_up[i] & (send_hash != send_behind_hash);
      if (probe_hit[i]) begin
        if (hops_sent != {`MPF_HOP_W{1'b0}}) begin
          hops_next[i] = hops_sent - ((later_match & ~expect_match) ? HOP_TWO : HOP_ONE);
          if (~expect_match & ~later_match) begin
            offwalk[i] = 1'b1;
          end
        end else if ((behind_left[i] == BEHIND_FULL) | (reads_reg[i] != {READS_W{1'b0}})) begin
          offwalk[i] = 1'b1;
        end else begin
          behind_push[i] = 1'b1;
        end
      end
      behind_next[i] = behind_left[i] + {{(BEHIND_W - 1) {1'b0}}, behind_push[i]};
      hops[i*`MPF_HOP_W+:`MPF_HOP_W] = hops_reg[i];
    end
  end

  always @(posedge clk) begin : p_behind
    integer i;
    integer k;
    integer l;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (!rst_n) begin
        behind_reg[i] <= {BEHIND_W{1'b0}};
      end else begin
        behind_reg[i] <= behind_next[i];
        for (l = 0; l < LANES; l = l + 1) begin
          if (alloc_take[l] & (alloc_entry[l*IDX_W+:IDX_W] == i[IDX_W-1:0])) begin
            behind_reg[i] <= {{(BEHIND_W - 1) {1'b0}}, alloc_probe[l]};
          end
        end
      end
      for (k = 0; k < BEHIND_MAX; k = k + 1) begin
        if (catch_up[i] & (k < BEHIND_MAX - 1)) begin
          behind_hash_reg[i][k*HASH_W+:HASH_W] <= behind_hash_reg[i][(k+1)*HASH_W+:HASH_W];
        end
        if (behind_push[i] & (behind_left[i] == k[BEHIND_W-1:0])) begin
          behind_hash_reg[i][k*HASH_W+:HASH_W] <= probe_push_hash[i];
        end
      end
      for (l = 0; l < LANES; l = l + 1) begin
        if (alloc_take[l] & (alloc_entry[l*IDX_W+:IDX_W] == i[IDX_W-1:0])) begin
          behind_hash_reg[i][0+:HASH_W] <= alloc_probe_hash[l];
        end
      end
    end
  end

  // walk history and hop count
  always @(posedge clk) begin : p_history
    integer i;
    integer k;
    integer l;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      hops_reg[i] <= hops_next[i];
      if (send_valid & (send_entry == i[IDX_W-1:0]) & hop[i]) begin
        reads_reg[i] <= reads_reg[i] + 1'b1;
        for (k = 0; k < RING; k = k + 1) begin
          if (reads_reg[i][RING_W-1:0] == k[RING_W-1:0]) begin
            ring_reg[(i*RING+k)*HASH_W+:HASH_W] <= va_hash(send_va);
          end
        end
      end
      for (l = 0; l < LANES; l = l + 1) begin
        if (alloc_take[l] & (alloc_entry[l*IDX_W+:IDX_W] == i[IDX_W-1:0])) begin
          reads_reg[i] <= {READS_W{1'b0}};
          hops_reg[i]  <= {`MPF_HOP_W{1'b0}};
        end
      end
    end
  end

endmodule
