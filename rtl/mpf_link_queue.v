`include "mpf_defs.vh"

module mpf_link_queue #(
    parameter integer DEPTH = 32,
    parameter integer PTR_W = 5,
    parameter integer DATA_W = 64,
    parameter integer VERDICT_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // two pushes per cycle, port 0 older
    input  wire [         1:0] push_valid,
    input  wire [2*DATA_W-1:0] push_data,
    output wire [         1:0] push_accept,
    output wire [ 2*PTR_W-1:0] push_slot,

    // late verdicts for waiting entries
    input wire [            1:0] verdict_write,
    input wire [    2*PTR_W-1:0] verdict_slot,
    input wire [2*VERDICT_W-1:0] verdict_data,

    // head
    input  wire                 pop,
    output wire                 head_valid,
    output wire [    PTR_W-1:0] head_slot,
    output wire [   DATA_W-1:0] head_data,
    output wire [VERDICT_W-1:0] head_verdict
);

  localparam [PTR_W:0] FULL = DEPTH[PTR_W:0];

  reg  [DEPTH*DATA_W-1:0] data_reg;
  reg  [   VERDICT_W-1:0] verdict_reg[0:DEPTH-1];
  reg  [       PTR_W-1:0] head_reg;
  reg  [       PTR_W-1:0] tail_reg;
  reg  [         PTR_W:0] count_reg;
  reg  [         PTR_W:0] count_next;

  wire                    accept0;
  wire                    accept1;
  wire [       PTR_W-1:0] slot0;
  wire [       PTR_W-1:0] slot1;
  wire [             1:0] pushes;
  wire                    do_pop;

  // admission counts the older push first
  assign accept0 = push_valid[0] && (count_reg < FULL);
  assign accept1 = push_valid[1] && ((count_reg + {{PTR_W{1'b0}}, accept0}) < FULL);
  assign slot0   = tail_reg;
  assign slot1   = tail_reg + {{(PTR_W - 1) {1'b0}}, accept0};
  assign pushes  = {1'b0, accept0} + {1'b0, accept1};
  assign do_pop  = pop && (count_reg != 0);

  always @(*) begin
    count_next = count_reg + {{(PTR_W - 1) {1'b0}}, pushes} - {{PTR_W{1'b0}}, do_pop};
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      head_reg  <= head_reg + {{(PTR_W - 1) {1'b0}}, do_pop};
      tail_reg  <= tail_reg + {{(PTR_W - 2) {1'b0}}, pushes};
      count_reg <= count_next;
    end
  end

  // payload needs no reset, occupancy is tracked by the pointers
  // a flat vector keeps the payload in flops, since a two-write array cannot map to a 1R1W macro
  always @(posedge clk) begin : p_data
    integer slot;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (accept0 && slot0 == slot[PTR_W-1:0]) begin
        data_reg[slot*DATA_W+:DATA_W] <= push_data[0+:DATA_W];
      end
      if (accept1 && slot1 == slot[PTR_W-1:0]) begin
        data_reg[slot*DATA_W+:DATA_W] <= push_data[DATA_W+:DATA_W];
      end
    end
  end

  // a push clears the verdict, a later write fills it
  always @(posedge clk) begin
    if (verdict_write[0]) begin
      verdict_reg[verdict_slot[0+:PTR_W]] <= verdict_data[0+:VERDICT_W];
    end
    if (verdict_write[1]) begin
      verdict_reg[verdict_slot[PTR_W+:PTR_W]] <= verdict_data[VERDICT_W+:VERDICT_W];
    end
    if (accept0) begin
      verdict_reg[slot0] <= {VERDICT_W{1'b0}};
    end
    if (accept1) begin
      verdict_reg[slot1] <= {VERDICT_W{1'b0}};
    end
  end

  assign push_accept = {accept1, accept0};
  assign push_slot = {slot1, slot0};
  assign head_valid = (count_reg != 0);
  assign head_slot = head_reg;
  assign head_data = data_reg[head_reg*DATA_W+:DATA_W];
  assign head_verdict = verdict_reg[head_reg];

endmodule
