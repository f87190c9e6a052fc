`include "mpf_defs.vh"

module mpf_ram_1r1w_asap7 #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 8
) (
    input wire clk,

    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,

    input wire              wen,
    input wire [ADDR_W-1:0] waddr,
    input wire [ WIDTH-1:0] wdata
);

  // macro shape: 32x46 for shallow arrays, 64x64 up to 64 words, else rows of 128x64
  localparam integer TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam integer TILE_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam integer TILE_ADDR_W = (DEPTH <= 32) ? 5 : (DEPTH <= 64) ? 6 : 7;
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? (ADDR_W - TILE_ADDR_W) : 1;
  localparam integer PAD_W = COLS * TILE_WIDTH;

  wire [PAD_W-1:0] wdata_pad;
  wire [PAD_W*ROWS-1:0] rdata_rows;
  reg [ROW_W-1:0] rrow_reg;
  wire [ROW_W-1:0] rrow;
  wire [ROW_W-1:0] wrow;

  assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};

  generate
    if (ROWS > 1) begin : g_rows
      assign rrow = raddr[ADDR_W-1:TILE_ADDR_W];
      assign wrow = waddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign rrow = 1'b0;
      assign wrow = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (ren) begin
      rrow_reg <= rrow;
    end
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_ren;
      wire row_wen;

      assign row_ren = ren && (rrow == row);
      assign row_wen = wen && (wrow == row);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_rows[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_wen),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_rows[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_wen),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_rows[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_wen),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  endgenerate

  assign rdata = rdata_rows[rrow_reg*PAD_W+:WIDTH];

endmodule
