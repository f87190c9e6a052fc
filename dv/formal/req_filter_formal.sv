`include "mpf_defs.vh"

module req_filter_formal #(
    parameter integer DENSE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [`MPF_PA_LINE_W-1:0] watch_line,
    input wire [`MPF_PA_LINE_W-1:0] lookup_line,
    input wire                      insert_valid,
    input wire [`MPF_PA_LINE_W-1:0] insert_line
);

  wire                      lookup_hit;
  wire                      in_window;
  reg  [`MPF_PA_LINE_W-1:0] watch_prev;
  reg                       started = 1'b0;

  mpf_req_filter dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_line (lookup_line),
      .lookup_hit  (lookup_hit),
      .insert_valid(insert_valid),
      .insert_line (insert_line)
  );

  req_filter_window window (
      .clk         (clk),
      .rst_n       (rst_n),
      .watch_line  (watch_line),
      .insert_valid(insert_valid),
      .insert_line (insert_line),
      .in_window   (in_window)
  );

  always @(posedge clk) begin
    started    <= 1'b1;
    watch_prev <= watch_line;
  end

  // one arbitrary line, fixed for the whole trace
  always @* begin
    if (!started) assume (!rst_n);
    if (started) assume (watch_line == watch_prev);
  end

  // one reset, then an insert every cycle, to reach the end of the window sooner
  always @* begin
    if (DENSE != 0 && started) assume (rst_n && insert_valid);
  end

  always @* begin
    if (rst_n && (lookup_line == watch_line)) assert (lookup_hit == in_window);
  end

endmodule
