module xlat_queue_formal #(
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
    input wire                   m_ready
);

  wire [  LANES-1:0] s_drop;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [COUNT_W-1:0] count;

  wire [  COUNT_W:0] expect_count;
  wire [  LANES-1:0] expect_accept;
  wire               expect_valid;
  wire [  WIDTH-1:0] expect_data;
  reg                started = 1'b0;

  mpf_xlat_queue #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .LANES  (LANES),
      .BYPASS (BYPASS),
      .COUNT_W(COUNT_W)
  ) dut (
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

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n);
  end

  always @* begin
    if (rst_n) begin
      assert (s_drop == (s_valid & ~expect_accept));
      assert (m_valid == expect_valid);
      if (m_valid) assert (m_data == expect_data);
      assert ({1'b0, count} == expect_count);
      assert (expect_count <= DEPTH);
    end
  end

endmodule
