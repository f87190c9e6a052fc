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

  wire [    PTR_W+1:0] count;
  wire [   DATA_W-1:0] expect_data;
  wire [    PTR_W-1:0] expect_slot;
  wire [VERDICT_W-1:0] expect_verdict;
  wire [          1:0] push_clash;
  wire                 push_same_slot;
  wire [          1:0] verdict_live;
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

  link_queue_shadow #(
      .DEPTH    (DEPTH),
      .PTR_W    (PTR_W),
      .DATA_W   (DATA_W),
      .VERDICT_W(VERDICT_W)
  ) shadow (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .push_valid    (push_valid),
      .push_data     (push_data),
      .push_accept   (push_accept),
      .push_slot     (push_slot),
      .verdict_write (verdict_write),
      .verdict_slot  (verdict_slot),
      .verdict_data  (verdict_data),
      .pop           (pop),
      .count         (count),
      .head_data     (expect_data),
      .head_slot     (expect_slot),
      .head_verdict  (expect_verdict),
      .push_clash    (push_clash),
      .push_same_slot(push_same_slot),
      .verdict_live  (verdict_live)
  );

  always @(posedge clk) started <= 1'b1;

  // environment
  always @* begin
    if (!started) assume (!rst_n);
    if (rst_n && verdict_write[0]) assume (verdict_live[0]);
    if (rst_n && verdict_write[1]) assume (verdict_live[1]);
    if (rst_n && (&verdict_write)) assume (verdict_slot[0+:PTR_W] != verdict_slot[PTR_W+:PTR_W]);
  end

  always @* begin
    if (rst_n) begin
      assert (head_valid == (count != 0));
      if (head_valid) assert (head_data == expect_data);
      if (head_valid) assert (head_slot == expect_slot);
      if (head_valid) assert (head_verdict == expect_verdict);
      assert (count <= DEPTH);
      assert ((push_accept & ~push_valid) == 2'b00);
      assert (!(push_valid[0] && !push_accept[0] && push_accept[1]));
      if (push_valid[0] && (count < DEPTH)) assert (push_accept[0]);
      if (push_valid[1] && (count + push_valid[0] < DEPTH)) assert (push_accept[1]);
      assert (push_clash == 2'b00);
      assert (!push_same_slot);
    end
  end

endmodule
