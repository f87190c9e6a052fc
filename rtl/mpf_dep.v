`include "mpf_defs.vh"

module mpf_dep (
    input wire clk,
    input wire rst_n,

    // retire tap
    input wire [            `MPF_LANES-1:0] s_ret_valid,
    input wire [  `MPF_LANES*`MPF_VA_W-1:0] s_ret_pc,
    input wire [`MPF_LANES*`MPF_INSN_W-1:0] s_ret_insn,
    input wire [`MPF_LANES*`MPF_PRIV_W-1:0] s_ret_priv,
    input wire [  `MPF_LANES*`MPF_VA_W-1:0] s_ret_va,
    input wire [  `MPF_LANES*`MPF_XLEN-1:0] s_ret_value,
    input wire                              s_ctx_switch,

    // context generation
    output wire                  m_ctx_switch,
    output wire [`MPF_GEN_W-1:0] m_ctx_gen,

    // records, two lanes, lane 0 older
    output wire [              `MPF_REC_LANES-1:0] m_rec_valid,
    output wire [  `MPF_REC_LANES*`MPF_HASH_W-1:0] m_rec_hash,
    output wire [    `MPF_REC_LANES*`MPF_VA_W-1:0] m_rec_va,
    output wire [    `MPF_REC_LANES*`MPF_XLEN-1:0] m_rec_value,
    output wire [`MPF_REC_LANES*`MPF_FUNCT3_W-1:0] m_rec_funct3,
    output wire [              `MPF_REC_LANES-1:0] m_rec_int,
    output wire [ `MPF_REC_LANES*`MPF_STAMP_W-1:0] m_rec_stamp,
    output wire [   `MPF_REC_LANES*`MPF_GEN_W-1:0] m_rec_gen,
    output wire [              `MPF_REC_LANES-1:0] m_rec_obs_valid,
    output wire [  `MPF_REC_LANES*`MPF_HASH_W-1:0] m_rec_obs_hash,
    output wire [ `MPF_REC_LANES*`MPF_STAMP_W-1:0] m_rec_obs_stamp,

    // chain-select flips from the link banks
    input wire [                `MPF_REC_LANES-1:0] s_csel_flip_valid,
    input wire [`MPF_REC_LANES*`MPF_CSEL_IDX_W-1:0] s_csel_flip_index,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  localparam integer REGS = 31;
  localparam integer LANE_IDX_W = 2;
  localparam integer SOURCES = 2;
  localparam integer CHAIN_W = 2 + `MPF_HASH_W + `MPF_STAMP_W;
  localparam integer HASH_LSB = `MPF_STAMP_W;
  localparam integer OLD_BIT = CHAIN_W - 2;
  localparam integer VALID_BIT = CHAIN_W - 1;
  localparam integer QUARTER_LSB = `MPF_STAMP_W - 2;
  localparam integer TABLE_ITEMS = SOURCES * 2 * `MPF_LANES;
  localparam integer ITEMS = TABLE_ITEMS + `MPF_LANES - 1;
  localparam integer COUNT_W = 3;

  localparam [1:0] CLS_NONE = 2'd0;
  localparam [1:0] CLS_LOAD = 2'd1;
  localparam [1:0] CLS_ALU = 2'd2;

  genvar lane;

  // decode on the way in
  wire [`MPF_LANES*`MPF_HASH_W-1:0] in_hash;
  wire [`MPF_LANES*2-1:0] in_cls;
  wire [`MPF_LANES*`MPF_REG_W-1:0] in_rd;
  wire [`MPF_LANES*`MPF_REG_W-1:0] in_rs1;
  wire [`MPF_LANES*`MPF_REG_W-1:0] in_rs2;
  wire [`MPF_LANES-1:0] in_use_rs1;
  wire [`MPF_LANES-1:0] in_use_rs2;
  wire [`MPF_LANES-1:0] in_user_load;
  wire [`MPF_LANES-1:0] in_chain_load;
  wire [`MPF_LANES*`MPF_FUNCT3_W-1:0] in_funct3;

  generate
    for (lane = 0; lane < `MPF_LANES; lane = lane + 1) begin : g_in
      mpf_pc_hash u_hash (
          .pc  (s_ret_pc[lane*`MPF_VA_W+:`MPF_VA_W]),
          .hash(in_hash[lane*`MPF_HASH_W+:`MPF_HASH_W])
      );

      mpf_dep_decode u_decode (
          .valid     (s_ret_valid[lane]),
          .insn      (s_ret_insn[lane*`MPF_INSN_W+:`MPF_INSN_W]),
          .priv      (s_ret_priv[lane*`MPF_PRIV_W+:`MPF_PRIV_W]),
          .cls       (in_cls[lane*2+:2]),
          .rd        (in_rd[lane*`MPF_REG_W+:`MPF_REG_W]),
          .rs1       (in_rs1[lane*`MPF_REG_W+:`MPF_REG_W]),
          .rs2       (in_rs2[lane*`MPF_REG_W+:`MPF_REG_W]),
          .use_rs1   (in_use_rs1[lane]),
          .use_rs2   (in_use_rs2[lane]),
          .user_load (in_user_load[lane]),
          .chain_load(in_chain_load[lane]),
          .funct3    (in_funct3[lane*`MPF_FUNCT3_W+:`MPF_FUNCT3_W])
      );
    end
  endgenerate

  // context and stamp state
  reg switch_reg;
  reg [`MPF_GEN_W-1:0] gen_reg;
  reg [`MPF_STAMP_W-1:0] stamp_reg;
  reg cross_reg;
  reg [1:0] mark_quarter_reg;

  // lane state for the table cycle
  reg [`MPF_LANES*2-1:0] lane_cls_reg;
  reg [`MPF_LANES-1:0] lane_write_reg;
  reg [`MPF_LANES-1:0] lane_chain_reg;
  reg [`MPF_LANES-1:0] lane_use_rs1_reg;
  reg [`MPF_LANES-1:0] lane_use_rs2_reg;
  reg [`MPF_LANES*`MPF_REG_W-1:0] lane_rd_reg;
  reg [`MPF_LANES*`MPF_REG_W-1:0] lane_rs1_reg;
  reg [`MPF_LANES*`MPF_REG_W-1:0] lane_rs2_reg;
  reg [`MPF_LANES*`MPF_HASH_W-1:0] lane_hash_reg;
  reg [`MPF_LANES*`MPF_STAMP_W-1:0] lane_stamp_reg;
  reg [`MPF_LANES*SOURCES*REGS-1:0] read_select_reg;
  reg [`MPF_LANES*REGS-1:0] write_select_reg;

  // records
  reg [`MPF_REC_LANES-1:0] rec_valid_reg;
  reg [`MPF_REC_LANES*LANE_IDX_W-1:0] rec_lane_reg;
  reg [`MPF_REC_LANES*`MPF_HASH_W-1:0] rec_hash_reg;
  reg [`MPF_REC_LANES*`MPF_VA_W-1:0] rec_va_reg;
  reg [`MPF_REC_LANES*`MPF_XLEN-1:0] rec_value_reg;
  reg [`MPF_REC_LANES*`MPF_FUNCT3_W-1:0] rec_funct3_reg;
  reg [`MPF_REC_LANES-1:0] rec_int_reg;
  reg [`MPF_REC_LANES*`MPF_STAMP_W-1:0] rec_stamp_reg;
  reg [COUNT_W-1:0] loads_reg;
  reg [COUNT_W-1:0] records_reg;
  reg [COUNT_W-1:0] dropped_reg;

  // table and chain-select bits
  reg [REGS*CHAIN_W-1:0] dt_chain0_reg;
  reg [REGS*CHAIN_W-1:0] dt_chain1_reg;
  reg [`MPF_CSEL_ENTRIES-1:0] csel_reg;

  // stamps and record choice
  reg [`MPF_LANES*2-1:0] chain_before;
  reg [`MPF_LANES*2-1:0] user_before;
  reg [COUNT_W-1:0] chain_total;
  reg [COUNT_W-1:0] user_total;
  reg [`MPF_LANES*`MPF_STAMP_W-1:0] in_stamp;
  reg [`MPF_STAMP_W-1:0] stamp_next;
  reg cross_next;
  reg [1:0] mark_quarter_next;
  reg [`MPF_REC_LANES-1:0] rec_valid_next;
  reg [`MPF_REC_LANES*LANE_IDX_W-1:0] rec_lane_next;
  reg [`MPF_REC_LANES*`MPF_HASH_W-1:0] rec_hash_next;
  reg [`MPF_REC_LANES*`MPF_VA_W-1:0] rec_va_next;
  reg [`MPF_REC_LANES*`MPF_XLEN-1:0] rec_value_next;
  reg [`MPF_REC_LANES*`MPF_FUNCT3_W-1:0] rec_funct3_next;
  reg [`MPF_REC_LANES-1:0] rec_int_next;
  reg [`MPF_REC_LANES*`MPF_STAMP_W-1:0] rec_stamp_next;
  reg [COUNT_W-1:0] records_next;

  always @* begin : b_count
    integer i;

    chain_total = {COUNT_W{1'b0}};
    user_total  = {COUNT_W{1'b0}};
    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      chain_before[i*2+:2] = chain_total[1:0];
      user_before[i*2+:2]  = user_total[1:0];
      chain_total          = chain_total + {{(COUNT_W - 1) {1'b0}}, in_chain_load[i]};
      user_total           = user_total + {{(COUNT_W - 1) {1'b0}}, in_user_load[i]};
    end

    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      in_stamp[i*`MPF_STAMP_W+:`MPF_STAMP_W] = stamp_reg +
          {{(`MPF_STAMP_W - 2) {1'b0}}, chain_before[i*2+:2]} +
          {{(`MPF_STAMP_W - 1) {1'b0}}, in_chain_load[i]};
    end

    stamp_next = stamp_reg + {{(`MPF_STAMP_W - COUNT_W) {1'b0}}, chain_total};
    cross_next = stamp_next[`MPF_STAMP_W-1:QUARTER_LSB] != stamp_reg[`MPF_STAMP_W-1:QUARTER_LSB];
    mark_quarter_next = stamp_next[`MPF_STAMP_W-1:QUARTER_LSB] + 2'd2;

    records_next = user_total > 3'd2 ? 3'd2 : user_total;
  end

  // the two oldest user-mode loads
  always @* begin : b_record
    integer i;
    integer k;

    rec_valid_next  = {`MPF_REC_LANES{1'b0}};
    rec_lane_next   = {(`MPF_REC_LANES * LANE_IDX_W) {1'b0}};
    rec_hash_next   = {(`MPF_REC_LANES * `MPF_HASH_W) {1'b0}};
    rec_va_next     = {(`MPF_REC_LANES * `MPF_VA_W) {1'b0}};
    rec_value_next  = {(`MPF_REC_LANES * `MPF_XLEN) {1'b0}};
    rec_funct3_next = {(`MPF_REC_LANES * `MPF_FUNCT3_W) {1'b0}};
    rec_int_next    = {`MPF_REC_LANES{1'b0}};
    rec_stamp_next  = {(`MPF_REC_LANES * `MPF_STAMP_W) {1'b0}};
    for (k = 0; k < `MPF_REC_LANES; k = k + 1) begin
      for (i = 0; i < `MPF_LANES; i = i + 1) begin
        if (in_user_load[i] && user_before[i*2+:2] == k[1:0]) begin
          rec_valid_next[k] = 1'b1;
          rec_lane_next[k*LANE_IDX_W+:LANE_IDX_W] = i[LANE_IDX_W-1:0];
          rec_hash_next[k*`MPF_HASH_W+:`MPF_HASH_W] = in_hash[i*`MPF_HASH_W+:`MPF_HASH_W];
          rec_va_next[k*`MPF_VA_W+:`MPF_VA_W] = s_ret_va[i*`MPF_VA_W+:`MPF_VA_W];
          rec_value_next[k*`MPF_XLEN+:`MPF_XLEN] = s_ret_value[i*`MPF_XLEN+:`MPF_XLEN];
          rec_funct3_next[k*`MPF_FUNCT3_W+:`MPF_FUNCT3_W] =
              in_funct3[i*`MPF_FUNCT3_W+:`MPF_FUNCT3_W];
          rec_int_next[k] = in_cls[i*2+:2] == CLS_LOAD;
          rec_stamp_next[k*`MPF_STAMP_W+:`MPF_STAMP_W] = in_stamp[i*`MPF_STAMP_W+:`MPF_STAMP_W];
        end
      end
    end
  end

  // register selects
  reg [`MPF_LANES-1:0] in_write;
  reg [`MPF_LANES*SOURCES*REGS-1:0] read_select_next;
  reg [`MPF_LANES*REGS-1:0] write_select_next;

  always @* begin : b_select
    integer i;
    integer j;
    integer r;

    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      in_write[i] = in_cls[i*2+:2] != CLS_NONE && in_rd[i*`MPF_REG_W+:`MPF_REG_W] != 0;
    end

    // a switch clears the table before this group reads it
    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      for (r = 1; r <= REGS; r = r + 1) begin
        read_select_next[(i*SOURCES+0)*REGS+r-1] = !s_ctx_switch && in_use_rs1[i] &&
            in_rs1[i*`MPF_REG_W+:`MPF_REG_W] == r[`MPF_REG_W-1:0];
        read_select_next[(i*SOURCES+1)*REGS+r-1] = !s_ctx_switch && in_use_rs2[i] &&
            in_rs2[i*`MPF_REG_W+:`MPF_REG_W] == r[`MPF_REG_W-1:0];
      end
    end

    // youngest writer of each register
    for (r = 1; r <= REGS; r = r + 1) begin
      for (i = 0; i < `MPF_LANES; i = i + 1) begin
        write_select_next[i*REGS+r-1] = in_write[i] &&
            in_rd[i*`MPF_REG_W+:`MPF_REG_W] == r[`MPF_REG_W-1:0];
        for (j = i + 1; j < `MPF_LANES; j = j + 1) begin
          if (in_write[j] && in_rd[j*`MPF_REG_W+:`MPF_REG_W] == r[`MPF_REG_W-1:0]) begin
            write_select_next[i*REGS+r-1] = 1'b0;
          end
        end
      end
    end
  end

  // cycle 0 registers
  always @(posedge clk) begin
    if (!rst_n) begin
      switch_reg       <= 1'b0;
      gen_reg          <= {`MPF_GEN_W{1'b0}};
      stamp_reg        <= {`MPF_STAMP_W{1'b0}};
      cross_reg        <= 1'b0;
      mark_quarter_reg <= 2'd0;
      lane_cls_reg     <= {(`MPF_LANES * 2) {1'b0}};
      lane_write_reg   <= {`MPF_LANES{1'b0}};
      lane_chain_reg   <= {`MPF_LANES{1'b0}};
      lane_use_rs1_reg <= {`MPF_LANES{1'b0}};
      lane_use_rs2_reg <= {`MPF_LANES{1'b0}};
      read_select_reg  <= {(`MPF_LANES * SOURCES * REGS) {1'b0}};
      write_select_reg <= {(`MPF_LANES * REGS) {1'b0}};
      rec_valid_reg    <= {`MPF_REC_LANES{1'b0}};
      loads_reg        <= {COUNT_W{1'b0}};
      records_reg      <= {COUNT_W{1'b0}};
      dropped_reg      <= {COUNT_W{1'b0}};
    end else begin
      switch_reg       <= s_ctx_switch;
      gen_reg          <= gen_reg + {{(`MPF_GEN_W - 1) {1'b0}}, s_ctx_switch};
      stamp_reg        <= stamp_next;
      cross_reg        <= cross_next;
      mark_quarter_reg <= mark_quarter_next;
      lane_cls_reg     <= in_cls;
      lane_write_reg   <= in_write;
      lane_chain_reg   <= in_chain_load;
      lane_use_rs1_reg <= in_use_rs1;
      lane_use_rs2_reg <= in_use_rs2;
      read_select_reg  <= read_select_next;
      write_select_reg <= write_select_next;
      rec_valid_reg    <= rec_valid_next;
      loads_reg        <= user_total;
      records_reg      <= records_next;
      dropped_reg      <= user_total - records_next;
    end
  end

  always @(posedge clk) begin
    lane_rd_reg    <= in_rd;
    lane_rs1_reg   <= in_rs1;
    lane_rs2_reg   <= in_rs2;
    lane_hash_reg  <= in_hash;
    lane_stamp_reg <= in_stamp;
    rec_lane_reg   <= rec_lane_next;
    rec_hash_reg   <= rec_hash_next;
    rec_va_reg     <= rec_va_next;
    rec_value_reg  <= rec_value_next;
    rec_funct3_reg <= rec_funct3_next;
    rec_int_reg    <= rec_int_next;
    rec_stamp_reg  <= rec_stamp_next;
  end

  // old-chain marking
  reg [REGS*CHAIN_W-1:0] marked_chain0;
  reg [REGS*CHAIN_W-1:0] marked_chain1;

  always @* begin : b_mark
    integer r;

    marked_chain0 = dt_chain0_reg;
    marked_chain1 = dt_chain1_reg;
    for (r = 0; r < REGS; r = r + 1) begin
      if (cross_reg && dt_chain0_reg[r*CHAIN_W+QUARTER_LSB+:2] == mark_quarter_reg) begin
        marked_chain0[r*CHAIN_W+OLD_BIT] = 1'b1;
      end
      if (cross_reg && dt_chain1_reg[r*CHAIN_W+QUARTER_LSB+:2] == mark_quarter_reg) begin
        marked_chain1[r*CHAIN_W+OLD_BIT] = 1'b1;
      end
    end
  end

  // table reads and new load chains
  reg [ITEMS*CHAIN_W-1:0] item;

  always @* begin : b_read
    integer i;
    integer r;
    integer s;

    item = {(ITEMS * CHAIN_W) {1'b0}};
    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      for (s = 0; s < SOURCES; s = s + 1) begin
        for (r = 0; r < REGS; r = r + 1) begin
          item[((i*SOURCES+s)*2+0)*CHAIN_W+:CHAIN_W] =
              item[((i*SOURCES+s)*2+0)*CHAIN_W+:CHAIN_W] |
              ({CHAIN_W{read_select_reg[(i*SOURCES+s)*REGS+r]}} & marked_chain0[r*CHAIN_W+:CHAIN_W]);
          item[((i*SOURCES+s)*2+1)*CHAIN_W+:CHAIN_W] =
              item[((i*SOURCES+s)*2+1)*CHAIN_W+:CHAIN_W] |
              ({CHAIN_W{read_select_reg[(i*SOURCES+s)*REGS+r]}} & marked_chain1[r*CHAIN_W+:CHAIN_W]);
        end
      end
    end

    for (i = 0; i < `MPF_LANES - 1; i = i + 1) begin
      item[(TABLE_ITEMS+i)*CHAIN_W+:CHAIN_W] = {
        lane_chain_reg[i],
        1'b0,
        lane_hash_reg[i*`MPF_HASH_W+:`MPF_HASH_W],
        lane_stamp_reg[i*`MPF_STAMP_W+:`MPF_STAMP_W]
      };
    end
  end

  // same-group producers from register fields
  reg [`MPF_LANES*SOURCES*`MPF_LANES-1:0] producer;
  reg [`MPF_LANES*SOURCES-1:0] from_table;
  reg [`MPF_LANES*`MPF_LANES-1:0] reach;
  reg [`MPF_LANES-1:0] lane_alu;
  reg [`MPF_LANES*ITEMS-1:0] member;
  reg [`MPF_REG_W-1:0] source;

  always @* begin : b_producer
    integer i;
    integer j;
    integer k;
    integer s;
    integer c;

    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      lane_alu[i] = lane_cls_reg[i*2+:2] == CLS_ALU;
    end

    producer = {(`MPF_LANES * SOURCES * `MPF_LANES) {1'b0}};
    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      for (s = 0; s < SOURCES; s = s + 1) begin
        source = s == 0 ? lane_rs1_reg[i*`MPF_REG_W+:`MPF_REG_W] :
            lane_rs2_reg[i*`MPF_REG_W+:`MPF_REG_W];
        for (j = 0; j < i; j = j + 1) begin
          if (lane_write_reg[j] && lane_rd_reg[j*`MPF_REG_W+:`MPF_REG_W] == source) begin
            for (k = 0; k < j; k = k + 1) begin
              producer[(i*SOURCES+s)*`MPF_LANES+k] = 1'b0;
            end
            producer[(i*SOURCES+s)*`MPF_LANES+j] = 1'b1;
          end
        end
        from_table[i*SOURCES+s] = producer[(i*SOURCES+s)*`MPF_LANES+:`MPF_LANES] == 0;
      end
    end

    // lane i reads lane k through a path of arithmetic lanes
    reach = {(`MPF_LANES * `MPF_LANES) {1'b0}};
    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      for (k = 0; k < i; k = k + 1) begin
        reach[i*`MPF_LANES+k] =
            (lane_use_rs1_reg[i] && producer[(i*SOURCES+0)*`MPF_LANES+k]) ||
            (lane_use_rs2_reg[i] && producer[(i*SOURCES+1)*`MPF_LANES+k]);
        for (j = k + 1; j < i; j = j + 1) begin
          if (((lane_use_rs1_reg[i] && producer[(i*SOURCES+0)*`MPF_LANES+j]) ||
               (lane_use_rs2_reg[i] && producer[(i*SOURCES+1)*`MPF_LANES+j])) &&
              lane_alu[j] && reach[j*`MPF_LANES+k]) begin
            reach[i*`MPF_LANES+k] = 1'b1;
          end
        end
      end
    end

    // unused sources read nothing, so their items are already empty
    member = {(`MPF_LANES * ITEMS) {1'b0}};
    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      for (k = 0; k <= i; k = k + 1) begin
        for (s = 0; s < SOURCES; s = s + 1) begin
          for (c = 0; c < 2; c = c + 1) begin
            member[i*ITEMS+(k*SOURCES+s)*2+c] = from_table[k*SOURCES+s] &&
                (k == i || (reach[i*`MPF_LANES+k] && lane_alu[k]));
          end
        end
        if (k < i) begin
          member[i*ITEMS+TABLE_ITEMS+k] = reach[i*`MPF_LANES+k];
        end
      end
    end
  end

  // two youngest chains per lane
  wire [`MPF_LANES*CHAIN_W-1:0] youngest;
  wire [`MPF_LANES*CHAIN_W-1:0] second;

  mpf_dep_select #(
      .CHAIN_W(CHAIN_W),
      .ITEMS  (ITEMS)
  ) u_select (
      .counter (stamp_reg),
      .item    (item),
      .member  (member),
      .youngest(youngest),
      .second  (second)
  );

  // value each lane writes to rd
  reg [`MPF_LANES*CHAIN_W-1:0] result0;
  reg [`MPF_LANES*CHAIN_W-1:0] result1;

  always @* begin : b_result
    integer i;

    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      case (lane_cls_reg[i*2+:2])
        CLS_LOAD: begin
          result0[i*CHAIN_W+:CHAIN_W] = {
            1'b1,
            1'b0,
            lane_hash_reg[i*`MPF_HASH_W+:`MPF_HASH_W],
            lane_stamp_reg[i*`MPF_STAMP_W+:`MPF_STAMP_W]
          };
          result1[i*CHAIN_W+:CHAIN_W] = {CHAIN_W{1'b0}};
        end
        CLS_ALU: begin
          result0[i*CHAIN_W+:CHAIN_W] = youngest[i*CHAIN_W+:CHAIN_W];
          result1[i*CHAIN_W+:CHAIN_W] = second[i*CHAIN_W+:CHAIN_W];
        end
        default: begin
          result0[i*CHAIN_W+:CHAIN_W] = {CHAIN_W{1'b0}};
          result1[i*CHAIN_W+:CHAIN_W] = {CHAIN_W{1'b0}};
        end
      endcase
    end
  end

  // table update
  reg [REGS*CHAIN_W-1:0] dt_chain0_next;
  reg [REGS*CHAIN_W-1:0] dt_chain1_next;
  reg written;
  reg [CHAIN_W-1:0] write0;
  reg [CHAIN_W-1:0] write1;

  always @* begin : b_update
    integer i;
    integer r;

    for (r = 0; r < REGS; r = r + 1) begin
      dt_chain0_next[r*CHAIN_W+:CHAIN_W] = marked_chain0[r*CHAIN_W+:CHAIN_W];
      dt_chain1_next[r*CHAIN_W+:CHAIN_W] = marked_chain1[r*CHAIN_W+:CHAIN_W];
      if (switch_reg) begin
        dt_chain0_next[r*CHAIN_W+VALID_BIT] = 1'b0;
        dt_chain1_next[r*CHAIN_W+VALID_BIT] = 1'b0;
      end

      // at most one lane writes a register, the youngest
      written = 1'b0;
      write0  = {CHAIN_W{1'b0}};
      write1  = {CHAIN_W{1'b0}};
      for (i = 0; i < `MPF_LANES; i = i + 1) begin
        written = written | write_select_reg[i*REGS+r];
        write0  = write0 | ({CHAIN_W{write_select_reg[i*REGS+r]}} & result0[i*CHAIN_W+:CHAIN_W]);
        write1  = write1 | ({CHAIN_W{write_select_reg[i*REGS+r]}} & result1[i*CHAIN_W+:CHAIN_W]);
      end
      if (written) begin
        dt_chain0_next[r*CHAIN_W+:CHAIN_W] = write0;
        dt_chain1_next[r*CHAIN_W+:CHAIN_W] = write1;
      end
    end
  end

  // chain-select flips
  reg [`MPF_CSEL_ENTRIES-1:0] csel_next;

  always @* begin : b_flip
    integer k;

    csel_next = csel_reg;
    for (k = 0; k < `MPF_REC_LANES; k = k + 1) begin
      if (s_csel_flip_valid[k]) begin
        csel_next = csel_next ^
            ({{(`MPF_CSEL_ENTRIES - 1) {1'b0}}, 1'b1} <<
             s_csel_flip_index[k*`MPF_CSEL_IDX_W+:`MPF_CSEL_IDX_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dt_chain0_reg <= {(REGS * CHAIN_W) {1'b0}};
      dt_chain1_reg <= {(REGS * CHAIN_W) {1'b0}};
      csel_reg      <= {`MPF_CSEL_ENTRIES{1'b0}};
    end else begin
      dt_chain0_reg <= dt_chain0_next;
      dt_chain1_reg <= dt_chain1_next;
      csel_reg      <= csel_next;
    end
  end

  // rs1 of each lane as older lanes left it
  reg [`MPF_LANES*CHAIN_W-1:0] base0;
  reg [`MPF_LANES*CHAIN_W-1:0] base1;

  always @* begin : b_base
    integer i;
    integer j;

    for (i = 0; i < `MPF_LANES; i = i + 1) begin
      base0[i*CHAIN_W+:CHAIN_W] = item[(i*SOURCES*2+0)*CHAIN_W+:CHAIN_W];
      base1[i*CHAIN_W+:CHAIN_W] = item[(i*SOURCES*2+1)*CHAIN_W+:CHAIN_W];
      for (j = 0; j < i; j = j + 1) begin
        if (producer[(i*SOURCES+0)*`MPF_LANES+j]) begin
          base0[i*CHAIN_W+:CHAIN_W] = result0[j*CHAIN_W+:CHAIN_W];
          base1[i*CHAIN_W+:CHAIN_W] = result1[j*CHAIN_W+:CHAIN_W];
        end
      end
    end
  end

  // observations
  reg [`MPF_REC_LANES-1:0] obs_valid;
  reg [`MPF_REC_LANES*`MPF_HASH_W-1:0] obs_hash;
  reg [`MPF_REC_LANES*`MPF_STAMP_W-1:0] obs_stamp;
  reg [CHAIN_W-1:0] obs_chain0;
  reg [CHAIN_W-1:0] obs_chain1;
  reg [CHAIN_W-1:0] obs_chain;
  reg [LANE_IDX_W-1:0] obs_lane;
  reg obs_select;

  always @* begin : b_observe
    integer k;

    for (k = 0; k < `MPF_REC_LANES; k = k + 1) begin
      obs_lane   = rec_lane_reg[k*LANE_IDX_W+:LANE_IDX_W];
      obs_chain0 = base0[obs_lane*CHAIN_W+:CHAIN_W];
      obs_chain1 = base1[obs_lane*CHAIN_W+:CHAIN_W];
      obs_select = csel_reg[rec_hash_reg[k*`MPF_HASH_W+:`MPF_CSEL_IDX_W]];

      // an empty selected chain falls back to the other one
      if (obs_select && obs_chain1[VALID_BIT] || !obs_chain0[VALID_BIT]) begin
        obs_chain = obs_chain1;
      end else begin
        obs_chain = obs_chain0;
      end

      obs_valid[k] = rec_valid_reg[k] && obs_chain[VALID_BIT];
      obs_hash[k*`MPF_HASH_W+:`MPF_HASH_W] = obs_chain[HASH_LSB+:`MPF_HASH_W];
      obs_stamp[k*`MPF_STAMP_W+:`MPF_STAMP_W] = obs_chain[0+:`MPF_STAMP_W];
    end
  end

  // event counts
  reg [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_inc;

  always @* begin : b_event
    cnt_inc = {(`MPF_NUM_CNT * `MPF_CNT_INC_W) {1'b0}};
    cnt_inc[`MPF_CNT_LOADS*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = loads_reg;
    cnt_inc[`MPF_CNT_RECORDS*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = records_reg;
    cnt_inc[`MPF_CNT_DROP_RECORD*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = dropped_reg;
  end

  // outputs
  assign m_ctx_switch    = switch_reg;
  assign m_ctx_gen       = gen_reg;
  assign m_rec_valid     = rec_valid_reg;
  assign m_rec_hash      = rec_hash_reg;
  assign m_rec_va        = rec_va_reg;
  assign m_rec_value     = rec_value_reg;
  assign m_rec_funct3    = rec_funct3_reg;
  assign m_rec_int       = rec_int_reg;
  assign m_rec_stamp     = rec_stamp_reg;
  assign m_rec_gen       = {`MPF_REC_LANES{gen_reg}};
  assign m_rec_obs_valid = obs_valid;
  assign m_rec_obs_hash  = obs_hash;
  assign m_rec_obs_stamp = obs_stamp;
  assign m_cnt_inc       = cnt_inc;

endmodule
