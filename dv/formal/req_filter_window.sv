`include "mpf_defs.vh"

module req_filter_window (
    input wire clk,
    input wire rst_n,

    input wire [`MPF_PA_LINE_W-1:0] watch_line,
    input wire                      insert_valid,
    input wire [`MPF_PA_LINE_W-1:0] insert_line,
    input wire                      insert_read,

    output wire in_window,
    output wire read_in_window,
    output wire prefetch_in_window
);

  localparam integer SINCE_W = $clog2(`MPF_FILTER_ENTRIES) + 1;

  wire               watched = insert_valid && (insert_line == watch_line);

  reg                seen_read;
  reg                seen_prefetch;
  reg  [SINCE_W-1:0] since_read;
  reg  [SINCE_W-1:0] since_prefetch;

  // inserts after the last insert of the watched line of each kind, saturating
  // at the window; the line is in the window when either kind is
  always @(posedge clk) begin
    if (!rst_n) begin
      seen_read      <= 1'b0;
      seen_prefetch  <= 1'b0;
      since_read     <= {SINCE_W{1'b0}};
      since_prefetch <= {SINCE_W{1'b0}};
    end else if (insert_valid) begin
      if (watched && insert_read) begin
        seen_read  <= 1'b1;
        since_read <= {SINCE_W{1'b0}};
      end else if (since_read < `MPF_FILTER_ENTRIES) begin
        since_read <= since_read + 1'b1;
      end
      if (watched && !insert_read) begin
        seen_prefetch  <= 1'b1;
        since_prefetch <= {SINCE_W{1'b0}};
      end else if (since_prefetch < `MPF_FILTER_ENTRIES) begin
        since_prefetch <= since_prefetch + 1'b1;
      end
    end
  end

  assign read_in_window = seen_read && (since_read < `MPF_FILTER_ENTRIES);
  assign prefetch_in_window = seen_prefetch && (since_prefetch < `MPF_FILTER_ENTRIES);
  assign in_window = read_in_window || prefetch_in_window;

endmodule
