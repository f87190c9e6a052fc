`include "mpf_defs.vh"

module mpf_xlat_queue #(
    parameter integer DEPTH   = 4,
    parameter integer WIDTH   = 8,
    parameter integer LANES   = 1,
    parameter integer BYPASS  = 1,
    parameter integer COUNT_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input  wire [      LANES-1:0] s_valid,
    input  wire [LANES*WIDTH-1:0] s_data,
    output wire [      LANES-1:0] s_drop,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire [COUNT_W-1:0] count
);

  localparam [COUNT_W:0] FULL = DEPTH[COUNT_W:0];

  reg  [  WIDTH-1:0] data_reg   [0:DEPTH-1];
  reg  [  WIDTH-1:0] data_next  [0:DEPTH-1];
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;

  reg  [  LANES-1:0] accept;
  reg  [  COUNT_W:0] rank       [0:LANES-1];
  reg  [  COUNT_W:0] taken;
  wire               pop;
  wire               shift;
  wire [  COUNT_W:0] base;
  reg  [  COUNT_W:0] position;


  // admission against the occupancy at the start of the cycle
  always @* begin : p_taken
    integer i;

    taken = {(COUNT_W + 1) {1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      rank[i]   = taken;
      accept[i] = s_valid[i] && ({1'b0, count_reg} + taken < FULL);
      if (accept[i]) begin
        taken = taken + 1'b1;
      end
    end
  end

  assign s_drop = s_valid & ~accept;

  // head, or the oldest arrival when empty
  generate
    if (BYPASS != 0) begin : g_bypass
      reg     [WIDTH-1:0] first_data;
      integer             k;

      always @* begin
        first_data = s_data[WIDTH-1:0];
        for (k = LANES - 1; k >= 0; k = k - 1) begin
          if (s_valid[k]) begin
            first_data = s_data[k*WIDTH+:WIDTH];
          end
        end
      end

      assign m_valid = (count_reg != {COUNT_W{1'b0}}) || (|s_valid);
      assign m_data  = (count_reg != {COUNT_W{1'b0}}) ? data_reg[0] : first_data;
    end else begin : g_registered
      assign m_valid = count_reg != {COUNT_W{1'b0}};
      assign m_data  = data_reg[0];
    end
  endgenerate

  assign pop   = m_valid && m_ready;

  // a stored entry popped in a clear cycle is gone with the rest
  assign shift = pop && (!clear || (count_reg == {COUNT_W{1'b0}}));
  assign base  = clear ? {(COUNT_W + 1) {1'b0}} : {1'b0, count_reg};

  // stored entries then accepted arrivals, shifted by the pop
  always @* begin : p_data_2
    integer i;
    integer j;

    for (j = 0; j < DEPTH; j = j + 1) begin
      data_next[j] = data_reg[j];
      position = j[COUNT_W:0] + {{COUNT_W{1'b0}}, shift};
      if (position < base) begin
        if (shift && (j < DEPTH - 1)) begin
          data_next[j] = data_reg[j+1];
        end
      end else begin
        for (i = 0; i < LANES; i = i + 1) begin
          if (accept[i] && (base + rank[i] == position)) begin
            data_next[j] = s_data[i*WIDTH+:WIDTH];
          end
        end
      end
    end
    count_next = base[COUNT_W-1:0] + taken[COUNT_W-1:0] - {{(COUNT_W - 1) {1'b0}}, shift};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  always @(posedge clk) begin : p_data
    integer j;

    for (j = 0; j < DEPTH; j = j + 1) begin
      data_reg[j] <= data_next[j];
    end
  end

  assign count = count_reg;

endmodule
