`include "mpf_defs.vh"

module mpf_stride_fill #(
    parameter integer SLOTS = `MPF_STRIDE_CACHE_ENTRIES,
    parameter integer SLOT_W = 4,
    parameter integer MSHR_W = 2,
    parameter integer WBQ_DEPTH = 4,
    parameter integer WBQ_PTR_W = 2,
    parameter integer WBQ_COUNT_W = 3,
    parameter integer FQ_DEPTH = 4,
    parameter integer FQ_PTR_W = 2,
    parameter integer FQ_COUNT_W = 3,
    parameter integer ENTRY_W = `MPF_STRIDE_TAG_W + `MPF_STRIDE_LAST_W + `MPF_STRIDE_W + `MPF_Q_W
) (
    input wire clk,
    input wire rst_n,

    // fill requests, lane 0 first
    input wire [                   `MPF_REC_LANES-1:0] s_fill_valid,
    input wire [            `MPF_REC_LANES*MSHR_W-1:0] s_fill_mshr,
    input wire [            `MPF_REC_LANES*SLOT_W-1:0] s_fill_slot,
    input wire [ `MPF_REC_LANES*`MPF_STRIDE_SET_W-1:0] s_fill_set,
    input wire [ `MPF_REC_LANES*`MPF_STRIDE_TAG_W-1:0] s_fill_tag,
    input wire [`MPF_REC_LANES*`MPF_STRIDE_LAST_W-1:0] s_fill_va,

    // evicted slots, lane 0 first
    input  wire [                  `MPF_REC_LANES-1:0] s_wb_valid,
    input  wire [`MPF_REC_LANES*`MPF_STRIDE_SET_W-1:0] s_wb_set,
    input  wire [`MPF_REC_LANES*`MPF_STRIDE_WAY_W-1:0] s_wb_way,
    input  wire [          `MPF_REC_LANES*ENTRY_W-1:0] s_wb_entry,
    output wire [                     WBQ_COUNT_W-1:0] m_wb_count,

    // ways held by cache slots
    input wire [                  SLOTS-1:0] s_slot_held,
    input wire [SLOTS*`MPF_STRIDE_SET_W-1:0] s_slot_set,
    input wire [SLOTS*`MPF_STRIDE_WAY_W-1:0] s_slot_way,

    // way given to the filling slot
    output wire                         m_way_valid,
    output wire [           SLOT_W-1:0] m_way_slot,
    output wire [`MPF_STRIDE_WAY_W-1:0] m_way,

    // install
    output wire                     m_inst_valid,
    output wire [       MSHR_W-1:0] m_inst_mshr,
    output wire [       SLOT_W-1:0] m_inst_slot,
    output wire                     m_inst_found,
    output wire [`MPF_STRIDE_W-1:0] m_inst_stride,
    output wire [     `MPF_Q_W-1:0] m_inst_q,
    output wire [  `MPF_STRIDE_W:0] m_inst_diff
);

  localparam integer SETS = `MPF_STRIDE_SETS;
  localparam integer SET_W = `MPF_STRIDE_SET_W;
  localparam integer WAYS = `MPF_STRIDE_WAYS;
  localparam integer WAY_W = `MPF_STRIDE_WAY_W;
  localparam integer TAG_W = `MPF_STRIDE_TAG_W;
  localparam integer LAST_W = `MPF_STRIDE_LAST_W;
  localparam integer STRIDE_W = `MPF_STRIDE_W;
  localparam integer Q_W = `MPF_Q_W;
  localparam integer DIFF_W = STRIDE_W + 1;
  localparam integer WORD_W = WAYS * ENTRY_W;
  localparam integer LANES = `MPF_REC_LANES;

  // entry fields, tag at the top
  localparam integer STRIDE_LSB = Q_W;
  localparam integer LAST_LSB = STRIDE_LSB + STRIDE_W;
  localparam integer TAG_LSB = LAST_LSB + LAST_W;


  // table state in flops
  reg [WAYS-1:0] valid_reg[0:SETS-1];
  reg [WAYS*WAY_W-1:0] rank_reg[0:SETS-1];

  // write-back queue
  reg [WBQ_DEPTH-1:0] wbq_live_reg;
  reg [WBQ_DEPTH-1:0] wbq_live_next;
  reg [SET_W-1:0] wbq_set_reg[0:WBQ_DEPTH-1];
  reg [WAY_W-1:0] wbq_way_reg[0:WBQ_DEPTH-1];
  reg [ENTRY_W-1:0] wbq_entry_reg[0:WBQ_DEPTH-1];
  reg [WBQ_PTR_W-1:0] wbq_head_reg;
  reg [WBQ_PTR_W-1:0] wbq_tail_reg;
  reg [WBQ_COUNT_W-1:0] wbq_count_reg;

  // write stage of the read-modify-write
  reg w1_valid_reg;
  reg [SET_W-1:0] w1_set_reg;
  reg [WAY_W-1:0] w1_way_reg;
  reg [ENTRY_W-1:0] w1_entry_reg;

  // last word written, for read-first collisions
  reg lw_valid_reg;
  reg [SET_W-1:0] lw_set_reg;
  reg [WORD_W-1:0] lw_word_reg;

  // fill stages
  reg f1_valid_reg;
  reg [MSHR_W-1:0] f1_mshr_reg;
  reg [SLOT_W-1:0] f1_slot_reg;
  reg [SET_W-1:0] f1_set_reg;
  reg [TAG_W-1:0] f1_tag_reg;
  reg [LAST_W-1:0] f1_va_reg;

  reg f2_valid_reg;
  reg [MSHR_W-1:0] f2_mshr_reg;
  reg [SLOT_W-1:0] f2_slot_reg;
  reg f2_found_reg;
  reg [LAST_W-1:0] f2_last_reg;
  reg [STRIDE_W-1:0] f2_stride_reg;
  reg [Q_W-1:0] f2_q_reg;
  reg [LAST_W-1:0] f2_va_reg;

  reg f3_valid_reg;
  reg [MSHR_W-1:0] f3_mshr_reg;
  reg [SLOT_W-1:0] f3_slot_reg;
  reg f3_found_reg;
  reg [STRIDE_W-1:0] f3_stride_reg;
  reg [Q_W-1:0] f3_q_reg;
  reg [DIFF_W-1:0] f3_diff_reg;

  // ram
  wire ram_ren;
  wire [SET_W-1:0] ram_raddr;
  wire [WORD_W-1:0] ram_rdata;
  wire ram_wen;
  wire [WORD_W-1:0] ram_wdata;

  // fill queue
  reg [MSHR_W-1:0] fq_mshr_reg[0:FQ_DEPTH-1];
  reg [SLOT_W-1:0] fq_slot_reg[0:FQ_DEPTH-1];
  reg [SET_W-1:0] fq_set_reg[0:FQ_DEPTH-1];
  reg [TAG_W-1:0] fq_tag_reg[0:FQ_DEPTH-1];
  reg [LAST_W-1:0] fq_va_reg[0:FQ_DEPTH-1];
  reg [FQ_PTR_W-1:0] fq_head_reg;
  reg [FQ_PTR_W-1:0] fq_tail_reg;
  reg [FQ_COUNT_W-1:0] fq_count_reg;

  // The oldest request reads the table. A queued request is older than both
  // lanes, and lane 0 is older than lane 1, so the records of every entry
  // wait at most two cycles for their read.
  reg fill_read;
  reg fq_pop;
  reg [LANES-1:0] fq_push;
  reg [MSHR_W-1:0] read_mshr;
  reg [SLOT_W-1:0] read_slot;
  reg [SET_W-1:0] read_set;
  reg [TAG_W-1:0] read_tag;
  reg [LAST_W-1:0] read_va;
  reg [FQ_PTR_W-1:0] push_ptr[0:LANES-1];
  reg [FQ_COUNT_W-1:0] fq_count_next;

  always @* begin : p_fq_pop
    integer i;

    fq_pop = (fq_count_reg != {FQ_COUNT_W{1'b0}});
    fill_read = fq_pop || (|s_fill_valid);
    fq_push = s_fill_valid;
    read_mshr = fq_mshr_reg[fq_head_reg];
    read_slot = fq_slot_reg[fq_head_reg];
    read_set = fq_set_reg[fq_head_reg];
    read_tag = fq_tag_reg[fq_head_reg];
    read_va = fq_va_reg[fq_head_reg];
    if (!fq_pop) begin
      for (i = LANES - 1; i >= 0; i = i - 1) begin
        if (s_fill_valid[i]) begin
          read_mshr = s_fill_mshr[i*MSHR_W+:MSHR_W];
          read_slot = s_fill_slot[i*SLOT_W+:SLOT_W];
          read_set  = s_fill_set[i*SET_W+:SET_W];
          read_tag  = s_fill_tag[i*TAG_W+:TAG_W];
          read_va   = s_fill_va[i*LAST_W+:LAST_W];
        end
      end
      fq_push[0] = 1'b0;
      fq_push[1] = s_fill_valid[0] && s_fill_valid[1];
    end
    push_ptr[0] = fq_tail_reg;
    push_ptr[1] = fq_tail_reg + {{(FQ_PTR_W - 1) {1'b0}}, fq_push[0]};
    fq_count_next = fq_count_reg - {{(FQ_COUNT_W - 1) {1'b0}}, fq_pop} +
        {{(FQ_COUNT_W - 1) {1'b0}}, fq_push[0]} + {{(FQ_COUNT_W - 1) {1'b0}}, fq_push[1]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fq_head_reg  <= {FQ_PTR_W{1'b0}};
      fq_tail_reg  <= {FQ_PTR_W{1'b0}};
      fq_count_reg <= {FQ_COUNT_W{1'b0}};
    end else begin
      fq_count_reg <= fq_count_next;
      if (fq_pop) begin
        fq_head_reg <= fq_head_reg + 1'b1;
      end
      fq_tail_reg <= fq_tail_reg + {{(FQ_PTR_W - 1) {1'b0}}, fq_push[0]} +
          {{(FQ_PTR_W - 1) {1'b0}}, fq_push[1]};
    end
  end

  always @(posedge clk) begin : p_fill_queue
    integer i;

    for (i = 0; i < LANES; i = i + 1) begin
      if (fq_push[i]) begin
        fq_mshr_reg[push_ptr[i]] <= s_fill_mshr[i*MSHR_W+:MSHR_W];
        fq_slot_reg[push_ptr[i]] <= s_fill_slot[i*SLOT_W+:SLOT_W];
        fq_set_reg[push_ptr[i]]  <= s_fill_set[i*SET_W+:SET_W];
        fq_tag_reg[push_ptr[i]]  <= s_fill_tag[i*TAG_W+:TAG_W];
        fq_va_reg[push_ptr[i]]   <= s_fill_va[i*LAST_W+:LAST_W];
      end
    end
  end

  // write-back issue, fills take the read port first
  wire wbq_head_live;
  wire wbq_pop;
  wire wbq_issue;

  assign wbq_head_live = wbq_live_reg[wbq_head_reg];
  assign wbq_pop = (wbq_count_reg != {WBQ_COUNT_W{1'b0}}) && (!wbq_head_live || !fill_read);
  assign wbq_issue = wbq_pop && wbq_head_live;

  assign ram_ren = fill_read || wbq_issue;
  assign ram_raddr = fill_read ? read_set : wbq_set_reg[wbq_head_reg];

  mpf_ram_1r1w #(
      .DEPTH (SETS),
      .WIDTH (WORD_W),
      .ADDR_W(SET_W)
  ) u_ram (
      .clk  (clk),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .wen  (ram_wen),
      .waddr(w1_set_reg),
      .wdata(ram_wdata)
  );

  // read data with last-cycle write merged
  wire [WORD_W-1:0] f1_word;
  wire [WORD_W-1:0] w1_word;

  assign f1_word = (lw_valid_reg && (lw_set_reg == f1_set_reg)) ? lw_word_reg : ram_rdata;
  assign w1_word = (lw_valid_reg && (lw_set_reg == w1_set_reg)) ? lw_word_reg : ram_rdata;

  // merge
  reg [WORD_W-1:0] merged_word;

  always @* begin : p_merged_word
    integer w;

    merged_word = w1_word;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (w1_way_reg == w[WAY_W-1:0]) begin
        merged_word[w*ENTRY_W+:ENTRY_W] = w1_entry_reg;
      end
    end
  end

  assign ram_wen   = w1_valid_reg;
  assign ram_wdata = merged_word;

  // fill lookup
  reg [ENTRY_W-1:0] f1_entry[0:WAYS-1];
  reg [WAYS-1:0] f1_held;
  reg [WAYS-1:0] f1_match;
  reg f1_found;
  reg [WAY_W-1:0] f1_found_way;
  reg [WAYS-1:0] f1_free;
  reg [WAY_W-1:0] f1_alloc_way;
  reg [WAY_W-1:0] f1_way;
  reg [WAY_W-1:0] best_rank;
  reg have_free;
  reg have_rank;
  reg [LAST_W-1:0] f1_last;
  reg [STRIDE_W-1:0] f1_stride;
  reg [Q_W-1:0] f1_q;
  reg [WAY_W-1:0] f1_rank[0:WAYS-1];
  reg [WBQ_PTR_W-1:0] age_index;

  always @* begin : p_f1_entry
    integer w;
    integer q;
    integer s;

    for (w = 0; w < WAYS; w = w + 1) begin
      // A queued write-back is newer than the ram, and the youngest one wins.
      // The write stage needs no forward because it never shares a cycle
      // with fill data.
      f1_entry[w] = f1_word[w*ENTRY_W+:ENTRY_W];
      for (q = 0; q < WBQ_DEPTH; q = q + 1) begin
        age_index = wbq_head_reg + q[WBQ_PTR_W-1:0];
        if (wbq_live_reg[age_index] && (wbq_set_reg[age_index] == f1_set_reg) &&
            (wbq_way_reg[age_index] == w[WAY_W-1:0])) begin
          f1_entry[w] = wbq_entry_reg[age_index];
        end
      end

      f1_held[w] = 1'b0;
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (s_slot_held[s] && (s_slot_set[s*SET_W+:SET_W] == f1_set_reg) &&
            (s_slot_way[s*WAY_W+:WAY_W] == w[WAY_W-1:0])) begin
          f1_held[w] = 1'b1;
        end
      end

      f1_match[w] = valid_reg[f1_set_reg][w] && !f1_held[w] &&
          (f1_entry[w][TAG_LSB+:TAG_W] == f1_tag_reg);
      f1_rank[w] = rank_reg[f1_set_reg][w*WAY_W+:WAY_W];
    end

    f1_found = |f1_match;
    f1_found_way = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (f1_match[w]) begin
        f1_found_way = w[WAY_W-1:0];
      end
    end

    // free way first, else the oldest fill no slot holds
    f1_free = ~f1_held & ~valid_reg[f1_set_reg];
    have_free = 1'b0;
    have_rank = 1'b0;
    best_rank = {WAY_W{1'b0}};
    f1_alloc_way = {WAY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (f1_free[w] && !have_free) begin
        have_free = 1'b1;
        f1_alloc_way = w[WAY_W-1:0];
      end
    end
    if (!have_free) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        if (!f1_held[w] && (!have_rank || (f1_rank[w] > best_rank))) begin
          have_rank = 1'b1;
          best_rank = f1_rank[w];
          f1_alloc_way = w[WAY_W-1:0];
        end
      end
    end

    f1_way = f1_found ? f1_found_way : f1_alloc_way;
    f1_last = f1_entry[f1_way][LAST_LSB+:LAST_W];
    f1_stride = f1_entry[f1_way][STRIDE_LSB+:STRIDE_W];
    f1_q = f1_entry[f1_way][Q_W-1:0];
  end

  assign m_way_valid = f1_valid_reg;
  assign m_way_slot = f1_slot_reg;
  assign m_way = f1_way;

  // a way taken by a slot cancels its queued write-back
  reg [WBQ_DEPTH-1:0] wbq_cancel;

  always @* begin : p_wbq_cancel
    integer q;

    for (q = 0; q < WBQ_DEPTH; q = q + 1) begin
      wbq_cancel[q] = f1_valid_reg && (wbq_set_reg[q] == f1_set_reg) && (wbq_way_reg[q] == f1_way);
    end
  end

  // write-back queue, two pushes per cycle
  reg [WBQ_PTR_W-1:0] wb_ptr[0:LANES-1];
  reg [WBQ_COUNT_W-1:0] wbq_count_next;
  reg [WBQ_PTR_W-1:0] wbq_tail_next;

  always @* begin : p_wb_ptr
    integer i;

    wb_ptr[0] = wbq_tail_reg;
    wb_ptr[1] = wbq_tail_reg + {{(WBQ_PTR_W - 1) {1'b0}}, s_wb_valid[0]};
    wbq_tail_next = wbq_tail_reg + {{(WBQ_PTR_W - 1) {1'b0}}, s_wb_valid[0]} +
        {{(WBQ_PTR_W - 1) {1'b0}}, s_wb_valid[1]};
    wbq_count_next = wbq_count_reg - {{(WBQ_COUNT_W - 1) {1'b0}}, wbq_pop} +
        {{(WBQ_COUNT_W - 1) {1'b0}}, s_wb_valid[0]} + {{(WBQ_COUNT_W - 1) {1'b0}}, s_wb_valid[1]};

    wbq_live_next = wbq_live_reg & ~wbq_cancel;
    if (wbq_pop) begin
      wbq_live_next[wbq_head_reg] = 1'b0;
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if (s_wb_valid[i]) begin
        wbq_live_next[wb_ptr[i]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wbq_live_reg  <= {WBQ_DEPTH{1'b0}};
      wbq_head_reg  <= {WBQ_PTR_W{1'b0}};
      wbq_tail_reg  <= {WBQ_PTR_W{1'b0}};
      wbq_count_reg <= {WBQ_COUNT_W{1'b0}};
    end else begin
      wbq_live_reg  <= wbq_live_next;
      wbq_count_reg <= wbq_count_next;
      wbq_tail_reg  <= wbq_tail_next;
      if (wbq_pop) begin
        wbq_head_reg <= wbq_head_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin : p_writeback_queue
    integer i;

    for (i = 0; i < LANES; i = i + 1) begin
      if (s_wb_valid[i]) begin
        wbq_set_reg[wb_ptr[i]]   <= s_wb_set[i*SET_W+:SET_W];
        wbq_way_reg[wb_ptr[i]]   <= s_wb_way[i*WAY_W+:WAY_W];
        wbq_entry_reg[wb_ptr[i]] <= s_wb_entry[i*ENTRY_W+:ENTRY_W];
      end
    end
  end

  assign m_wb_count = wbq_count_reg;

  // write stage
  always @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_reg <= 1'b0;
      lw_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= wbq_issue && !wbq_cancel[wbq_head_reg];
      lw_valid_reg <= ram_wen;
    end
  end

  always @(posedge clk) begin
    if (wbq_issue) begin
      w1_set_reg   <= wbq_set_reg[wbq_head_reg];
      w1_way_reg   <= wbq_way_reg[wbq_head_reg];
      w1_entry_reg <= wbq_entry_reg[wbq_head_reg];
    end
    if (ram_wen) begin
      lw_set_reg  <= w1_set_reg;
      lw_word_reg <= ram_wdata;
    end
  end

  // valid bits and fill order per set
  always @(posedge clk) begin : p_valid
    integer w;
    integer s;

    if (!rst_n) begin
      for (s = 0; s < SETS; s = s + 1) begin
        valid_reg[s] <= {WAYS{1'b0}};
        for (w = 0; w < WAYS; w = w + 1) begin
          rank_reg[s][w*WAY_W+:WAY_W] <= w[WAY_W-1:0];
        end
      end
    end else if (f1_valid_reg) begin
      valid_reg[f1_set_reg][f1_way] <= 1'b1;
      for (w = 0; w < WAYS; w = w + 1) begin
        if (w[WAY_W-1:0] == f1_way) begin
          rank_reg[f1_set_reg][w*WAY_W+:WAY_W] <= {WAY_W{1'b0}};
        end else if (f1_rank[w] < f1_rank[f1_way]) begin
          rank_reg[f1_set_reg][w*WAY_W+:WAY_W] <= f1_rank[w] + 1'b1;
        end
      end
    end
  end

  // fill pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
      f3_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= fill_read;
      f2_valid_reg <= f1_valid_reg;
      f3_valid_reg <= f2_valid_reg;
    end
  end

  wire [DIFF_W-1:0] f2_diff;

  mpf_stride_diff u_diff (
      .va  (f2_va_reg),
      .last(f2_last_reg),
      .diff(f2_diff)
  );

  always @(posedge clk) begin
    if (fill_read) begin
      f1_mshr_reg <= read_mshr;
      f1_slot_reg <= read_slot;
      f1_set_reg  <= read_set;
      f1_tag_reg  <= read_tag;
      f1_va_reg   <= read_va;
    end
    if (f1_valid_reg) begin
      f2_mshr_reg   <= f1_mshr_reg;
      f2_slot_reg   <= f1_slot_reg;
      f2_found_reg  <= f1_found;
      f2_last_reg   <= f1_last;
      f2_stride_reg <= f1_stride;
      f2_q_reg      <= f1_q;
      f2_va_reg     <= f1_va_reg;
    end
    if (f2_valid_reg) begin
      f3_mshr_reg   <= f2_mshr_reg;
      f3_slot_reg   <= f2_slot_reg;
      f3_found_reg  <= f2_found_reg;
      f3_stride_reg <= f2_stride_reg;
      f3_q_reg      <= f2_q_reg;
      f3_diff_reg   <= f2_diff;
    end
  end

  assign m_inst_valid = f3_valid_reg;
  assign m_inst_mshr = f3_mshr_reg;
  assign m_inst_slot = f3_slot_reg;
  assign m_inst_found = f3_found_reg;
  assign m_inst_stride = f3_stride_reg;
  assign m_inst_q = f3_q_reg;
  assign m_inst_diff = f3_diff_reg;

endmodule
