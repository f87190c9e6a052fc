`include "mpf_defs.vh"

module chase_entry_shadow #(
    parameter integer ENTRIES = `MPF_CHASE_ENTRIES,
    parameter integer IDX_W   = `MPF_CHASE_IDX_W
) (
    input wire clk,
    input wire rst_n,

    input wire                  ctx_switch,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    input wire [                  `MPF_REC_LANES-1:0] s_alloc_valid,
    input wire [`MPF_REC_LANES*`MPF_ALLOC_KIND_W-1:0] s_alloc_kind,
    input wire [  `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] s_alloc_index,
    input wire [       `MPF_REC_LANES*`MPF_GEN_W-1:0] s_alloc_gen,

    input wire [                ENTRIES-1:0] m_hop_valid,
    input wire [ENTRIES*`MPF_LINK_IDX_W-1:0] m_hop_index,

    input wire                        m_vread_valid,
    input wire [           IDX_W-1:0] m_vread_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] m_vread_owner_gen,
    input wire                        m_lread_valid,
    input wire                        m_lread_ready,
    input wire [           IDX_W-1:0] m_lread_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] m_lread_owner_gen,

    input wire                        s_word_valid,
    input wire [           IDX_W-1:0] s_word_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_word_owner_gen,
    input wire                        s_xnote_valid,
    input wire [           IDX_W-1:0] s_xnote_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_xnote_owner_gen,
    input wire                        s_rnote_valid,
    input wire [           IDX_W-1:0] s_rnote_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_rnote_owner_gen,

    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc,

    output reg  word_known,
    output reg  xnote_known,
    output reg  rnote_known,
    output wire answers_apart,
    output wire lanes_apart,
    output wire gen_steady,
    output reg  hop_unique,
    output reg  hop_born,
    output wire alloc_count_ok,
    output wire vread_owner_free,
    output wire lread_owner_free,
    output wire reads_apart
);

  localparam integer LANES = `MPF_REC_LANES;
  localparam integer LINK_W = `MPF_LINK_IDX_W;
  localparam integer KIND_W = `MPF_ALLOC_KIND_W;
  localparam integer INC_W = `MPF_CNT_INC_W;

  // reads out per chase entry
  reg [ENTRIES-1:0] out_reg;
  reg [`MPF_CHASE_GEN_W-1:0] out_gen_reg[0:ENTRIES-1];

  // allocations of the previous cycle that needed an entry
  reg [LANES-1:0] need_reg;
  reg [LANES-1:0] need_hop_reg;
  reg [LINK_W-1:0] need_index_reg[0:LANES-1];
  reg [ENTRIES-1:0] hop_valid_reg;
  reg [`MPF_GEN_W-1:0] gen_reg;
  reg checked_reg;

  reg [LANES-1:0] need;
  reg [LANES-1:0] need_hop;
  reg [ENTRIES-1:0] hop_new;
  reg [3:0] born;
  reg [3:0] accounted;

  wire vread_leaves = m_vread_valid;
  wire lread_leaves = m_lread_valid & m_lread_ready;

  assign answers_apart = ~(s_word_valid & s_xnote_valid & (s_word_owner == s_xnote_owner)) &
      ~(s_word_valid & s_rnote_valid & (s_word_owner == s_rnote_owner)) &
      ~(s_xnote_valid & s_rnote_valid & (s_xnote_owner == s_rnote_owner));
  assign lanes_apart = ~(&s_alloc_valid) |
      (s_alloc_index[0+:LINK_W] != s_alloc_index[LINK_W+:LINK_W]);
  assign gen_steady = ~checked_reg | (ctx_switch ^ (ctx_gen == gen_reg));
  assign vread_owner_free = ~vread_leaves | ~out_reg[m_vread_owner];
  assign lread_owner_free = ~lread_leaves | ~out_reg[m_lread_owner];
  assign reads_apart = ~(vread_leaves & lread_leaves & (m_vread_owner == m_lread_owner));
  assign alloc_count_ok = ~checked_reg | (accounted == born +
      {1'b0, m_cnt_inc[`MPF_CNT_DROP_CHASE_FULL*INC_W+:INC_W]} +
      {1'b0, m_cnt_inc[`MPF_CNT_RUNAHEAD*INC_W+:INC_W]});

  reg [  LANES-1:0] held;
  reg [ENTRIES-1:0] hop_matched;

  always @* begin : p_checks
    integer i;
    integer j;
    integer l;

    word_known = ~s_word_valid |
        (out_reg[s_word_owner] & (out_gen_reg[s_word_owner] == s_word_owner_gen));
    xnote_known = ~s_xnote_valid |
        (out_reg[s_xnote_owner] & (out_gen_reg[s_xnote_owner] == s_xnote_owner_gen));
    rnote_known = ~s_rnote_valid |
        (out_reg[s_rnote_owner] & (out_gen_reg[s_rnote_owner] == s_rnote_owner_gen));

    // a live hop entry of the producer turns an allocation into a grant
    for (l = 0; l < LANES; l = l + 1) begin
      held[l] = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (m_hop_valid[i] & (m_hop_index[i*LINK_W+:LINK_W] == s_alloc_index[l*LINK_W+:LINK_W])) begin
          held[l] = 1'b1;
        end
      end
      need_hop[l] = (s_alloc_kind[l*KIND_W+:KIND_W] == `MPF_ALLOC_HOP) |
          (s_alloc_kind[l*KIND_W+:KIND_W] == `MPF_ALLOC_GRANT);
      need[l] = rst_n & s_alloc_valid[l] & (s_alloc_gen[l*`MPF_GEN_W+:`MPF_GEN_W] == ctx_gen) &
          ((s_alloc_kind[l*KIND_W+:KIND_W] == `MPF_ALLOC_RUNAHEAD) |
           (need_hop[l] & (ctx_switch | ~held[l])));
    end

    hop_unique = 1'b1;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      for (j = i + 1; j < ENTRIES; j = j + 1) begin
        if (m_hop_valid[i] & m_hop_valid[j] &
            (m_hop_index[i*LINK_W+:LINK_W] == m_hop_index[j*LINK_W+:LINK_W])) begin
          hop_unique = 1'b0;
        end
      end
    end

    // every new hop entry comes from a hop allocation of the previous cycle
    hop_born = 1'b1;
    born = 4'd0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      hop_new[i] = checked_reg & m_hop_valid[i] & ~hop_valid_reg[i];
      born = born + {3'd0, hop_new[i]};
      hop_matched[i] = 1'b0;
      for (l = 0; l < LANES; l = l + 1) begin
        if (need_reg[l] & need_hop_reg[l] &
            (need_index_reg[l] == m_hop_index[i*LINK_W+:LINK_W])) begin
          hop_matched[i] = 1'b1;
        end
      end
      if (hop_new[i] & ~hop_matched[i]) hop_born = 1'b0;
    end
    accounted = {2'b00, need_reg[0]} + {2'b00, need_reg[1]};
  end

  always @(posedge clk) begin : p_out
    integer w;

    if (!rst_n || ctx_switch) begin
      out_reg <= {ENTRIES{1'b0}};
    end else begin
      for (w = 0; w < ENTRIES; w = w + 1) begin
        if (s_word_valid & (s_word_owner == w[IDX_W-1:0])) out_reg[w] <= 1'b0;
        if (s_xnote_valid & (s_xnote_owner == w[IDX_W-1:0])) out_reg[w] <= 1'b0;
        if (s_rnote_valid & (s_rnote_owner == w[IDX_W-1:0])) out_reg[w] <= 1'b0;
      end
      if (vread_leaves) begin
        out_reg[m_vread_owner] <= 1'b1;
        out_gen_reg[m_vread_owner] <= m_vread_owner_gen;
      end
      if (lread_leaves) begin
        out_reg[m_lread_owner] <= 1'b1;
        out_gen_reg[m_lread_owner] <= m_lread_owner_gen;
      end
    end
  end

  always @(posedge clk) begin : p_need
    integer l;

    checked_reg <= rst_n;
    gen_reg <= ctx_gen;
    hop_valid_reg <= m_hop_valid;
    need_reg <= need;
    need_hop_reg <= need_hop;
    for (l = 0; l < LANES; l = l + 1) begin
      need_index_reg[l] <= s_alloc_index[l*LINK_W+:LINK_W];
    end
  end

endmodule
