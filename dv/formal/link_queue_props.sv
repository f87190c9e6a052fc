module link_queue_props #(
    parameter integer DEPTH = 32,
    parameter integer PTR_W = 5,
    parameter integer DATA_W = 64,
    parameter integer VERDICT_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [         1:0] push_valid,
    input wire [2*DATA_W-1:0] push_data,
    input wire [         1:0] push_accept,
    input wire [ 2*PTR_W-1:0] push_slot,

    input wire [            1:0] verdict_write,
    input wire [    2*PTR_W-1:0] verdict_slot,
    input wire [2*VERDICT_W-1:0] verdict_data,

    input wire                 pop,
    input wire                 head_valid,
    input wire [    PTR_W-1:0] head_slot,
    input wire [   DATA_W-1:0] head_data,
    input wire [VERDICT_W-1:0] head_verdict
);

  wire [    PTR_W+1:0] count;
  wire [   DATA_W-1:0] expect_data;
  wire [    PTR_W-1:0] expect_slot;
  wire [VERDICT_W-1:0] expect_verdict;
  wire [          1:0] push_clash;
  wire                 push_same_slot;
  wire [          1:0] verdict_live;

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

  // environment
  m_verdict_live0 :
  assume property (@(posedge clk) disable iff (!rst_n) !verdict_write[0] || verdict_live[0]);
  m_verdict_live1 :
  assume property (@(posedge clk) disable iff (!rst_n) !verdict_write[1] || verdict_live[1]);
  m_verdict_distinct :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(&verdict_write) || verdict_slot[0+:PTR_W] != verdict_slot[PTR_W+:PTR_W]);

  // order, loss and duplication
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != 0));
  a_head_data :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid || head_data == expect_data);
  a_head_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid || head_slot == expect_slot);
  a_head_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      !head_valid || head_verdict == expect_verdict);
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  // admission
  a_accept_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (push_accept & ~push_valid) == 2'b00);
  a_older_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(push_valid[0] && !push_accept[0] && push_accept[1]));
  a_room0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(push_valid[0] && count < DEPTH) || push_accept[0]);
  a_room1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(push_valid[1] && count + push_valid[0] < DEPTH) || push_accept[1]);

  // one owner per slot
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) push_clash == 2'b00);
  a_slot_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !push_same_slot);

endmodule

bind mpf_link_queue link_queue_props #(
    .DEPTH    (DEPTH),
    .PTR_W    (PTR_W),
    .DATA_W   (DATA_W),
    .VERDICT_W(VERDICT_W)
) u_link_queue_props (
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
