// The PDK model of this flop samples D and CLK only through the delayed nets of its
// timing checks and a UDP, neither of which Verilator runs, so it is replaced here by a
// plain register for the Verilator build.
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule
