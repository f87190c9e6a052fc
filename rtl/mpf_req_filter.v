`include "mpf_defs.vh"

module mpf_req_filter (
    input wire clk,
    input wire rst_n,

    input  wire [`MPF_PA_LINE_W-1:0] lookup_line,
    output wire                      lookup_hit,
    output wire                      lookup_read_hit,

    input wire                      insert_valid,
    input wire [`MPF_PA_LINE_W-1:0] insert_line,
    input wire                      insert_read
);

  localparam integer PTR_W = `MPF_FILTER_IDX_W;

  reg [`MPF_FILTER_ENTRIES-1:0] valid_reg;
  reg [`MPF_FILTER_ENTRIES-1:0] read_reg;
  reg [     `MPF_PA_LINE_W-1:0] line_reg  [0:`MPF_FILTER_ENTRIES-1];
  reg [              PTR_W-1:0] ptr_reg;
  reg [`MPF_FILTER_ENTRIES-1:0] match;

  always @(*) begin : p_match
    integer i;

    for (i = 0; i < `MPF_FILTER_ENTRIES; i = i + 1) begin
      match[i] = valid_reg[i] & (line_reg[i] == lookup_line);
    end
  end

  // either kind, and value reads only
  assign lookup_hit      = |match;
  assign lookup_read_hit = |(match & read_reg);

  // oldest entry replaced
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {`MPF_FILTER_ENTRIES{1'b0}};
      ptr_reg   <= {PTR_W{1'b0}};
    end else if (insert_valid) begin
      valid_reg[ptr_reg] <= 1'b1;
      ptr_reg            <= ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (insert_valid) begin
      line_reg[ptr_reg] <= insert_line;
      read_reg[ptr_reg] <= insert_read;
    end
  end

endmodule
