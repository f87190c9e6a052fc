`include "mpf_defs.vh"

module mpf_link_sumeq #(
    parameter integer WIDTH = 68  // 2 or more
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire [WIDTH-1:0] k,
    output wire             eq
);

  // a + b == k (mod 2^WIDTH) without the sum: if it holds, the carry into
  // bit i is a ^ b ^ k at bit i, and that carry must equal the one bit i-1
  // makes, which is a & b, or a | b where k is 0
  wire [WIDTH-1:0] carry_in = a ^ b ^ k;
  wire [WIDTH-2:0] carry_out = (a[WIDTH-2:0] & b[WIDTH-2:0]) |
      ((a[WIDTH-2:0] | b[WIDTH-2:0]) & ~k[WIDTH-2:0]);

  assign eq = (carry_in == {carry_out, 1'b0});

endmodule
