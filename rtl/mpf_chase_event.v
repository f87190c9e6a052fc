`include "mpf_defs.vh"

module mpf_chase_event #(
    parameter integer LANES = 4,
    parameter integer DEPTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // new events, lane 0 first
    input wire [                LANES-1:0] s_valid,
    input wire [    LANES*`MPF_CEVT_W-1:0] s_kind,
    input wire [LANES*`MPF_LINK_IDX_W-1:0] s_index,

    // one event per cycle toward the link table
    output wire                       m_valid,
    output wire [`MPF_LINK_IDX_W-1:0] m_index,
    output wire [    `MPF_CEVT_W-1:0] m_kind,

    // events lost to a full queue
    output wire [2:0] lost
);

  localparam integer IW = `MPF_LINK_IDX_W;
  localparam integer KW = `MPF_CEVT_W;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W:0] FULL = DEPTH[COUNT_W:0];

  // a WORD and a DUP of one index must reach the link table in order
  function conflicts;
    input [KW-1:0] a;
    input [KW-1:0] b;
    begin
      conflicts = ((a == `MPF_CEVT_WORD) && (b == `MPF_CEVT_DUP)) ||
          ((a == `MPF_CEVT_DUP) && (b == `MPF_CEVT_WORD));
    end
  endfunction

  // arrival stage
  reg [LANES-1:0] arrive_valid_reg;
  reg [KW-1:0] arrive_kind_reg[0:LANES-1];
  reg [IW-1:0] arrive_index_reg[0:LANES-1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      arrive_valid_reg <= {LANES{1'b0}};
    end else begin
      arrive_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin : p_arrive_kind
    integer a;

    for (a = 0; a < LANES; a = a + 1) begin
      arrive_kind_reg[a]  <= s_kind[a*KW+:KW];
      arrive_index_reg[a] <= s_index[a*IW+:IW];
    end
  end

  // queue, oldest at 0
  reg [KW-1:0] kind_reg[0:DEPTH-1];
  reg [IW-1:0] index_reg[0:DEPTH-1];
  reg [COUNT_W-1:0] count_reg;

  // merge with a queued or earlier arrival of the same index and kind
  reg [LANES-1:0] same;
  reg [LANES-1:0] against;
  reg [LANES-1:0] merge;
  reg [LANES-1:0] accept;
  reg [COUNT_W:0] rank[0:LANES-1];
  reg [COUNT_W:0] taken;
  reg [2:0] lost_count;

  wire pop = count_reg != {COUNT_W{1'b0}};

  always @(*) begin : p_taken
    integer a;
    integer b;
    integer j;

    taken = {(COUNT_W + 1) {1'b0}};
    lost_count = 3'd0;
    for (a = 0; a < LANES; a = a + 1) begin
      same[a] = 1'b0;
      against[a] = 1'b0;
      for (j = 0; j < DEPTH; j = j + 1) begin
        if ((j < count_reg) && (index_reg[j] == arrive_index_reg[a])) begin
          same[a] = same[a] | (kind_reg[j] == arrive_kind_reg[a]);
          against[a] = against[a] | conflicts(kind_reg[j], arrive_kind_reg[a]);
        end
      end
      for (b = 0; b < a; b = b + 1) begin
        if (arrive_valid_reg[b] && (arrive_index_reg[b] == arrive_index_reg[a])) begin
          same[a] = same[a] | (arrive_kind_reg[b] == arrive_kind_reg[a]);
          against[a] = against[a] | conflicts(arrive_kind_reg[b], arrive_kind_reg[a]);
        end
      end
      merge[a] = arrive_valid_reg[a] && same[a] && !against[a];

      // the head leaves in this cycle, so its place is free
      rank[a] = taken;
      accept[a] = arrive_valid_reg[a] && !merge[a] &&
          ({1'b0, count_reg} + taken < FULL + {{COUNT_W{1'b0}}, pop});
      if (accept[a]) begin
        taken = taken + 1'b1;
      end
      lost_count = lost_count + {2'b00, arrive_valid_reg[a] && !merge[a] && !accept[a]};
    end
  end

  // shift out the head, then append
  reg [KW-1:0] kind_next[0:DEPTH-1];
  reg [IW-1:0] index_next[0:DEPTH-1];
  wire [COUNT_W:0] base = {1'b0, count_reg} - {{COUNT_W{1'b0}}, pop};

  always @(*) begin : p_kind_2
    integer a;
    integer j;

    for (j = 0; j < DEPTH; j = j + 1) begin
      kind_next[j]  = kind_reg[j];
      index_next[j] = index_reg[j];
      if (j[COUNT_W:0] < base) begin
        if (pop && (j < DEPTH - 1)) begin
          kind_next[j]  = kind_reg[j+1];
          index_next[j] = index_reg[j+1];
        end
      end else begin
        for (a = 0; a < LANES; a = a + 1) begin
          if (accept[a] && (base + rank[a] == j[COUNT_W:0])) begin
            kind_next[j]  = arrive_kind_reg[a];
            index_next[j] = arrive_index_reg[a];
          end
        end
      end
    end
  end

  always @(posedge clk) begin : p_kind
    integer j;

    for (j = 0; j < DEPTH; j = j + 1) begin
      kind_reg[j]  <= kind_next[j];
      index_reg[j] <= index_next[j];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_reg - {{(COUNT_W - 1) {1'b0}}, pop} + taken[COUNT_W-1:0];
    end
  end

  // output register
  reg cevt_valid_reg;
  reg [IW-1:0] cevt_index_reg;
  reg [KW-1:0] cevt_kind_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cevt_valid_reg <= 1'b0;
    end else begin
      cevt_valid_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      cevt_index_reg <= index_reg[0];
      cevt_kind_reg  <= kind_reg[0];
    end
  end

  assign m_valid = rst_n && cevt_valid_reg;
  assign m_index = cevt_index_reg;
  assign m_kind  = cevt_kind_reg;
  assign lost    = lost_count;

endmodule
