`include "mpf_defs.vh"

module mpf_regs (
    input wire clk,
    input wire rst_n,

    // apb4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`MPF_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // control fields
    output wire                              ctrl_en,
    output wire                              ctrl_stride_en,
    output wire                              ctrl_direct_en,
    output wire                              ctrl_runahead_en,
    output wire                              ctrl_hop_en,
    output wire                              ctrl_l1_en,
    output wire [              `MPF_K_W-1:0] ctrl_k_max,
    output wire [              `MPF_D_W-1:0] ctrl_d,
    output wire [            `MPF_HOP_W-1:0] ctrl_hop_limit,
    output wire [`MPF_ACC_LINK_THRESH_W-1:0] ctrl_link_thresh,
    output wire [     `MPF_ACC_THRESH_W-1:0] ctrl_low_thresh,
    output wire [     `MPF_ACC_THRESH_W-1:0] ctrl_high_thresh,
    output wire [   `MPF_ACC_REENABLE_W-1:0] ctrl_reenable,

    // status
    input wire [`MPF_K_W-1:0] status_k_limit,
    input wire [`MPF_D_W-1:0] status_d_limit,
    input wire [`MPF_GEN_W-1:0] status_gen,
    input wire [`MPF_TGEN_W-1:0] status_tgen,

    // event counts from every unit
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_dep,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_stride,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_link,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_chase,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_xlat,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_req,
    input wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] s_cnt_acc
);

  // register fields
  localparam DATA_W = 32;
  localparam BYTE_MASK_W = 24;
  localparam CTRL_EN_W = 6;
  localparam LIMITS_K_LSB = 0;
  localparam LIMITS_D_LSB = 8;
  localparam LIMITS_HOP_LSB = 16;
  localparam THRESH_LINK_LSB = 0;
  localparam THRESH_LOW_LSB = 8;
  localparam THRESH_HIGH_LSB = 16;
  localparam STATUS_K_LSB = 0;
  localparam STATUS_D_LSB = 8;
  localparam STATUS_GEN_LSB = 16;
  localparam STATUS_TGEN_LSB = 24;
  localparam [DATA_W-1:0] ID_VALUE = 32'h4d50_0100;

  // reset values
  localparam [CTRL_EN_W-1:0] CTRL_EN_RESET = 6'h3f;
  localparam [`MPF_K_W-1:0] K_MAX_RESET = `MPF_K_MAX;
  localparam [`MPF_D_W-1:0] D_RESET = 4;
  localparam [`MPF_HOP_W-1:0] HOP_LIMIT_RESET = `MPF_HOP_MAX;
  localparam [`MPF_ACC_LINK_THRESH_W-1:0] LINK_THRESH_RESET = 2;
  localparam [`MPF_ACC_THRESH_W-1:0] LOW_THRESH_RESET = 64;
  localparam [`MPF_ACC_THRESH_W-1:0] HIGH_THRESH_RESET = 160;
  localparam [`MPF_ACC_REENABLE_W-1:0] REENABLE_RESET = 65535;

  // writable registers, one-hot
  localparam WSEL_W = 4;
  localparam WSEL_CTRL = 0;
  localparam WSEL_LIMITS = 1;
  localparam WSEL_THRESH = 2;
  localparam WSEL_REENABLE = 3;

  // counter bank
  localparam CNT_W = 32;
  localparam CNT_SUM_W = 6;
  localparam CNT_IDX_W = 6;
  localparam CNT_WINDOW_LSB = 8;
  localparam [`MPF_APB_ADDR_W-1:0] CNT_BASE = `MPF_REG_CNT_BASE;

  reg                               ready_reg;
  reg  [                DATA_W-1:0] rdata_reg;
  reg  [                DATA_W-1:0] rdata_next;
  reg                               error_reg;
  reg                               error_next;
  reg  [                WSEL_W-1:0] wsel_reg;
  reg  [                WSEL_W-1:0] wsel_next;

  reg  [             CTRL_EN_W-1:0] ctrl_reg;
  reg  [             CTRL_EN_W-1:0] ctrl_next;
  reg  [              `MPF_K_W-1:0] k_max_reg;
  reg  [              `MPF_K_W-1:0] k_max_next;
  reg  [              `MPF_D_W-1:0] d_reg;
  reg  [              `MPF_D_W-1:0] d_next;
  reg  [            `MPF_HOP_W-1:0] hop_limit_reg;
  reg  [            `MPF_HOP_W-1:0] hop_limit_next;
  reg  [`MPF_ACC_LINK_THRESH_W-1:0] link_thresh_reg;
  reg  [`MPF_ACC_LINK_THRESH_W-1:0] link_thresh_next;
  reg  [     `MPF_ACC_THRESH_W-1:0] low_thresh_reg;
  reg  [     `MPF_ACC_THRESH_W-1:0] low_thresh_next;
  reg  [     `MPF_ACC_THRESH_W-1:0] high_thresh_reg;
  reg  [     `MPF_ACC_THRESH_W-1:0] high_thresh_next;
  reg  [   `MPF_ACC_REENABLE_W-1:0] reenable_reg;
  reg  [   `MPF_ACC_REENABLE_W-1:0] reenable_next;

  wire [    `MPF_NUM_CNT*CNT_W-1:0] cnt_value;

  // apb phases
  wire                              apb_capture;
  wire                              apb_done;
  wire                              apb_write;
  wire                              cnt_clear;

  assign apb_capture = s_apb_psel & ~(s_apb_penable & ready_reg);
  assign apb_done = s_apb_psel & s_apb_penable & ready_reg;
  assign apb_write = apb_done & s_apb_pwrite & ~error_reg;

  // address decode
  wire    [CNT_IDX_W-1:0] cnt_index;
  wire                    cnt_window;
  wire                    addr_aligned;
  reg                     addr_rw;
  reg                     addr_mapped;
  reg     [   DATA_W-1:0] cnt_rdata;
  integer                 i;

  assign cnt_index = s_apb_paddr[2+:CNT_IDX_W];
  assign cnt_window = s_apb_paddr[`MPF_APB_ADDR_W-1:CNT_WINDOW_LSB] ==
      CNT_BASE[`MPF_APB_ADDR_W-1:CNT_WINDOW_LSB];
  assign addr_aligned = s_apb_paddr[1:0] == 2'b00;

  always @* begin
    cnt_rdata = {DATA_W{1'b0}};
    for (i = 0; i < `MPF_NUM_CNT; i = i + 1) begin
      if (cnt_index == i[CNT_IDX_W-1:0]) begin
        cnt_rdata = cnt_value[i*CNT_W+:CNT_W];
      end
    end
  end

  // read data and error, sampled in the setup phase
  always @* begin
    wsel_next   = {WSEL_W{1'b0}};
    addr_rw     = 1'b0;
    addr_mapped = 1'b1;
    rdata_next  = {DATA_W{1'b0}};
    case (s_apb_paddr)
      `MPF_REG_CTRL: begin
        addr_rw = 1'b1;
        wsel_next[WSEL_CTRL] = 1'b1;
        rdata_next[CTRL_EN_W-1:0] = ctrl_reg;
      end
      `MPF_REG_LIMITS: begin
        addr_rw = 1'b1;
        wsel_next[WSEL_LIMITS] = 1'b1;
        rdata_next[LIMITS_K_LSB+:`MPF_K_W] = k_max_reg;
        rdata_next[LIMITS_D_LSB+:`MPF_D_W] = d_reg;
        rdata_next[LIMITS_HOP_LSB+:`MPF_HOP_W] = hop_limit_reg;
      end
      `MPF_REG_THRESH: begin
        addr_rw = 1'b1;
        wsel_next[WSEL_THRESH] = 1'b1;
        rdata_next[THRESH_LINK_LSB+:`MPF_ACC_LINK_THRESH_W] = link_thresh_reg;
        rdata_next[THRESH_LOW_LSB+:`MPF_ACC_THRESH_W] = low_thresh_reg;
        rdata_next[THRESH_HIGH_LSB+:`MPF_ACC_THRESH_W] = high_thresh_reg;
      end
      `MPF_REG_REENABLE: begin
        addr_rw = 1'b1;
        wsel_next[WSEL_REENABLE] = 1'b1;
        rdata_next[`MPF_ACC_REENABLE_W-1:0] = reenable_reg;
      end
      `MPF_REG_STATUS: begin
        rdata_next[STATUS_K_LSB+:`MPF_K_W] = status_k_limit;
        rdata_next[STATUS_D_LSB+:`MPF_D_W] = status_d_limit;
        rdata_next[STATUS_GEN_LSB+:`MPF_GEN_W] = status_gen;
        rdata_next[STATUS_TGEN_LSB+:`MPF_TGEN_W] = status_tgen;
      end
      `MPF_REG_ID: begin
        rdata_next = ID_VALUE;
      end
      default: begin
        addr_mapped = cnt_window & addr_aligned & (cnt_index < `MPF_NUM_CNT);
        rdata_next  = cnt_rdata;
      end
    endcase

    error_next = ~addr_mapped | (s_apb_pwrite & ~addr_rw);
    if (s_apb_pwrite | error_next) begin
      rdata_next = {DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
      rdata_reg <= {DATA_W{1'b0}};
      error_reg <= 1'b0;
      wsel_reg  <= {WSEL_W{1'b0}};
    end else begin
      ready_reg <= 1'b1;
      if (apb_capture) begin
        rdata_reg <= rdata_next;
        error_reg <= error_next;
        wsel_reg  <= wsel_next;
      end
    end
  end

  // register writes
  wire [BYTE_MASK_W-1:0] byte_mask;
  wire [CTRL_EN_W-1:0] ctrl_written;
  wire [`MPF_K_W-1:0] k_max_written;
  wire [`MPF_D_W-1:0] d_written;
  wire [`MPF_HOP_W-1:0] hop_limit_written;
  wire [`MPF_ACC_LINK_THRESH_W-1:0] link_thresh_written;
  wire [`MPF_ACC_THRESH_W-1:0] low_thresh_written;
  wire [`MPF_ACC_THRESH_W-1:0] high_thresh_written;
  wire [`MPF_ACC_REENABLE_W-1:0] reenable_written;

  assign byte_mask = {{8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}};

  assign ctrl_written = (ctrl_reg & ~byte_mask[CTRL_EN_W-1:0]) |
      (s_apb_pwdata[CTRL_EN_W-1:0] & byte_mask[CTRL_EN_W-1:0]);
  assign k_max_written = (k_max_reg & ~byte_mask[LIMITS_K_LSB+:`MPF_K_W]) |
      (s_apb_pwdata[LIMITS_K_LSB+:`MPF_K_W] & byte_mask[LIMITS_K_LSB+:`MPF_K_W]);
  assign d_written = (d_reg & ~byte_mask[LIMITS_D_LSB+:`MPF_D_W]) |
      (s_apb_pwdata[LIMITS_D_LSB+:`MPF_D_W] & byte_mask[LIMITS_D_LSB+:`MPF_D_W]);
  assign hop_limit_written = (hop_limit_reg & ~byte_mask[LIMITS_HOP_LSB+:`MPF_HOP_W]) |
      (s_apb_pwdata[LIMITS_HOP_LSB+:`MPF_HOP_W] & byte_mask[LIMITS_HOP_LSB+:`MPF_HOP_W]);
  assign link_thresh_written =
      (link_thresh_reg & ~byte_mask[THRESH_LINK_LSB+:`MPF_ACC_LINK_THRESH_W]) |
      (s_apb_pwdata[THRESH_LINK_LSB+:`MPF_ACC_LINK_THRESH_W] &
       byte_mask[THRESH_LINK_LSB+:`MPF_ACC_LINK_THRESH_W]);
  assign low_thresh_written = (low_thresh_reg & ~byte_mask[THRESH_LOW_LSB+:`MPF_ACC_THRESH_W]) |
      (s_apb_pwdata[THRESH_LOW_LSB+:`MPF_ACC_THRESH_W] &
       byte_mask[THRESH_LOW_LSB+:`MPF_ACC_THRESH_W]);
  assign high_thresh_written = (high_thresh_reg & ~byte_mask[THRESH_HIGH_LSB+:`MPF_ACC_THRESH_W]) |
      (s_apb_pwdata[THRESH_HIGH_LSB+:`MPF_ACC_THRESH_W] &
       byte_mask[THRESH_HIGH_LSB+:`MPF_ACC_THRESH_W]);
  assign reenable_written = (reenable_reg & ~byte_mask[`MPF_ACC_REENABLE_W-1:0]) |
      (s_apb_pwdata[`MPF_ACC_REENABLE_W-1:0] & byte_mask[`MPF_ACC_REENABLE_W-1:0]);

  assign cnt_clear = apb_write & wsel_reg[WSEL_CTRL] & s_apb_pstrb[1] &
      s_apb_pwdata[`MPF_CTRL_CNT_CLEAR];

  always @* begin
    ctrl_next        = ctrl_reg;
    k_max_next       = k_max_reg;
    d_next           = d_reg;
    hop_limit_next   = hop_limit_reg;
    link_thresh_next = link_thresh_reg;
    low_thresh_next  = low_thresh_reg;
    high_thresh_next = high_thresh_reg;
    reenable_next    = reenable_reg;

    if (apb_write & wsel_reg[WSEL_CTRL]) begin
      ctrl_next = ctrl_written;
    end

    if (apb_write & wsel_reg[WSEL_LIMITS]) begin
      if (k_max_written == 0) begin
        k_max_next = 1;
      end else if (k_max_written > `MPF_K_MAX) begin
        k_max_next = `MPF_K_MAX;
      end else begin
        k_max_next = k_max_written;
      end

      if (d_written == 0) begin
        d_next = 1;
      end else if (d_written > `MPF_D_MAX) begin
        d_next = `MPF_D_MAX;
      end else begin
        d_next = d_written;
      end

      if (hop_limit_written == 0) begin
        hop_limit_next = 1;
      end else if (hop_limit_written > `MPF_HOP_MAX) begin
        hop_limit_next = `MPF_HOP_MAX;
      end else begin
        hop_limit_next = hop_limit_written;
      end
    end

    if (apb_write & wsel_reg[WSEL_THRESH]) begin
      link_thresh_next = link_thresh_written;
      low_thresh_next  = low_thresh_written;
      high_thresh_next = high_thresh_written;
    end

    if (apb_write & wsel_reg[WSEL_REENABLE]) begin
      reenable_next = reenable_written;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg        <= CTRL_EN_RESET;
      k_max_reg       <= K_MAX_RESET;
      d_reg           <= D_RESET;
      hop_limit_reg   <= HOP_LIMIT_RESET;
      link_thresh_reg <= LINK_THRESH_RESET;
      low_thresh_reg  <= LOW_THRESH_RESET;
      high_thresh_reg <= HIGH_THRESH_RESET;
      reenable_reg    <= REENABLE_RESET;
    end else begin
      ctrl_reg        <= ctrl_next;
      k_max_reg       <= k_max_next;
      d_reg           <= d_next;
      hop_limit_reg   <= hop_limit_next;
      link_thresh_reg <= link_thresh_next;
      low_thresh_reg  <= low_thresh_next;
      high_thresh_reg <= high_thresh_next;
      reenable_reg    <= reenable_next;
    end
  end

  // event counters
  localparam CNT_SOURCES = 7;

  wire [CNT_SOURCES*`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_all;

  assign cnt_all = {
    s_cnt_acc, s_cnt_req, s_cnt_xlat, s_cnt_chase, s_cnt_link, s_cnt_stride, s_cnt_dep
  };

  // The seven increments are summed in one cycle and added in the next, so a
  // counter shows an event two cycles after it is presented.
  genvar c;
  generate
    for (c = 0; c < `MPF_NUM_CNT; c = c + 1) begin : g_cnt
      reg     [CNT_SUM_W-1:0] sum;
      reg     [CNT_SUM_W-1:0] sum_reg;
      reg     [    CNT_W-1:0] count_reg;
      integer                 j;

      always @* begin
        sum = {CNT_SUM_W{1'b0}};
        for (j = 0; j < CNT_SOURCES; j = j + 1) begin
          sum = sum + {{(CNT_SUM_W - `MPF_CNT_INC_W) {1'b0}},
                       cnt_all[(j*`MPF_NUM_CNT+c)*`MPF_CNT_INC_W+:`MPF_CNT_INC_W]};
        end
      end

      // a clear also drops the sum in flight
      always @(posedge clk) begin
        if (!rst_n || cnt_clear) begin
          sum_reg   <= {CNT_SUM_W{1'b0}};
          count_reg <= {CNT_W{1'b0}};
        end else begin
          sum_reg   <= sum;
          count_reg <= count_reg + {{(CNT_W - CNT_SUM_W) {1'b0}}, sum_reg};
        end
      end

      assign cnt_value[c*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  // Protection attributes are not checked, so every access is allowed. Byte 3
  // of every writable register is reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] apb_unused = {s_apb_pprot, s_apb_pstrb[3], s_apb_pwdata[31:24]};
  /* verilator lint_on UNUSEDSIGNAL */

  // outputs
  assign s_apb_pready = ready_reg & rst_n;
  assign s_apb_prdata = rdata_reg;
  assign s_apb_pslverr = error_reg & apb_done & rst_n;

  assign ctrl_en = ctrl_reg[`MPF_CTRL_EN];
  assign ctrl_stride_en = ctrl_reg[`MPF_CTRL_STRIDE_EN];
  assign ctrl_direct_en = ctrl_reg[`MPF_CTRL_DIRECT_EN];
  assign ctrl_runahead_en = ctrl_reg[`MPF_CTRL_RUNAHEAD_EN];
  assign ctrl_hop_en = ctrl_reg[`MPF_CTRL_HOP_EN];
  assign ctrl_l1_en = ctrl_reg[`MPF_CTRL_L1_EN];
  assign ctrl_k_max = k_max_reg;
  assign ctrl_d = d_reg;
  assign ctrl_hop_limit = hop_limit_reg;
  assign ctrl_link_thresh = link_thresh_reg;
  assign ctrl_low_thresh = low_thresh_reg;
  assign ctrl_high_thresh = high_thresh_reg;
  assign ctrl_reenable = reenable_reg;

endmodule
