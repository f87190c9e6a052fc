`include "mpf_defs.vh"

module mpf_stride_cand #(
    parameter integer FIFO_DEPTH   = 4,
    parameter integer FIFO_PTR_W   = 2,
    parameter integer FIFO_COUNT_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [`MPF_D_W-1:0] ctrl_d,

    // eligible records
    input wire [                  `MPF_REC_LANES-1:0] s_valid,
    input wire [                  `MPF_REC_LANES-1:0] s_check,
    input wire [        `MPF_REC_LANES*`MPF_VA_W-1:0] s_va,
    input wire [    `MPF_REC_LANES*`MPF_STRIDE_W-1:0] s_stride,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_SET_W-1:0] s_set,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_WAY_W-1:0] s_way,
    input wire [       `MPF_REC_LANES*`MPF_GEN_W-1:0] s_gen,

    output wire                    m_cand_valid,
    output wire [   `MPF_VA_W-1:0] m_cand_va,
    output wire                    m_cand_va_ok,
    output wire [`MPF_PF_ID_W-1:0] m_cand_pf_id,
    output wire [  `MPF_GEN_W-1:0] m_cand_gen,

    // candidates lost to a full queue
    output wire [1:0] m_drop_count
);

  localparam integer LANES = `MPF_REC_LANES;
  localparam integer VA_W = `MPF_VA_W;
  localparam integer STRIDE_W = `MPF_STRIDE_W;
  localparam integer WAY_W = `MPF_STRIDE_WAY_W;
  localparam integer SET_W = `MPF_STRIDE_SET_W;
  localparam integer GEN_W = `MPF_GEN_W;
  localparam integer D_W = `MPF_D_W;
  localparam integer PF_ID_W = `MPF_PF_ID_W;
  localparam integer LINE_OFF_W = `MPF_LINE_OFF_W;
  localparam integer PROD_W = STRIDE_W + D_W;
  localparam integer ITEM_W = VA_W + 1 + PF_ID_W + GEN_W;
  localparam [FIFO_COUNT_W-1:0] FIFO_SIZE = FIFO_DEPTH[FIFO_COUNT_W-1:0];


  // registered request, with D sampled in the update cycle
  reg [LANES-1:0] c1_valid_reg;
  reg [LANES-1:0] c1_check_reg;
  reg [LANES*VA_W-1:0] c1_va_reg;
  reg [LANES*STRIDE_W-1:0] c1_stride_reg;
  reg [LANES*SET_W-1:0] c1_set_reg;
  reg [LANES*WAY_W-1:0] c1_way_reg;
  reg [LANES*GEN_W-1:0] c1_gen_reg;
  reg [D_W-1:0] c1_d_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_reg <= {LANES{1'b0}};
    end else begin
      c1_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    c1_check_reg  <= s_check;
    c1_va_reg     <= s_va;
    c1_stride_reg <= s_stride;
    c1_set_reg    <= s_set;
    c1_way_reg    <= s_way;
    c1_gen_reg    <= s_gen;
    c1_d_reg      <= ctrl_d;
  end

  // D * stride and (D - 1) * stride by shift and add
  wire [D_W-1:0] d_less = c1_d_reg - 1'b1;
  reg [LANES*PROD_W-1:0] c1_product;
  reg [LANES*PROD_W-1:0] c1_previous;

  always @* begin : p_product
    integer i;
    integer k;
    reg [PROD_W-1:0] stride_ext;

    for (i = 0; i < LANES; i = i + 1) begin
      stride_ext = {
        {D_W{c1_stride_reg[i*STRIDE_W+STRIDE_W-1]}}, c1_stride_reg[i*STRIDE_W+:STRIDE_W]
      };
      c1_product[i*PROD_W+:PROD_W] = {PROD_W{1'b0}};
      c1_previous[i*PROD_W+:PROD_W] = {PROD_W{1'b0}};
      for (k = 0; k < D_W; k = k + 1) begin
        if (c1_d_reg[k]) begin
          c1_product[i*PROD_W+:PROD_W] = c1_product[i*PROD_W+:PROD_W] + (stride_ext << k);
        end
        if (d_less[k]) begin
          c1_previous[i*PROD_W+:PROD_W] = c1_previous[i*PROD_W+:PROD_W] + (stride_ext << k);
        end
      end
    end
  end

  // a stride shorter than a line steps D lines in its own direction
  reg [LANES-1:0] c1_short;
  reg [LANES*PROD_W-1:0] c1_line_step;
  reg [LANES*PROD_W-1:0] c1_line_previous;

  always @* begin : p_line_step
    integer i;
    reg [STRIDE_W-1:0] stride;
    reg [PROD_W-1:0] stride_ext;
    reg [PROD_W-1:0] step;

    for (i = 0; i < LANES; i = i + 1) begin
      stride = c1_stride_reg[i*STRIDE_W+:STRIDE_W];
      stride_ext = {{D_W{stride[STRIDE_W-1]}}, stride};
      c1_short[i] = (stride[STRIDE_W-1:LINE_OFF_W] == {(STRIDE_W - LINE_OFF_W) {1'b0}}) ||
          ((stride[STRIDE_W-1:LINE_OFF_W] == {(STRIDE_W - LINE_OFF_W) {1'b1}}) &&
           (stride[LINE_OFF_W-1:0] != {LINE_OFF_W{1'b0}}));
      step = {{(PROD_W - D_W - LINE_OFF_W) {1'b0}}, c1_d_reg, {LINE_OFF_W{1'b0}}};
      if (stride[STRIDE_W-1]) begin
        step = -step;
      end
      c1_line_step[i*PROD_W+:PROD_W] = step;
      c1_line_previous[i*PROD_W+:PROD_W] = step - stride_ext;
    end
  end

  reg [LANES-1:0] c2_valid_reg;
  reg [LANES-1:0] c2_check_reg;
  reg [LANES*VA_W-1:0] c2_va_reg;
  reg [LANES*PROD_W-1:0] c2_product_reg;
  reg [LANES*PROD_W-1:0] c2_previous_reg;
  reg [LANES*SET_W-1:0] c2_set_reg;
  reg [LANES*WAY_W-1:0] c2_way_reg;
  reg [LANES*GEN_W-1:0] c2_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c2_valid_reg <= {LANES{1'b0}};
    end else begin
      c2_valid_reg <= c1_valid_reg;
    end
  end

  always @(posedge clk) begin : p_c2
    integer i;

    c2_check_reg <= c1_check_reg;
    c2_va_reg    <= c1_va_reg;
    for (i = 0; i < LANES; i = i + 1) begin
      if (c1_short[i]) begin
        c2_product_reg[i*PROD_W+:PROD_W]  <= c1_line_step[i*PROD_W+:PROD_W];
        c2_previous_reg[i*PROD_W+:PROD_W] <= c1_line_previous[i*PROD_W+:PROD_W];
      end else begin
        c2_product_reg[i*PROD_W+:PROD_W]  <= c1_product[i*PROD_W+:PROD_W];
        c2_previous_reg[i*PROD_W+:PROD_W] <= c1_previous[i*PROD_W+:PROD_W];
      end
    end
    c2_set_reg <= c1_set_reg;
    c2_way_reg <= c1_way_reg;
    c2_gen_reg <= c1_gen_reg;
  end

  // full-width target and the line targeted by the previous record
  reg [LANES*VA_W-1:0] c2_sum;
  reg [LANES-1:0] c2_same_line;
  reg [LANES-1:0] c2_ok;

  always @* begin : p_target
    integer i;
    reg [VA_W-1:0] base;
    reg [VA_W-1:0] addend;
    reg [VA_W-1:0] sum;
    reg [VA_W-1:0] previous;

    for (i = 0; i < LANES; i = i + 1) begin
      base = c2_va_reg[i*VA_W+:VA_W];
      addend = {
        {(VA_W - PROD_W) {c2_product_reg[i*PROD_W+PROD_W-1]}}, c2_product_reg[i*PROD_W+:PROD_W]
      };
      sum = base + addend;
      previous = base + {
        {(VA_W - PROD_W) {c2_previous_reg[i*PROD_W+PROD_W-1]}}, c2_previous_reg[i*PROD_W+:PROD_W]
      };
      c2_sum[i*VA_W+:VA_W] = sum;
      c2_same_line[i] = (((sum ^ previous) >> LINE_OFF_W) == {VA_W{1'b0}});
      c2_ok[i] = !((base[VA_W-1] == addend[VA_W-1]) && (sum[VA_W-1] != base[VA_W-1]));
    end
  end

  reg [LANES-1:0] c3_valid_reg;
  reg [LANES-1:0] c3_repeat_reg;
  reg [LANES*VA_W-1:0] c3_va_reg;
  reg [LANES-1:0] c3_ok_reg;
  reg [LANES*SET_W-1:0] c3_set_reg;
  reg [LANES*WAY_W-1:0] c3_way_reg;
  reg [LANES*GEN_W-1:0] c3_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c3_valid_reg <= {LANES{1'b0}};
    end else begin
      c3_valid_reg <= c2_valid_reg;
    end
  end

  always @(posedge clk) begin : p_c3
    integer i;

    for (i = 0; i < LANES; i = i + 1) begin
      c3_repeat_reg[i] <= c2_check_reg[i] && c2_same_line[i];
    end
    c3_va_reg  <= c2_sum;
    c3_ok_reg  <= c2_ok;
    c3_set_reg <= c2_set_reg;
    c3_way_reg <= c2_way_reg;
    c3_gen_reg <= c2_gen_reg;
  end

  // a target in the line of the previous record's target is not sent
  wire [LANES-1:0] emit = c3_valid_reg & ~c3_repeat_reg;

  // output queue, two in and one out per cycle
  reg [ITEM_W-1:0] fifo_reg[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] fifo_head_reg;
  reg [FIFO_PTR_W-1:0] fifo_tail_reg;
  reg [FIFO_COUNT_W-1:0] fifo_count_reg;
  reg [1:0] drop_count_reg;

  wire fifo_pop;
  reg [FIFO_COUNT_W-1:0] fifo_space;
  reg [LANES-1:0] push;
  reg [FIFO_PTR_W-1:0] push_ptr[0:LANES-1];
  reg [ITEM_W-1:0] item[0:LANES-1];
  reg [FIFO_COUNT_W-1:0] push_count;
  reg [1:0] drop_count;

  assign fifo_pop = (fifo_count_reg != {FIFO_COUNT_W{1'b0}});

  reg [PF_ID_W-1:0] entry_id;

  always @* begin : p_fifo_space
    integer i;

    fifo_space = FIFO_SIZE - fifo_count_reg + {{(FIFO_COUNT_W - 1) {1'b0}}, fifo_pop};
    push_count = {FIFO_COUNT_W{1'b0}};
    drop_count = 2'd0;
    for (i = 0; i < LANES; i = i + 1) begin
      entry_id = {PF_ID_W{1'b0}};
      entry_id[0+:WAY_W] = c3_way_reg[i*WAY_W+:WAY_W];
      entry_id[WAY_W+:SET_W] = c3_set_reg[i*SET_W+:SET_W];
      item[i] = {c3_va_reg[i*VA_W+:VA_W], c3_ok_reg[i], entry_id, c3_gen_reg[i*GEN_W+:GEN_W]};
      push_ptr[i] = fifo_tail_reg + push_count[FIFO_PTR_W-1:0];
      push[i] = emit[i] && (push_count < fifo_space);
      if (push[i]) begin
        push_count = push_count + 1'b1;
      end else if (emit[i]) begin
        drop_count = drop_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_head_reg  <= {FIFO_PTR_W{1'b0}};
      fifo_tail_reg  <= {FIFO_PTR_W{1'b0}};
      fifo_count_reg <= {FIFO_COUNT_W{1'b0}};
      drop_count_reg <= 2'd0;
    end else begin
      fifo_head_reg  <= fifo_head_reg + {{(FIFO_PTR_W - 1) {1'b0}}, fifo_pop};
      fifo_tail_reg  <= fifo_tail_reg + push_count[FIFO_PTR_W-1:0];
      fifo_count_reg <= fifo_count_reg + push_count - {{(FIFO_COUNT_W - 1) {1'b0}}, fifo_pop};
      drop_count_reg <= drop_count;
    end
  end

  always @(posedge clk) begin : p_output_fifo
    integer i;

    for (i = 0; i < LANES; i = i + 1) begin
      if (push[i]) begin
        fifo_reg[push_ptr[i]] <= item[i];
      end
    end
  end

  wire [ITEM_W-1:0] head;

  assign head = fifo_reg[fifo_head_reg];
  assign m_cand_valid = fifo_pop;
  assign m_cand_va = head[ITEM_W-1-:VA_W];
  assign m_cand_va_ok = head[PF_ID_W+GEN_W];
  assign m_cand_pf_id = head[GEN_W+:PF_ID_W];
  assign m_cand_gen = head[GEN_W-1:0];
  assign m_drop_count = drop_count_reg;

endmodule
