`include "mpf_defs.vh"

module mpf_pc_hash (
    // pc[63:48] is ignored because code lies in the Sv48 space, and pc[0] is always 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `MPF_VA_W-1:0] pc,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`MPF_HASH_W-1:0] hash
);

  // bit i of the hash follows pc[i+2], so 4-byte aligned code spreads over every set and bank
  assign hash = pc[17:2] ^ pc[33:18] ^ {pc[1], 1'b0, pc[47:34]};

endmodule
