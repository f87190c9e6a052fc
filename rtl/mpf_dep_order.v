`include "mpf_defs.vh"

module mpf_dep_order (
    input wire [`MPF_HASH_W-1:0] a_hash,
    input wire [`MPF_STAMP_W-1:0] a_stamp,
    input wire a_old,
    input wire a_wrapped,
    input wire [`MPF_HASH_W-1:0] b_hash,
    input wire [`MPF_STAMP_W-1:0] b_stamp,
    input wire b_old,
    input wire b_wrapped,

    output wire a_beats_b,
    output wire b_beats_a,
    output wire same
);

  localparam integer KEY_W = 2 + `MPF_STAMP_W + `MPF_HASH_W;

  // rank key: not old, then not wrapped, then stamp, then hash; a wrapped stamp
  // is more than one lap behind the counter and so the older one
  wire [KEY_W-1:0] a_key = {!a_old, !a_wrapped, a_stamp, a_hash};
  wire [KEY_W-1:0] b_key = {!b_old, !b_wrapped, b_stamp, b_hash};

  // one magnitude compare gives both orders, equal keys tie to the lower
  // item, which is a
  assign a_beats_b = a_key >= b_key;
  assign b_beats_a = !a_beats_b;
  assign same      = a_stamp == b_stamp && a_hash == b_hash;

endmodule
