`include "mpf_defs.vh"

module mpf_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 6
) (
    input wire clk,

    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,

    input wire              wen,
    input wire [ADDR_W-1:0] waddr,
    input wire [ WIDTH-1:0] wdata
);

`ifdef MPF_ASAP7
  localparam integer USE_MACRO = (DEPTH * WIDTH > `MPF_RAM_FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO == 0) begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (wen) begin
          mem_reg[waddr] <= wdata;
        end
      end

      // read-first: a same-cycle write to the read address is not seen
      always @(posedge clk) begin
        if (ren) begin
          rdata_reg <= mem_reg[raddr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      mpf_ram_1r1w_asap7 #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk  (clk),
          .ren  (ren),
          .raddr(raddr),
          .rdata(rdata),
          .wen  (wen),
          .waddr(waddr),
          .wdata(wdata)
      );
    end
  endgenerate

endmodule
