`include "mpf_defs.vh"

module mpf_xlat_utlb (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // lookup
    input  wire [       `MPF_VPN_W-1:0] lookup_vpn,
    output wire                         lookup_hit,
    output wire [`MPF_UTLB_ENTRIES-1:0] lookup_match,
    output reg  [       `MPF_PPN_W-1:0] lookup_ppn,
    output reg                          lookup_fault,
    output reg                          lookup_perm,

    // fill from a walk
    input wire                  fill_valid,
    input wire [`MPF_VPN_W-1:0] fill_vpn,
    input wire [`MPF_PPN_W-1:0] fill_ppn,
    input wire                  fill_fault,
    input wire                  fill_perm
);

  localparam integer ENTRIES = `MPF_UTLB_ENTRIES;
  localparam integer INDEX_W = $clog2(ENTRIES);

  reg  [   ENTRIES-1:0] valid_reg;
  reg  [`MPF_VPN_W-1:0] vpn_reg    [0:ENTRIES-1];
  reg  [`MPF_PPN_W-1:0] ppn_reg    [0:ENTRIES-1];
  reg  [   ENTRIES-1:0] fault_reg;
  reg  [   ENTRIES-1:0] perm_reg;
  reg  [   INDEX_W-1:0] victim_reg;

  reg  [   INDEX_W-1:0] free_index;
  wire                  any_free;
  wire [   INDEX_W-1:0] fill_index;

  genvar g;

  // cam
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_match
      assign lookup_match[g] = valid_reg[g] && (vpn_reg[g] == lookup_vpn);
    end
  endgenerate

  assign lookup_hit = |lookup_match;

  always @* begin : p_lookup_ppn
    integer e;

    lookup_ppn   = {`MPF_PPN_W{1'b0}};
    lookup_fault = 1'b0;
    lookup_perm  = 1'b0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      lookup_ppn   = lookup_ppn | ({`MPF_PPN_W{lookup_match[e]}} & ppn_reg[e]);
      lookup_fault = lookup_fault | (lookup_match[e] & fault_reg[e]);
      lookup_perm  = lookup_perm | (lookup_match[e] & perm_reg[e]);
    end
  end

  // replacement: lowest free entry, else round robin
  always @* begin : p_free_index
    integer e;

    free_index = {INDEX_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!valid_reg[e]) begin
        free_index = e[INDEX_W-1:0];
      end
    end
  end

  assign any_free   = ~&valid_reg;
  assign fill_index = any_free ? free_index : victim_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {INDEX_W{1'b0}};
    end else if (clear) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {INDEX_W{1'b0}};
    end else if (fill_valid) begin
      valid_reg[fill_index] <= 1'b1;
      if (!any_free) begin
        victim_reg <= victim_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      vpn_reg[fill_index]   <= fill_vpn;
      ppn_reg[fill_index]   <= fill_ppn;
      fault_reg[fill_index] <= fill_fault;
      perm_reg[fill_index]  <= fill_perm;
    end
  end

endmodule
