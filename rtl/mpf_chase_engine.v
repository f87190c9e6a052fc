`include "mpf_defs.vh"

module mpf_chase_engine (
    input wire clk,
    input wire rst_n,
    input wire ctx_switch,

    // entry with its returned word
    input  wire                                    s_valid,
    output wire                                    s_ready,
    input  wire [            `MPF_CHASE_IDX_W-1:0] s_entry,
    input  wire [                 `MPF_WORD_W-1:0] s_word,
    input  wire [                             2:0] s_offset,
    input  wire [               `MPF_FUNCT3_W-1:0] s_funct3,
    input  wire                                    s_hop,
    input  wire [             `MPF_LINK_IDX_W-1:0] s_index,
    input  wire [                  `MPF_GEN_W-1:0] s_gen,
    input  wire [             `MPF_LINK_SLOTS-1:0] s_slot_valid,
    input  wire [             `MPF_LINK_SLOTS-1:0] s_slot_self,
    input  wire [`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] s_slot_alpha,
    input  wire [ `MPF_LINK_SLOTS*`MPF_BETA_W-1:0] s_slot_beta,

    // entry update
    output wire                        m_done_valid,
    output wire [`MPF_CHASE_IDX_W-1:0] m_done_entry,
    output wire                        m_done_next,
    output wire [       `MPF_VA_W-1:0] m_done_va,
    output wire                        m_done_va_ok,

    // consumer candidates
    output wire                    m_cand_valid,
    output wire [   `MPF_VA_W-1:0] m_cand_va,
    output wire                    m_cand_va_ok,
    output wire [`MPF_PF_ID_W-1:0] m_cand_pf_id,
    output wire [  `MPF_GEN_W-1:0] m_cand_gen
);

  localparam integer SLOTS = `MPF_LINK_SLOTS;
  localparam integer SUM_W = `MPF_VA_W + 4;
  localparam integer VA_MSB = `MPF_VA_W - 1;

  // a hop's candidates wait this long so its next read reaches translation first
  localparam [1:0] HOLD_CYCLES = 2'd2;

  // value stage
  reg                           value_valid_reg;
  reg  [  `MPF_CHASE_IDX_W-1:0] value_entry_reg;
  reg  [         `MPF_XLEN-1:0] value_reg;
  reg                           value_hop_reg;
  reg  [   `MPF_LINK_IDX_W-1:0] value_index_reg;
  reg  [        `MPF_GEN_W-1:0] value_gen_reg;
  reg  [             SLOTS-1:0] value_slot_valid_reg;
  reg  [             SLOTS-1:0] value_slot_self_reg;
  reg  [SLOTS*`MPF_ALPHA_W-1:0] value_slot_alpha_reg;
  reg  [ SLOTS*`MPF_BETA_W-1:0] value_slot_beta_reg;

  // sum stage
  reg                           sum_valid_reg;
  reg  [  `MPF_CHASE_IDX_W-1:0] sum_entry_reg;
  reg                           sum_hop_reg;
  reg  [   `MPF_LINK_IDX_W-1:0] sum_index_reg;
  reg  [        `MPF_GEN_W-1:0] sum_gen_reg;
  reg  [             SLOTS-1:0] sum_slot_valid_reg;
  reg  [             SLOTS-1:0] sum_slot_self_reg;
  reg  [         `MPF_VA_W-1:0] sum_va_reg                             [0:SLOTS-1];
  reg  [             SLOTS-1:0] sum_ok_reg;

  // emit stage
  reg  [             SLOTS-1:0] emit_mask_reg;
  reg  [                   1:0] emit_hold_reg;
  reg  [         `MPF_VA_W-1:0] emit_va_reg                            [0:SLOTS-1];
  reg  [             SLOTS-1:0] emit_ok_reg;
  reg  [   `MPF_LINK_IDX_W-1:0] emit_index_reg;
  reg  [        `MPF_GEN_W-1:0] emit_gen_reg;

  reg                           cand_valid_reg;
  reg  [         `MPF_VA_W-1:0] cand_va_reg;
  reg                           cand_va_ok_reg;
  reg  [      `MPF_PF_ID_W-1:0] cand_pf_id_reg;
  reg  [        `MPF_GEN_W-1:0] cand_gen_reg;


  // size and sign
  wire [       `MPF_WORD_W-1:0] shifted = s_word >> {s_offset, 3'b000};
  reg  [         `MPF_XLEN-1:0] value;

  always @(*) begin
    case (s_funct3)
      3'd0: value = {{56{shifted[7]}}, shifted[7:0]};
      3'd1: value = {{48{shifted[15]}}, shifted[15:0]};
      3'd2: value = {{32{shifted[31]}}, shifted[31:0]};
      3'd4: value = {56'd0, shifted[7:0]};
      3'd5: value = {48'd0, shifted[15:0]};
      3'd6: value = {32'd0, shifted[31:0]};
      default: value = shifted;
    endcase
  end

  // alpha * v + beta at full width
  reg [SUM_W-1:0] sum[0:SLOTS-1];
  reg [SUM_W-1:0] scaled;
  reg [SLOTS-1:0] sum_fits;

  always @(*) begin : p_scaled
    integer k;

    for (k = 0; k < SLOTS; k = k + 1) begin
      scaled = {{4{value_reg[`MPF_XLEN-1]}}, value_reg} <<
          value_slot_alpha_reg[k*`MPF_ALPHA_W+:`MPF_ALPHA_W];
      sum[k] = scaled + {{(SUM_W - `MPF_BETA_W) {value_slot_beta_reg[(k+1)*`MPF_BETA_W-1]}},
                         value_slot_beta_reg[k*`MPF_BETA_W+:`MPF_BETA_W]};
      sum_fits[k] = (sum[k][SUM_W-1:VA_MSB] == {(SUM_W - VA_MSB) {1'b0}}) |
          (sum[k][SUM_W-1:VA_MSB] == {(SUM_W - VA_MSB) {1'b1}});
    end
  end

  // next hop and candidate mask
  reg                        has_next;
  reg [`MPF_LINK_SLOT_W-1:0] next_slot;
  reg [           SLOTS-1:0] mask;
  reg [           SLOTS-1:0] same_line_as_next;
  reg [     SLOTS*SLOTS-1:0] slot_pair;
  reg [           SLOTS-1:0] pair_row;

  function automatic same_line;
    input [`MPF_VA_LINE_W-1:0] line_a;
    input ok_a;
    input [`MPF_VA_LINE_W-1:0] line_b;
    input ok_b;
    begin
      same_line = (ok_a == ok_b) & (line_a == line_b);
    end
  endfunction

  always @(*) begin : p_has
    integer k;
    integer j;

    has_next  = 1'b0;
    next_slot = {`MPF_LINK_SLOT_W{1'b0}};
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      if (sum_hop_reg & sum_slot_valid_reg[k] & sum_slot_self_reg[k]) begin
        has_next  = 1'b1;
        next_slot = k[`MPF_LINK_SLOT_W-1:0];
      end
    end

    // each pair of slot lines compared once
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_pair[k*SLOTS+k] = 1'b1;
      for (j = 0; j < k; j = j + 1) begin
        slot_pair[k*SLOTS+j] = same_line(
          sum_va_reg[j][VA_MSB:`MPF_LINE_OFF_W],
          sum_ok_reg[j],
          sum_va_reg[k][VA_MSB:`MPF_LINE_OFF_W],
          sum_ok_reg[k]
        );
        slot_pair[j*SLOTS+k] = slot_pair[k*SLOTS+j];
      end
    end

    for (k = 0; k < SLOTS; k = k + 1) begin
      pair_row = slot_pair[k*SLOTS+:SLOTS];
      same_line_as_next[k] = has_next & pair_row[next_slot];
      mask[k] = sum_slot_valid_reg[k] & ~same_line_as_next[k];
      for (j = 0; j < k; j = j + 1) begin
        if (sum_slot_valid_reg[j] & slot_pair[k*SLOTS+j]) begin
          mask[k] = 1'b0;
        end
      end
    end
  end

  // emission, lowest slot first
  reg [SLOTS-1:0] emit_bit;
  reg [`MPF_LINK_SLOT_W-1:0] emit_slot;

  always @(*) begin : p_emit_bit
    integer k;

    emit_bit  = {SLOTS{1'b0}};
    emit_slot = {`MPF_LINK_SLOT_W{1'b0}};
    if (emit_hold_reg == 2'd0) begin
      for (k = SLOTS - 1; k >= 0; k = k - 1) begin
        if (emit_mask_reg[k]) begin
          emit_bit = {SLOTS{1'b0}};
          emit_bit[k] = 1'b1;
          emit_slot = k[`MPF_LINK_SLOT_W-1:0];
        end
      end
    end
  end

  wire emit = |emit_bit;
  wire emit_free = (emit_mask_reg & ~emit_bit) == {SLOTS{1'b0}};
  wire sum_move = sum_valid_reg & emit_free;
  wire sum_ready = ~sum_valid_reg | sum_move;
  wire value_move = value_valid_reg & sum_ready;
  wire value_ready = ~value_valid_reg | value_move;

  assign s_ready = value_ready;

  // pipeline valids
  // link bit, table index and slot
  reg [`MPF_PF_ID_W-1:0] emit_pf_id;
  always @* begin
    emit_pf_id = {`MPF_PF_ID_W{1'b0}};
    emit_pf_id[`MPF_PF_ID_LINK_BIT] = 1'b1;
    emit_pf_id[`MPF_LINK_SLOT_W+:`MPF_LINK_IDX_W] = emit_index_reg;
    emit_pf_id[0+:`MPF_LINK_SLOT_W] = emit_slot;
  end

  always @(posedge clk) begin
    if (!rst_n | ctx_switch) begin
      value_valid_reg <= 1'b0;
      sum_valid_reg   <= 1'b0;
      emit_mask_reg   <= {SLOTS{1'b0}};
      emit_hold_reg   <= 2'd0;
      cand_valid_reg  <= 1'b0;
    end else begin
      if (value_ready) begin
        value_valid_reg <= s_valid;
      end
      if (sum_ready) begin
        sum_valid_reg <= value_valid_reg;
      end
      if (sum_move) begin
        emit_mask_reg <= mask;
        emit_hold_reg <= has_next ? HOLD_CYCLES : 2'd0;
      end else begin
        emit_mask_reg <= emit_mask_reg & ~emit_bit;
        if (emit_hold_reg != 2'd0) begin
          emit_hold_reg <= emit_hold_reg - 1'b1;
        end
      end
      cand_valid_reg <= emit;
    end
  end

  // pipeline data
  always @(posedge clk) begin : p_value_entry
    integer k;

    if (s_valid & value_ready) begin
      value_entry_reg      <= s_entry;
      value_reg            <= value;
      value_hop_reg        <= s_hop;
      value_index_reg      <= s_index;
      value_gen_reg        <= s_gen;
      value_slot_valid_reg <= s_slot_valid;
      value_slot_self_reg  <= s_slot_self;
      value_slot_alpha_reg <= s_slot_alpha;
      value_slot_beta_reg  <= s_slot_beta;
    end
    if (value_move) begin
      sum_entry_reg      <= value_entry_reg;
      sum_hop_reg        <= value_hop_reg;
      sum_index_reg      <= value_index_reg;
      sum_gen_reg        <= value_gen_reg;
      sum_slot_valid_reg <= value_slot_valid_reg;
      sum_slot_self_reg  <= value_slot_self_reg;
      for (k = 0; k < SLOTS; k = k + 1) begin
        sum_va_reg[k] <= sum[k][`MPF_VA_W-1:0];
        sum_ok_reg[k] <= sum_fits[k];
      end
    end
    if (sum_move) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        emit_va_reg[k] <= sum_va_reg[k];
      end
      emit_ok_reg    <= sum_ok_reg;
      emit_index_reg <= sum_index_reg;
      emit_gen_reg   <= sum_gen_reg;
    end
    if (emit) begin
      cand_va_reg    <= emit_va_reg[emit_slot];
      cand_va_ok_reg <= emit_ok_reg[emit_slot];
      cand_pf_id_reg <= emit_pf_id;
      cand_gen_reg   <= emit_gen_reg;
    end
  end

  assign m_done_valid = sum_move;
  assign m_done_entry = sum_entry_reg;
  assign m_done_next  = has_next;
  assign m_done_va    = sum_va_reg[next_slot];
  assign m_done_va_ok = sum_ok_reg[next_slot];

  assign m_cand_valid = rst_n & cand_valid_reg;
  assign m_cand_va    = cand_va_reg;
  assign m_cand_va_ok = cand_va_ok_reg;
  assign m_cand_pf_id = cand_pf_id_reg;
  assign m_cand_gen   = cand_gen_reg;

endmodule
