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

  wire [`MPF_STAMP_W:0] difference = {1'b0, a_stamp} - {1'b0, b_stamp};
  wire stamp_equal = difference[`MPF_STAMP_W-1:0] == 0;
  wire hash_equal = a_hash == b_hash;
  wire hash_greater = a_hash > b_hash;

  // smaller age behind the counter ranks higher, and a wrapped stamp is the older one
  wire a_above_raw = !stamp_equal && !difference[`MPF_STAMP_W];
  wire a_stamp_greater = a_wrapped == b_wrapped ? a_above_raw : b_wrapped;

  wire a_greater = (!a_old && b_old) ||
      (a_old == b_old && (a_stamp_greater || (stamp_equal && hash_greater)));
  wire b_greater = (a_old && !b_old) ||
      (a_old == b_old && !a_stamp_greater && !(stamp_equal && (hash_greater || hash_equal)));

  // equal chains tie to the lower item, which is a
  assign same      = stamp_equal && hash_equal;
  assign a_beats_b = a_greater || (same && !b_greater);
  assign b_beats_a = b_greater;

endmodule
