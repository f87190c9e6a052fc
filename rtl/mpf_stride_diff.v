`include "mpf_defs.vh"

module mpf_stride_diff (
    input  wire [`MPF_STRIDE_LAST_W-1:0] va,
    input  wire [`MPF_STRIDE_LAST_W-1:0] last,
    // {in range, saturated difference}
    output reg  [       `MPF_STRIDE_W:0] diff
);

  localparam integer LAST_W = `MPF_STRIDE_LAST_W;
  localparam integer STRIDE_W = `MPF_STRIDE_W;
  localparam integer HIGH_W = LAST_W - STRIDE_W + 1;

  wire [LAST_W-1:0] raw;
  wire in_range;

  assign raw = va - last;
  assign in_range = (raw[LAST_W-1:STRIDE_W-1] == {HIGH_W{1'b0}}) ||
      (raw[LAST_W-1:STRIDE_W-1] == {HIGH_W{1'b1}});

  always @* begin
    if (in_range) begin
      diff = {1'b1, raw[STRIDE_W-1:0]};
    end else if (raw[LAST_W-1]) begin
      diff = {1'b0, 1'b1, {(STRIDE_W - 1) {1'b0}}};
    end else begin
      diff = {1'b0, 1'b0, {(STRIDE_W - 1) {1'b1}}};
    end
  end

endmodule
