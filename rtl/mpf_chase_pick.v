`include "mpf_defs.vh"

module mpf_chase_pick (
    input wire clk,
    input wire rst_n,

    input  wire [`MPF_CHASE_ENTRIES-1:0] request,
    input  wire                          take,
    output wire                          found,
    output reg  [  `MPF_CHASE_IDX_W-1:0] pick
);

  reg [  `MPF_CHASE_IDX_W-1:0] start_reg;
  reg [`MPF_CHASE_ENTRIES-1:0] upper;
  reg [  `MPF_CHASE_IDX_W-1:0] upper_pick;
  reg [  `MPF_CHASE_IDX_W-1:0] any_pick;

  // round robin from the entry after the last one taken
  always @(*) begin : p_upper_pick
    integer k;

    upper_pick = {`MPF_CHASE_IDX_W{1'b0}};
    any_pick   = {`MPF_CHASE_IDX_W{1'b0}};
    for (k = 0; k < `MPF_CHASE_ENTRIES; k = k + 1) begin
      upper[k] = request[k] & (k[`MPF_CHASE_IDX_W-1:0] >= start_reg);
    end
    for (k = `MPF_CHASE_ENTRIES - 1; k >= 0; k = k - 1) begin
      if (upper[k]) begin
        upper_pick = k[`MPF_CHASE_IDX_W-1:0];
      end
      if (request[k]) begin
        any_pick = k[`MPF_CHASE_IDX_W-1:0];
      end
    end
    pick = (|upper) ? upper_pick : any_pick;
  end

  assign found = |request;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= {`MPF_CHASE_IDX_W{1'b0}};
    end else if (take & found) begin
      start_reg <= pick + 1'b1;
    end
  end

endmodule
