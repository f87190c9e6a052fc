module xlat_queue_shadow #(
    parameter integer DEPTH   = 4,
    parameter integer WIDTH   = 2,
    parameter integer LANES   = 2,
    parameter integer BYPASS  = 1,
    parameter integer COUNT_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [      LANES-1:0] s_valid,
    input wire [LANES*WIDTH-1:0] s_data,
    input wire                   pop,

    output reg  [COUNT_W:0] count,
    output reg  [LANES-1:0] accept,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data
);

  reg     [  WIDTH-1:0] data_reg   [      0:DEPTH-1];
  reg     [  WIDTH-1:0] joined     [0:DEPTH+LANES-1];
  reg     [  WIDTH-1:0] data_next  [      0:DEPTH-1];
  reg     [COUNT_W+1:0] length;
  reg     [COUNT_W+1:0] stored;
  reg     [COUNT_W+1:0] skip;
  reg     [  COUNT_W:0] count_next;
  integer               i;

  // stored entries then the accepted arrivals of this cycle
  always @* begin
    for (i = 0; i < DEPTH + LANES; i = i + 1) begin
      joined[i] = {WIDTH{1'b0}};
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (i < count) joined[i] = data_reg[i];
    end
    length = {1'b0, count};
    for (i = 0; i < LANES; i = i + 1) begin
      accept[i] = s_valid[i] && (length < DEPTH);
      if (accept[i]) begin
        joined[length] = s_data[i*WIDTH+:WIDTH];
        length = length + 1'b1;
      end
    end
  end

  assign head_valid = (BYPASS != 0) ? (length != 0) : (count != 0);
  assign head_data  = joined[0];

  // the pop takes the head, a clear then removes what was stored
  always @* begin
    stored = {1'b0, count};
    skip   = {(COUNT_W + 2) {1'b0}};
    if (pop && head_valid) begin
      skip   = 1;
      stored = (count != 0) ? stored - 1'b1 : stored;
    end
    if (clear) begin
      skip = skip + stored;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      data_next[i] = (i + skip < DEPTH + LANES) ? joined[i+skip] : {WIDTH{1'b0}};
    end
    count_next = length - skip;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count <= {(COUNT_W + 1) {1'b0}};
    end else begin
      count <= count_next;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      data_reg[i] <= data_next[i];
    end
  end

endmodule
