`include "mpf_defs.vh"

// Chain-select flip queue of one link bank: up to four flips in, one out per
// cycle, and the count of those lost to a full queue
module mpf_link_flip (
    input wire clk,
    input wire rst_n,

    input wire [                `MPF_LINK_SLOTS-1:0] flip,
    input wire [`MPF_LINK_SLOTS*`MPF_CSEL_IDX_W-1:0] flip_index,

    output wire                       m_flip_valid,
    output wire [`MPF_CSEL_IDX_W-1:0] m_flip_index,
    output wire [                2:0] lost
);

  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer FLIP_DEPTH = 8;

  reg [`MPF_CSEL_IDX_W-1:0] flip_fifo_reg[0:FLIP_DEPTH-1];
  reg [2:0] flip_head_reg;
  reg [2:0] flip_tail_reg;
  reg [3:0] flip_count_reg;
  reg [2:0] flip_pushes;
  reg [2:0] flip_lost;
  reg [S-1:0] flip_write;
  reg [3*S-1:0] flip_write_ptr;
  wire flip_pop = (flip_count_reg != 4'd0);

  // flips beyond the free space are lost; each slot's place comes from a
  // count of the lower flips, so the slots do not wait on each other
  reg [3:0] flip_room;
  reg [2:0] flips_below;

  always @(*) begin : p_flip_pushes
    integer i;
    integer j;

    flip_room   = FLIP_DEPTH[3:0] - flip_count_reg;
    flip_pushes = 3'd0;
    flip_lost   = 3'd0;
    flips_below = 3'd0;
    for (i = 0; i < S; i = i + 1) begin
      flips_below = 3'd0;
      for (j = 0; j < i; j = j + 1) begin
        flips_below = flips_below + {2'b00, flip[j]};
      end
      flip_write[i] = flip[i] && ({1'b0, flips_below} < flip_room);
      flip_write_ptr[i*3+:3] = flip_tail_reg + flips_below;
      flip_pushes = flip_pushes + {2'b00, flip_write[i]};
      flip_lost = flip_lost + {2'b00, flip[i] && !flip_write[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flip_head_reg  <= 3'd0;
      flip_tail_reg  <= 3'd0;
      flip_count_reg <= 4'd0;
    end else begin
      flip_head_reg  <= flip_head_reg + {2'b00, flip_pop};
      flip_tail_reg  <= flip_tail_reg + flip_pushes;
      flip_count_reg <= flip_count_reg + {1'b0, flip_pushes} - {3'b000, flip_pop};
    end
  end

  always @(posedge clk) begin : p_flip_fifo
    integer slot;

    for (slot = 0; slot < S; slot = slot + 1) begin
      if (flip_write[slot]) begin
        flip_fifo_reg[flip_write_ptr[slot*3+:3]] <= flip_index[slot*`MPF_CSEL_IDX_W+:`MPF_CSEL_IDX_W];
      end
    end
  end

  assign m_flip_valid = flip_pop;
  assign m_flip_index = flip_fifo_reg[flip_head_reg];

  assign lost = flip_lost;

endmodule
