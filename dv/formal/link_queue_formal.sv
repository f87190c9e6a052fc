module link_queue_formal #(
    parameter integer DEPTH = 8,
    parameter integer PTR_W = 3,
    parameter integer DATA_W = 2,
    parameter integer VERDICT_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [         1:0] push_valid,
    input wire [2*DATA_W-1:0] push_data,

    input wire [            1:0] verdict_write,
    input wire [    2*PTR_W-1:0] verdict_slot,
    input wire [2*VERDICT_W-1:0] verdict_data,

    input wire pop
);

  wire [          1:0] push_accept;
  wire [  2*PTR_W-1:0] push_slot;
  wire                 head_valid;
  wire [    PTR_W-1:0] head_slot;
  wire [   DATA_W-1:0] head_data;
  wire [VERDICT_W-1:0] head_verdict;

  reg                  started = 1'b0;

  mpf_link_queue #(
      .DEPTH    (DEPTH),
      .PTR_W    (PTR_W),
      .DATA_W   (DATA_W),
      .VERDICT_W(VERDICT_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .push_valid   (push_valid),
      .push_data    (push_data),
      .push_accept  (push_accept),
      .push_slot    (push_slot),
      .verdict_write(verdict_write),
      .verdict_slot (verdict_slot),
      .verdict_data (verdict_data),
      .pop          (pop),
      .head_valid   (head_valid),
      .head_slot    (head_slot),
      .head_data    (head_data),
      .head_verdict (head_verdict)
  );

  always @(posedge clk) started <= 1'b1;

  // reset in the first cycle
  always @* begin
    if (!started) assume (!rst_n);
  end

endmodule
