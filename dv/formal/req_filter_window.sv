`include "mpf_defs.vh"

module req_filter_window (
    input wire clk,
    input wire rst_n,

    input wire [`MPF_PA_LINE_W-1:0] watch_line,
    input wire                      insert_valid,
    input wire [`MPF_PA_LINE_W-1:0] insert_line,

    output wire in_window
);

  localparam integer SINCE_W = $clog2(`MPF_FILTER_ENTRIES) + 1;

  reg               seen;
  reg [SINCE_W-1:0] since;

  // inserts after the last insert of the watched line, saturating at the window
  always @(posedge clk) begin
    if (!rst_n) begin
      seen  <= 1'b0;
      since <= {SINCE_W{1'b0}};
    end else if (insert_valid && (insert_line == watch_line)) begin
      seen  <= 1'b1;
      since <= {SINCE_W{1'b0}};
    end else if (insert_valid && (since < `MPF_FILTER_ENTRIES)) begin
      since <= since + 1'b1;
    end
  end

  assign in_window = seen && (since < `MPF_FILTER_ENTRIES);

endmodule
