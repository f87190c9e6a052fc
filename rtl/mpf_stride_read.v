`include "mpf_defs.vh"

module mpf_stride_read #(
    parameter integer WIDTH = 8
) (
    input  wire [`MPF_STRIDE_SETS*WIDTH-1:0] data,
    input  wire [     `MPF_STRIDE_SET_W-1:0] set,
    output wire [                 WIDTH-1:0] word
);

  localparam integer SETS = `MPF_STRIDE_SETS;
  localparam integer SET_W = `MPF_STRIDE_SET_W;
  localparam integer NODES = 2 * SETS - 1;

  // mux tree in heap order, leaves are the sets and the root is node 0
  wire [WIDTH-1:0] node[0:NODES-1];

  genvar leaf;
  genvar inner;
  generate
    for (leaf = 0; leaf < SETS; leaf = leaf + 1) begin : g_leaf
      assign node[SETS-1+leaf] = data[leaf*WIDTH+:WIDTH];
    end

    for (inner = 0; inner < SETS - 1; inner = inner + 1) begin : g_inner
      // the depth of a node picks the set bit, most significant at the root
      localparam integer DEPTH = $clog2(inner + 2) - 1;
      assign node[inner] = set[SET_W-1-DEPTH] ? node[2*inner+2] : node[2*inner+1];
    end
  endgenerate

  assign word = node[0];

endmodule
