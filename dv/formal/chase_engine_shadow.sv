module chase_engine_shadow #(
    parameter integer STALL_MAX = 4,
    parameter integer PASS_MAX  = 9
) (
    input wire clk,
    input wire rst_n,
    input wire ctx_switch,

    input wire s_valid,
    input wire s_ready,
    input wire m_done_valid,

    output wire stall_ok,
    output wire pass_ok,
    output wire done_known
);

  // consecutive cycles with s_ready low
  reg [4:0] stall_reg;

  // ages of the accepted entries not yet done, oldest first
  reg [1:0] count_reg;
  reg [4:0] age_reg[0:1];

  wire accept = s_valid & s_ready;

  assign stall_ok = stall_reg <= STALL_MAX;
  assign pass_ok = (count_reg == 2'd0) | (age_reg[0] <= PASS_MAX);
  assign done_known = ~m_done_valid | (count_reg != 2'd0);

  always @(posedge clk) begin
    if (!rst_n || s_ready) begin
      stall_reg <= 5'd0;
    end else if (stall_reg != 5'h1f) begin
      stall_reg <= stall_reg + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctx_switch) begin
      count_reg <= 2'd0;
    end else begin
      count_reg <= count_reg + {1'b0, accept} - {1'b0, m_done_valid & (count_reg != 2'd0)};
      if (m_done_valid) begin
        age_reg[0] <= (age_reg[1] == 5'h1f) ? age_reg[1] : age_reg[1] + 5'd1;
        if (accept) begin
          if (count_reg == 2'd2) age_reg[1] <= 5'd0;
          else age_reg[0] <= 5'd0;
        end
      end else begin
        age_reg[0] <= (age_reg[0] == 5'h1f) ? age_reg[0] : age_reg[0] + 5'd1;
        age_reg[1] <= (age_reg[1] == 5'h1f) ? age_reg[1] : age_reg[1] + 5'd1;
        if (accept) age_reg[count_reg[0]] <= 5'd0;
      end
    end
  end

endmodule
