`include "mpf_defs.vh"

module mpf_link_add #(
    parameter integer WIDTH = 68,
    parameter integer BLOCK = 9
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             cin,
    output wire [WIDTH-1:0] sum
);

  // carry select: each block adds for both carries, the block carries pick
  localparam integer BLOCKS = WIDTH / BLOCK;

  wire [BLOCKS-1:0] carry;
  assign carry[0] = cin;

  genvar i;
  generate
    for (i = 0; i < BLOCKS - 1; i = i + 1) begin : g_block
      wire [BLOCK:0] sum_zero;
      wire [BLOCK:0] sum_one;

      assign sum_zero = {1'b0, a[i*BLOCK+:BLOCK]} + {1'b0, b[i*BLOCK+:BLOCK]};
      assign sum_one = {1'b0, a[i*BLOCK+:BLOCK]} + {1'b0, b[i*BLOCK+:BLOCK]} + {{BLOCK{1'b0}}, 1'b1};
      assign sum[i*BLOCK+:BLOCK] = carry[i] ? sum_one[BLOCK-1:0] : sum_zero[BLOCK-1:0];
      assign carry[i+1] = carry[i] ? sum_one[BLOCK] : sum_zero[BLOCK];
    end
  endgenerate

  // top block, its carry out is not needed
  localparam integer TOP = (BLOCKS - 1) * BLOCK;
  localparam integer TOP_W = WIDTH - TOP;

  wire [TOP_W-1:0] top_zero = a[WIDTH-1:TOP] + b[WIDTH-1:TOP];
  wire [TOP_W-1:0] top_one = a[WIDTH-1:TOP] + b[WIDTH-1:TOP] + {{(TOP_W - 1) {1'b0}}, 1'b1};

  assign sum[WIDTH-1:TOP] = carry[BLOCKS-1] ? top_one : top_zero;

endmodule
