`include "mpf_defs.vh"

module mpf_req_filter (
    input wire clk,
    input wire rst_n,

    input  wire [`MPF_PA_LINE_W-1:0] lookup_line,
    output wire                      lookup_hit,

    input wire                      insert_valid,
    input wire [`MPF_PA_LINE_W-1:0] insert_line
);

  // One slot more than the window is kept free, and the offered line is
  // written into it in every cycle. Only the valid bits and the pointer wait
  // for insert_valid, so the write enables of the line flops never depend on
  // the lookup of the same cycle. The lines are one flat vector, because the
  // flow would map a 65-entry array as a memory.
  localparam integer SLOTS = `MPF_FILTER_ENTRIES + 1;
  localparam integer PTR_W = $clog2(SLOTS);
  localparam integer LAST = SLOTS - 1;

  reg [SLOTS-1:0] valid_reg;
  reg [SLOTS*`MPF_PA_LINE_W-1:0] line_reg;
  reg [PTR_W-1:0] ptr_reg;
  reg [SLOTS-1:0] match;
  wire [PTR_W-1:0] ptr_next = (ptr_reg == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : ptr_reg + 1'b1;

  always @(*) begin : p_match
    integer i;

    for (i = 0; i < SLOTS; i = i + 1) begin
      match[i] = valid_reg[i] & (line_reg[i*`MPF_PA_LINE_W+:`MPF_PA_LINE_W] == lookup_line);
    end
  end

  assign lookup_hit = |match;

  // the oldest line leaves as the newest takes the free slot
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SLOTS{1'b0}};
      ptr_reg   <= {PTR_W{1'b0}};
    end else if (insert_valid) begin
      valid_reg[ptr_reg]  <= 1'b1;
      valid_reg[ptr_next] <= 1'b0;
      ptr_reg             <= ptr_next;
    end
  end

  always @(posedge clk) begin : p_line
    integer i;

    for (i = 0; i < SLOTS; i = i + 1) begin
      if (ptr_reg == i[PTR_W-1:0]) begin
        line_reg[i*`MPF_PA_LINE_W+:`MPF_PA_LINE_W] <= insert_line;
      end
    end
  end

endmodule
