`include "mpf_defs.vh"

module mpf_link_direct #(
    parameter integer DEPTH = 4
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  clear,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    // predicting slots of one op
    input wire [          `MPF_LINK_SLOTS-1:0] in_valid,
    input wire [`MPF_LINK_SLOTS*`MPF_VA_W-1:0] in_va,
    input wire [          `MPF_LINK_SLOTS-1:0] in_va_ok,
    input wire [          `MPF_LINK_IDX_W-1:0] in_index,
    input wire [               `MPF_GEN_W-1:0] in_gen,
    input wire                                 in_kill,
    input wire [           `MPF_VA_LINE_W-1:0] in_kill_line,

    output wire                    m_valid,
    output wire [   `MPF_VA_W-1:0] m_va,
    output wire                    m_va_ok,
    output wire                    m_canon,
    output wire                    m_null,
    output wire [`MPF_PF_ID_W-1:0] m_pf_id,
    output wire [  `MPF_GEN_W-1:0] m_gen,

    output reg [2:0] drop_count,
    output reg [3:0] stale_count
);

  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer VW = `MPF_VA_W;
  localparam integer LW = `MPF_VA_LINE_W;
  localparam integer PW = `MPF_PF_ID_W;
  localparam integer GW = `MPF_GEN_W;
  localparam integer ITEM_W = VW + 3 + PW + GW;

  // item fields
  localparam integer ITEM_VA_OK = VW;
  localparam integer ITEM_CANON = VW + 1;
  localparam integer ITEM_NULL = VW + 2;
  localparam integer ITEM_PF_ID = VW + 3;
  localparam integer ITEM_GEN = ITEM_PF_ID + PW;

  // line compares and address checks ahead of the stage register, so that the
  // bypass into mpf_xlat starts from flops
  reg [S*S-1:0] same_line;
  reg [  S-1:0] kill_match;
  reg [  S-1:0] canon;
  reg [  S-1:0] null_page;
  always @(*) begin : p_compare
    integer s;
    integer t;

    same_line = {(S * S) {1'b0}};
    for (s = 0; s < S; s = s + 1) begin
      kill_match[s] = in_va[s*VW+`MPF_LINE_OFF_W+:LW] == in_kill_line;
      for (t = 0; t < s; t = t + 1) begin
        same_line[s*S+t] = in_va[t*VW+`MPF_LINE_OFF_W+:LW] == in_va[s*VW+`MPF_LINE_OFF_W+:LW];
      end
      canon[s] = (&in_va[s*VW+`MPF_CANON_MSB+:VW-`MPF_CANON_MSB]) ||
          !(|in_va[s*VW+`MPF_CANON_MSB+:VW-`MPF_CANON_MSB]);
      null_page[s] = !(|in_va[s*VW+`MPF_PAGE_OFF_W+:`MPF_CANON_MSB-`MPF_PAGE_OFF_W+1]);
    end
  end

  // candidate stage
  reg [S-1:0] valid_reg;
  reg [S*VW-1:0] va_reg;
  reg [S-1:0] va_ok_reg;
  reg [S-1:0] canon_reg;
  reg [S-1:0] null_reg;
  reg [S*S-1:0] same_line_reg;
  reg [S-1:0] kill_match_reg;
  reg kill_reg;
  reg [`MPF_LINK_IDX_W-1:0] index_reg;
  reg [GW-1:0] gen_reg;
  reg current_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {S{1'b0}};
    end else begin
      valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    va_reg         <= in_va;
    va_ok_reg      <= in_va_ok;
    canon_reg      <= canon;
    null_reg       <= null_page;
    same_line_reg  <= same_line;
    kill_match_reg <= kill_match;
    kill_reg       <= in_kill;
    index_reg      <= in_index;
    gen_reg        <= in_gen;
    current_reg    <= in_gen == ctx_gen;
  end

  // one candidate per line, lowest slot first, none in the hop line
  reg [S-1:0] keep;
  always @(*) begin : p_keep
    integer s;
    integer t;

    for (s = 0; s < S; s = s + 1) begin
      keep[s] = valid_reg[s] && !(kill_reg && kill_match_reg[s]);
      for (t = 0; t < s; t = t + 1) begin
        if (valid_reg[t] && same_line_reg[s*S+t]) begin
          keep[s] = 1'b0;
        end
      end
    end
  end

  reg [PW-2:0] slot_id;
  reg [ITEM_W*S-1:0] item;
  always @(*) begin : p_item
    integer s;

    for (s = 0; s < S; s = s + 1) begin
      slot_id = {(PW - 1) {1'b0}};
      slot_id[`MPF_LINK_SLOT_W+:`MPF_LINK_IDX_W] = index_reg;
      slot_id[0+:`MPF_LINK_SLOT_W] = s[`MPF_LINK_SLOT_W-1:0];
      item[s*ITEM_W+:ITEM_W] = {
        gen_reg, 1'b1, slot_id, null_reg[s], canon_reg[s], va_ok_reg[s], va_reg[s*VW+:VW]
      };
    end
  end

  // buffer, bypassed when empty
  reg [ITEM_W-1:0] buf_reg[0:DEPTH-1];
  reg [1:0] head_reg;
  reg [1:0] tail_reg;
  reg [2:0] count_reg;
  reg [2:0] pushes;
  reg [S-1:0] push;
  reg [2*S-1:0] push_ptr;
  reg [ITEM_W-1:0] first;
  reg bypass;
  reg [2:0] room;

  // candidates of an old generation are counted here and go no further, and
  // a switch counts the buffer it clears
  wire stale = !current_reg || clear;
  reg [S-1:0] live;
  always @(*) begin : p_live
    integer s;

    live = keep & {S{!stale}};
    stale_count = clear ? {1'b0, count_reg} : 4'd0;
    for (s = 0; s < S; s = s + 1) begin
      stale_count = stale_count + {3'd0, keep[s] && stale};
    end
  end

  // the bypass item does not wait for the generation check
  always @(*) begin : p_first
    integer s;

    first = {ITEM_W{1'b0}};
    for (s = S - 1; s >= 0; s = s - 1) begin
      if (keep[s]) begin
        first = item[s*ITEM_W+:ITEM_W];
      end
    end
  end

  always @(*) begin : p_bypass
    integer s;

    bypass = 1'b0;
    pushes = 3'd0;
    drop_count = 3'd0;
    room = DEPTH[2:0] - count_reg + ((count_reg != 3'd0) ? 3'd1 : 3'd0);
    for (s = 0; s < S; s = s + 1) begin
      push[s] = 1'b0;
      push_ptr[s*2+:2] = tail_reg + pushes[1:0];
      if (live[s]) begin
        if (count_reg == 3'd0 && !bypass) begin
          bypass = 1'b1;
        end else if (pushes < room) begin
          push[s] = 1'b1;
          pushes  = pushes + 3'd1;
        end else begin
          drop_count = drop_count + 3'd1;
        end
      end
    end
  end

  wire [ITEM_W-1:0] out_item = (count_reg != 3'd0) ? buf_reg[head_reg] : first;
  wire pop = (count_reg != 3'd0);
  wire head_current = buf_reg[head_reg][ITEM_GEN+:GW] == ctx_gen;
  wire first_current = gen_reg == ctx_gen;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_reg  <= 2'd0;
      tail_reg  <= 2'd0;
      count_reg <= 3'd0;
    end else begin
      head_reg  <= head_reg + {1'b0, pop};
      tail_reg  <= tail_reg + pushes[1:0];
      count_reg <= count_reg + pushes - {2'b00, pop};
    end
  end

  always @(posedge clk) begin : p_buffer_write
    integer slot;

    for (slot = 0; slot < S; slot = slot + 1) begin
      if (push[slot]) begin
        buf_reg[push_ptr[slot*2+:2]] <= item[slot*ITEM_W+:ITEM_W];
      end
    end
  end

  assign m_valid = (count_reg != 3'd0) ? head_current : (bypass && first_current);
  assign m_va = out_item[VW-1:0];
  assign m_va_ok = out_item[ITEM_VA_OK];
  assign m_canon = out_item[ITEM_CANON];
  assign m_null = out_item[ITEM_NULL];
  assign m_pf_id = out_item[ITEM_PF_ID+:PW];
  assign m_gen = out_item[ITEM_GEN+:GW];

endmodule
