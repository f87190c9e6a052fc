`include "mpf_defs.vh"

module req_filter_props (
    input wire clk,
    input wire rst_n,

    input wire [`MPF_PA_LINE_W-1:0] lookup_line,
    input wire                      lookup_hit,
    input wire                      lookup_read_hit,
    input wire                      insert_valid,
    input wire [`MPF_PA_LINE_W-1:0] insert_line,
    input wire                      insert_read
);

  localparam integer ENTRIES = `MPF_FILTER_ENTRIES;

  reg     [`MPF_PA_LINE_W-1:0] history        [0:ENTRIES-1];
  reg     [       ENTRIES-1:0] history_valid;
  reg     [       ENTRIES-1:0] history_read;
  reg                          in_window;
  reg                          read_in_window;
  integer                      i;

  // last ENTRIES inserts, newest first
  always @(posedge clk) begin
    if (!rst_n) begin
      history_valid <= {ENTRIES{1'b0}};
    end else if (insert_valid) begin
      history_valid <= {history_valid[ENTRIES-2:0], 1'b1};
      history_read  <= {history_read[ENTRIES-2:0], insert_read};
      history[0]    <= insert_line;
      for (i = 1; i < ENTRIES; i = i + 1) begin
        history[i] <= history[i-1];
      end
    end
  end

  always @* begin
    in_window = 1'b0;
    read_in_window = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (history_valid[i] && (history[i] == lookup_line)) begin
        in_window = 1'b1;
        if (history_read[i]) read_in_window = 1'b1;
      end
    end
  end

  // hit of each kind exactly within the window
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_hit == in_window);
  a_read_window :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read_hit == read_in_window);

endmodule

bind mpf_req_filter req_filter_props u_req_filter_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .lookup_line    (lookup_line),
    .lookup_hit     (lookup_hit),
    .lookup_read_hit(lookup_read_hit),
    .insert_valid   (insert_valid),
    .insert_line    (insert_line),
    .insert_read    (insert_read)
);
