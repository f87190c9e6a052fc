`include "mpf_defs.vh"

module mpf_link_count (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [               7:0] inc,
    output wire [`MPF_CNT_INC_W-1:0] out
);

  localparam [7:0] FIELD_MAX = (1 << `MPF_CNT_INC_W) - 1;

  // the increment is registered first, so every count leaves one cycle late
  reg  [7:0] inc_reg;
  reg  [7:0] rest_reg;
  wire [7:0] total = rest_reg + inc_reg;
  wire [7:0] sent = (total > FIELD_MAX) ? FIELD_MAX : total;

  always @(posedge clk) begin
    if (!rst_n) begin
      inc_reg  <= 8'd0;
      rest_reg <= 8'd0;
    end else begin
      inc_reg  <= inc;
      rest_reg <= total - sent;
    end
  end

  assign out = sent[`MPF_CNT_INC_W-1:0];

endmodule
