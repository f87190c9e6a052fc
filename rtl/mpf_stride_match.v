`include "mpf_defs.vh"

module mpf_stride_match (
    input  wire [`MPF_STRIDE_LAST_W-1:0] va,
    input  wire [`MPF_STRIDE_LAST_W-1:0] last,
    input  wire [     `MPF_STRIDE_W-1:0] stride,
    output wire                          match
);

  localparam integer LAST_W = `MPF_STRIDE_LAST_W;
  localparam integer STRIDE_W = `MPF_STRIDE_W;

  // va == last + stride is tested without a carry chain: the carry that
  // each bit needs is known from the three operand bits, and every bit
  // must produce the carry that the next one needs
  wire [LAST_W-1:0] addend;
  wire [LAST_W-1:0] carry_in;
  wire [LAST_W-2:0] carry_out;

  assign addend = {{(LAST_W - STRIDE_W) {stride[STRIDE_W-1]}}, stride};
  assign carry_in = va ^ last ^ addend;
  assign carry_out = (last[LAST_W-2:0] & addend[LAST_W-2:0]) |
      (last[LAST_W-2:0] & carry_in[LAST_W-2:0]) | (addend[LAST_W-2:0] & carry_in[LAST_W-2:0]);
  assign match = !carry_in[0] && (carry_in[LAST_W-1:1] == carry_out);

endmodule
