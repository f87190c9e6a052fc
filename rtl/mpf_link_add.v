`include "mpf_defs.vh"

module mpf_link_add #(
    parameter integer WIDTH = 68
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             cin,
    output wire [WIDTH-1:0] sum
);

  // the carry in rides on an extra low bit, so the sum is one parallel-prefix adder
  // verilator lint_off UNUSEDSIGNAL // bit 0 only carries cin into bit 1
  wire [WIDTH:0] total = {a, 1'b1} + {b, cin};
  // verilator lint_on UNUSEDSIGNAL

  assign sum = total[WIDTH:1];

endmodule
