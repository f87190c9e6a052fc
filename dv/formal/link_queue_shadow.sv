module link_queue_shadow #(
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
    input wire [         1:0] push_accept,
    input wire [ 2*PTR_W-1:0] push_slot,

    input wire [            1:0] verdict_write,
    input wire [    2*PTR_W-1:0] verdict_slot,
    input wire [2*VERDICT_W-1:0] verdict_data,

    input wire pop,

    output reg  [    PTR_W+1:0] count,
    output wire [   DATA_W-1:0] head_data,
    output wire [    PTR_W-1:0] head_slot,
    output wire [VERDICT_W-1:0] head_verdict,
    output reg  [          1:0] push_clash,
    output wire                 push_same_slot,
    output reg  [          1:0] verdict_live
);

  reg     [   DATA_W-1:0] data_reg    [0:DEPTH-1];
  reg     [    PTR_W-1:0] slot_reg    [0:DEPTH-1];
  reg     [VERDICT_W-1:0] verdict_reg [0:DEPTH-1];

  reg     [   DATA_W-1:0] data_next   [0:DEPTH+1];
  reg     [    PTR_W-1:0] slot_next   [0:DEPTH+1];
  reg     [VERDICT_W-1:0] verdict_next[0:DEPTH+1];
  reg     [    PTR_W+1:0] count_next;
  reg     [    PTR_W+1:0] kept;
  wire                    do_pop;
  integer                 i;
  integer                 w;

  assign do_pop = pop && (count != 0);
  assign head_data = data_reg[0];
  assign head_slot = slot_reg[0];
  assign head_verdict = verdict_reg[0];
  assign push_same_slot = (&push_accept) && (push_slot[0+:PTR_W] == push_slot[PTR_W+:PTR_W]);

  // ownership of slots
  always @* begin
    push_clash   = 2'b00;
    verdict_live = 2'b00;
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (w = 0; w < 2; w = w + 1) begin
        if ((i < count) && !(do_pop && (i == 0))) begin
          if (push_accept[w] && (slot_reg[i] == push_slot[w*PTR_W+:PTR_W])) begin
            push_clash[w] = 1'b1;
          end
        end
        if ((i < count) && (slot_reg[i] == verdict_slot[w*PTR_W+:PTR_W])) begin
          verdict_live[w] = 1'b1;
        end
      end
    end
  end

  // verdicts, pop, then pushes in lane order
  always @* begin
    for (i = 0; i < DEPTH + 2; i = i + 1) begin
      data_next[i]    = {DATA_W{1'b0}};
      slot_next[i]    = {PTR_W{1'b0}};
      verdict_next[i] = {VERDICT_W{1'b0}};
    end

    kept = count - {{(PTR_W + 1) {1'b0}}, do_pop};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if ((i < count) && !(do_pop && (i == 0))) begin
        data_next[i-(do_pop?1 : 0)] = data_reg[i];
        slot_next[i-(do_pop?1 : 0)] = slot_reg[i];
        verdict_next[i-(do_pop?1 : 0)] = verdict_reg[i];
        for (w = 0; w < 2; w = w + 1) begin
          if (verdict_write[w] && (slot_reg[i] == verdict_slot[w*PTR_W+:PTR_W])) begin
            verdict_next[i-(do_pop?1 : 0)] = verdict_data[w*VERDICT_W+:VERDICT_W];
          end
        end
      end
    end

    count_next = kept;
    for (w = 0; w < 2; w = w + 1) begin
      if (push_accept[w]) begin
        data_next[count_next]    = push_data[w*DATA_W+:DATA_W];
        slot_next[count_next]    = push_slot[w*PTR_W+:PTR_W];
        verdict_next[count_next] = {VERDICT_W{1'b0}};
        count_next               = count_next + 1'b1;
      end
    end
  end

  // a clear empties the queue, pushes of its cycle included
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= {(PTR_W + 2) {1'b0}};
    end else begin
      count <= count_next;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      data_reg[i]    <= data_next[i];
      slot_reg[i]    <= slot_next[i];
      verdict_reg[i] <= verdict_next[i];
    end
  end

endmodule
