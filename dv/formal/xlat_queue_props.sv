module xlat_queue_props #(
    parameter integer DEPTH   = 4,
    parameter integer WIDTH   = 8,
    parameter integer LANES   = 1,
    parameter integer BYPASS  = 1,
    parameter integer COUNT_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [      LANES-1:0] s_valid,
    input wire [LANES*WIDTH-1:0] s_data,
    input wire [      LANES-1:0] s_drop,

    input wire               m_valid,
    input wire               m_ready,
    input wire [  WIDTH-1:0] m_data,
    input wire [COUNT_W-1:0] count
);

  wire [COUNT_W:0] expect_count;
  wire [LANES-1:0] expect_accept;
  wire             expect_valid;
  wire [WIDTH-1:0] expect_data;

  xlat_queue_shadow #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .LANES  (LANES),
      .BYPASS (BYPASS),
      .COUNT_W(COUNT_W)
  ) shadow (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .s_valid   (s_valid),
      .s_data    (s_data),
      .pop       (m_valid && m_ready),
      .count     (expect_count),
      .accept    (expect_accept),
      .head_valid(expect_valid),
      .head_data (expect_data)
  );

  // admission against the occupancy at the start of the cycle
  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n) s_drop == (s_valid & ~expect_accept));

  // order, loss and duplication
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == expect_valid);
  a_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_data == expect_data);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, count} == expect_count);
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) expect_count <= DEPTH);

endmodule

bind mpf_xlat_queue xlat_queue_props #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .LANES  (LANES),
    .BYPASS (BYPASS),
    .COUNT_W(COUNT_W)
) u_xlat_queue_props (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .s_valid(s_valid),
    .s_data (s_data),
    .s_drop (s_drop),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
