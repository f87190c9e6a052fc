`include "mpf_defs.vh"

module req_filter_formal #(
    parameter integer DENSE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                      ruled,
    input wire [`MPF_PA_LINE_W-1:0] watch_line,
    input wire [`MPF_PA_LINE_W-1:0] lookup_line,
    input wire                      insert_valid,
    input wire [`MPF_PA_LINE_W-1:0] insert_line,
    input wire                      insert_read
);

  wire                      lookup_hit;
  wire                      lookup_read_hit;
  wire                      in_window;
  wire                      read_in_window;
  wire                      prefetch_in_window;
  wire                      watched;
  reg  [`MPF_PA_LINE_W-1:0] watch_prev;
  reg                       ruled_prev;
  reg                       started = 1'b0;

  mpf_req_filter dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_line    (lookup_line),
      .lookup_hit     (lookup_hit),
      .lookup_read_hit(lookup_read_hit),
      .insert_valid   (insert_valid),
      .insert_line    (insert_line),
      .insert_read    (insert_read)
  );

  req_filter_window window (
      .clk               (clk),
      .rst_n             (rst_n),
      .watch_line        (watch_line),
      .insert_valid      (insert_valid),
      .insert_line       (insert_line),
      .insert_read       (insert_read),
      .in_window         (in_window),
      .read_in_window    (read_in_window),
      .prefetch_in_window(prefetch_in_window)
  );

  assign watched = insert_valid && (insert_line == watch_line);

  always @(posedge clk) begin
    started    <= 1'b1;
    watch_prev <= watch_line;
    ruled_prev <= ruled;
  end

  // one arbitrary line and mode, fixed for the whole trace
  always @* begin
    if (!started) assume (!rst_n);
    if (started) assume (watch_line == watch_prev);
    if (started) assume (ruled == ruled_prev);
  end

  // one reset, then an insert every cycle, to reach the end of the window sooner
  always @* begin
    if (DENSE != 0 && started) assume (rst_n && insert_valid);
  end

  // In the ruled mode the watched line is inserted only as mpf_req does it: a
  // prefetch when the line is not in the filter, a value read when no value
  // read of it is. Other lines stay free.
  always @* begin
    if (rst_n && ruled && watched) begin
      assume (lookup_line == insert_line);
      assume (insert_read ? !lookup_read_hit : !lookup_hit);
    end
  end

  // hits of each kind exactly within the window
  always @* begin
    if (rst_n && (lookup_line == watch_line)) begin
      assert (lookup_hit == in_window);
      assert (lookup_read_hit == read_in_window);
    end
  end

  // prefetched at most once and value-read at most once within the window
  always @* begin
    if (rst_n && ruled && watched) assert (insert_read ? !read_in_window : !prefetch_in_window);
  end

endmodule
