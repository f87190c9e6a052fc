`include "mpf_defs.vh"

module mpf_acc (
    input wire clk,
    input wire rst_n,

    // control
    input wire [              `MPF_K_W-1:0] ctrl_k_max,
    input wire [              `MPF_D_W-1:0] ctrl_d,
    input wire [`MPF_ACC_LINK_THRESH_W-1:0] ctrl_link_thresh,
    input wire [     `MPF_ACC_THRESH_W-1:0] ctrl_low_thresh,
    input wire [     `MPF_ACC_THRESH_W-1:0] ctrl_high_thresh,
    input wire [   `MPF_ACC_REENABLE_W-1:0] ctrl_reenable,

    // issue events
    input wire                       s_issue_valid,
    input wire [`MPF_REQ_TYPE_W-1:0] s_issue_type,
    input wire [   `MPF_PF_ID_W-1:0] s_issue_pf_id,

    // demand-hit feedback
    input wire                    s_fb_l1_valid,
    input wire [`MPF_PF_ID_W-1:0] s_fb_l1_pf_id,
    input wire                    s_fb_l2_valid,
    input wire [`MPF_PF_ID_W-1:0] s_fb_l2_pf_id,

    // link disable lookup, answered in the same cycle
    input  wire [`MPF_PF_ID_W-1:0] s_dis_pf_id,
    output wire                    s_dis_disabled,

    // throttle
    output wire [`MPF_K_W-1:0] m_k_limit,
    output wire [`MPF_D_W-1:0] m_d_limit,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  // link table
  localparam ENTRY_IDX_W = 6;
  localparam LINK_TAG_W = `MPF_PF_ID_W - 1;
  localparam ISSUE_W = 4;
  localparam USEFUL_W = `MPF_ACC_LINK_THRESH_W;
  localparam integer LAST_ISSUE_VALUE = `MPF_ACC_MIN_ISSUES - 1;
  localparam [ISSUE_W-1:0] LAST_ISSUE = LAST_ISSUE_VALUE[ISSUE_W-1:0];
  localparam [`MPF_ACC_REENABLE_W-1:0] SETTLE_CYCLES = `MPF_ACC_SETTLE;
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_IDLE = 2'd2;

  // entry states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_OPEN = 2'd0;
  localparam [STATE_W-1:0] STATE_SETTLE = 2'd1;
  localparam [STATE_W-1:0] STATE_DISABLED = 2'd2;

  // epoch
  localparam EPOCH_ISSUE_W = 9;
  localparam EPOCH_USEFUL_W = 10;
  localparam SCALED_W = EPOCH_USEFUL_W + 8;
  localparam integer EPOCH_LAST_VALUE = `MPF_ACC_EPOCH - 1;
  localparam [EPOCH_ISSUE_W-1:0] EPOCH_LAST = EPOCH_LAST_VALUE[EPOCH_ISSUE_W-1:0];
  localparam [SCALED_W-1:0] THRESH_ONE = 256;
  localparam [SCALED_W-1:0] EPOCH_ISSUES = `MPF_ACC_EPOCH;

  // event registers
  reg                     issue_valid_reg;
  reg  [`MPF_PF_ID_W-1:0] issue_pf_id_reg;
  reg                     fb_l1_valid_reg;
  reg  [`MPF_PF_ID_W-1:0] fb_l1_pf_id_reg;
  reg                     fb_l2_valid_reg;
  reg  [`MPF_PF_ID_W-1:0] fb_l2_pf_id_reg;

  wire                    prefetch_issue;

  assign prefetch_issue = s_issue_valid &
      ((s_issue_type == `MPF_REQ_PF_L2) | (s_issue_type == `MPF_REQ_PF_L1));

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
      fb_l1_valid_reg <= 1'b0;
      fb_l2_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= prefetch_issue;
      fb_l1_valid_reg <= s_fb_l1_valid;
      fb_l2_valid_reg <= s_fb_l2_valid;
    end
  end

  always @(posedge clk) begin
    issue_pf_id_reg <= s_issue_pf_id;
    fb_l1_pf_id_reg <= s_fb_l1_pf_id;
    fb_l2_pf_id_reg <= s_fb_l2_pf_id;
  end

  // link events
  wire                  link_issue;
  wire                  link_fb_l1;
  wire                  link_fb_l2;
  wire [LINK_TAG_W-1:0] issue_tag;
  wire [LINK_TAG_W-1:0] fb_l1_tag;
  wire [LINK_TAG_W-1:0] fb_l2_tag;
  wire [LINK_TAG_W-1:0] query_tag;

  assign link_issue = issue_valid_reg & issue_pf_id_reg[`MPF_PF_ID_LINK_BIT];
  assign link_fb_l1 = fb_l1_valid_reg & fb_l1_pf_id_reg[`MPF_PF_ID_LINK_BIT];
  assign link_fb_l2 = fb_l2_valid_reg & fb_l2_pf_id_reg[`MPF_PF_ID_LINK_BIT];
  assign issue_tag  = issue_pf_id_reg[LINK_TAG_W-1:0];
  assign fb_l1_tag  = fb_l1_pf_id_reg[LINK_TAG_W-1:0];
  assign fb_l2_tag  = fb_l2_pf_id_reg[LINK_TAG_W-1:0];
  assign query_tag  = s_dis_pf_id[LINK_TAG_W-1:0];

  wire [           `MPF_ACC_ENTRIES-1:0] entry_valid;
  wire [           `MPF_ACC_ENTRIES-1:0] entry_idle;
  // entry_disabled, entry_settling and entry_tag are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           `MPF_ACC_ENTRIES-1:0] entry_disabled;
  wire [           `MPF_ACC_ENTRIES-1:0] entry_settling;
  wire [`MPF_ACC_ENTRIES*LINK_TAG_W-1:0] entry_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           `MPF_ACC_ENTRIES-1:0] issue_hit;
  wire [           `MPF_ACC_ENTRIES-1:0] query_hit;
  wire                                   issue_miss;

  assign issue_miss = link_issue & ~(|issue_hit);

  // victim choice
  // An invalid entry is taken first, otherwise the next idle entry round
  // robin. Settling and disabled entries are never taken, so that a window
  // reaches its verdict and a penalty runs its full time.
  reg     [ENTRY_IDX_W-1:0] rr_ptr_reg;
  reg     [ENTRY_IDX_W-1:0] rr_ptr_next;
  reg     [ENTRY_IDX_W-1:0] free_index;
  reg                       free_found;
  reg     [ENTRY_IDX_W-1:0] rotate_index;
  reg                       rotate_found;
  reg     [ENTRY_IDX_W-1:0] first_index;
  reg                       first_found;
  reg     [ENTRY_IDX_W-1:0] victim_index;
  wire                      allocate;
  integer                   e;

  always @* begin
    free_found   = 1'b0;
    free_index   = {ENTRY_IDX_W{1'b0}};
    rotate_found = 1'b0;
    rotate_index = {ENTRY_IDX_W{1'b0}};
    first_found  = 1'b0;
    first_index  = {ENTRY_IDX_W{1'b0}};
    for (e = `MPF_ACC_ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!entry_valid[e]) begin
        free_found = 1'b1;
        free_index = e[ENTRY_IDX_W-1:0];
      end
      if (entry_idle[e]) begin
        first_found = 1'b1;
        first_index = e[ENTRY_IDX_W-1:0];
        if (e[ENTRY_IDX_W-1:0] >= rr_ptr_reg) begin
          rotate_found = 1'b1;
          rotate_index = e[ENTRY_IDX_W-1:0];
        end
      end
    end

    if (free_found) begin
      victim_index = free_index;
    end else if (rotate_found) begin
      victim_index = rotate_index;
    end else begin
      victim_index = first_index;
    end
  end

  assign allocate = issue_miss & (free_found | first_found);

  always @* begin
    rr_ptr_next = rr_ptr_reg;
    if (allocate && !free_found) begin
      rr_ptr_next = victim_index + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_ptr_reg <= {ENTRY_IDX_W{1'b0}};
    end else begin
      rr_ptr_reg <= rr_ptr_next;
    end
  end

  wire epoch_end;

  // table entries
  genvar n;
  generate
    for (n = 0; n < `MPF_ACC_ENTRIES; n = n + 1) begin : g_entry
      reg                            valid_reg;
      reg                            valid_next;
      reg  [         LINK_TAG_W-1:0] tag_reg;
      reg  [         LINK_TAG_W-1:0] tag_next;
      reg  [            ISSUE_W-1:0] issued_reg;
      reg  [            ISSUE_W-1:0] issued_next;
      reg  [           USEFUL_W-1:0] useful_reg;
      reg  [           USEFUL_W-1:0] useful_next;
      reg  [            STATE_W-1:0] state_reg;
      reg  [            STATE_W-1:0] state_next;
      reg  [`MPF_ACC_REENABLE_W-1:0] timer_reg;
      reg  [`MPF_ACC_REENABLE_W-1:0] timer_next;
      reg  [              AGE_W-1:0] age_reg;
      reg  [              AGE_W-1:0] age_next;

      wire                           fb_l1_hit;
      wire                           fb_l2_hit;
      wire                           victim;
      wire                           timer_expired;
      wire [             USEFUL_W:0] useful_sum;
      wire [           USEFUL_W-1:0] useful_sat;

      assign issue_hit[n] = link_issue & valid_reg & (tag_reg == issue_tag);
      assign fb_l1_hit = link_fb_l1 & valid_reg & (tag_reg == fb_l1_tag);
      assign fb_l2_hit = link_fb_l2 & valid_reg & (tag_reg == fb_l2_tag);
      assign query_hit[n] = valid_reg & (state_reg == STATE_DISABLED) & (tag_reg == query_tag);
      assign victim = allocate & (victim_index == n);
      assign timer_expired = ~(|timer_reg[`MPF_ACC_REENABLE_W-1:1]);

      assign useful_sum = {1'b0, useful_reg} + {{USEFUL_W{1'b0}}, fb_l1_hit} +
          {{USEFUL_W{1'b0}}, fb_l2_hit};
      assign useful_sat = useful_sum[USEFUL_W] ? {USEFUL_W{1'b1}} : useful_sum[USEFUL_W-1:0];

      always @* begin
        valid_next  = valid_reg;
        tag_next    = tag_reg;
        issued_next = issued_reg;
        useful_next = useful_reg;
        state_next  = state_reg;
        timer_next  = timer_reg;
        age_next    = age_reg;
        if (epoch_end && (age_reg != AGE_IDLE)) begin
          age_next = age_reg + 1'b1;
        end

        if (victim) begin
          valid_next  = 1'b1;
          tag_next    = issue_tag;
          issued_next = 1;
          useful_next = {USEFUL_W{1'b0}};
          state_next  = STATE_OPEN;
          age_next    = {AGE_W{1'b0}};
        end else begin
          case (state_reg)
            STATE_OPEN: begin
              useful_next = useful_sat;
              if (issue_hit[n]) begin
                age_next = {AGE_W{1'b0}};
                if (issued_reg == LAST_ISSUE) begin
                  issued_next = {ISSUE_W{1'b0}};
                  state_next  = STATE_SETTLE;
                  timer_next  = SETTLE_CYCLES;
                end else begin
                  issued_next = issued_reg + 1'b1;
                end
              end
            end

            // settle time, feedback only
            STATE_SETTLE: begin
              if (timer_expired) begin
                useful_next = {USEFUL_W{1'b0}};
                if (useful_sat < ctrl_link_thresh) begin
                  state_next = STATE_DISABLED;
                  timer_next = ctrl_reenable;
                end else begin
                  state_next = STATE_OPEN;
                  age_next   = {AGE_W{1'b0}};
                end
              end else begin
                useful_next = useful_sat;
                timer_next  = timer_reg - 1'b1;
              end
            end

            default: begin
              if (timer_expired) begin
                state_next = STATE_OPEN;
                age_next   = {AGE_W{1'b0}};
              end else begin
                timer_next = timer_reg - 1'b1;
              end
            end
          endcase
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg  <= 1'b0;
          tag_reg    <= {LINK_TAG_W{1'b0}};
          issued_reg <= {ISSUE_W{1'b0}};
          useful_reg <= {USEFUL_W{1'b0}};
          state_reg  <= STATE_OPEN;
          timer_reg  <= {`MPF_ACC_REENABLE_W{1'b0}};
          age_reg    <= {AGE_W{1'b0}};
        end else begin
          valid_reg  <= valid_next;
          tag_reg    <= tag_next;
          issued_reg <= issued_next;
          useful_reg <= useful_next;
          state_reg  <= state_next;
          timer_reg  <= timer_next;
          age_reg    <= age_next;
        end
      end

      assign entry_valid[n] = valid_reg;
      assign entry_disabled[n] = (state_reg == STATE_DISABLED);
      assign entry_idle[n] = valid_reg & (state_reg == STATE_OPEN) & (age_reg == AGE_IDLE);
      assign entry_settling[n] = (state_reg == STATE_SETTLE);
      assign entry_tag[n*LINK_TAG_W+:LINK_TAG_W] = tag_reg;
    end
  endgenerate

  assign s_dis_disabled = s_dis_pf_id[`MPF_PF_ID_LINK_BIT] & (|query_hit);

  // global epoch
  reg  [ EPOCH_ISSUE_W-1:0] epoch_issued_reg;
  reg  [ EPOCH_ISSUE_W-1:0] epoch_issued_next;
  reg  [EPOCH_USEFUL_W-1:0] epoch_useful_reg;
  reg  [EPOCH_USEFUL_W-1:0] epoch_useful_next;
  wire [  EPOCH_USEFUL_W:0] epoch_useful_sum;
  wire [EPOCH_USEFUL_W-1:0] epoch_useful_sat;

  assign epoch_useful_sum = {1'b0, epoch_useful_reg} + {{EPOCH_USEFUL_W{1'b0}}, fb_l1_valid_reg} +
      {{EPOCH_USEFUL_W{1'b0}}, fb_l2_valid_reg};
  assign epoch_useful_sat = epoch_useful_sum[EPOCH_USEFUL_W] ? {EPOCH_USEFUL_W{1'b1}} :
      epoch_useful_sum[EPOCH_USEFUL_W-1:0];
  assign epoch_end = issue_valid_reg & (epoch_issued_reg == EPOCH_LAST);

  always @* begin
    epoch_issued_next = epoch_issued_reg;
    epoch_useful_next = epoch_useful_sat;
    if (epoch_end) begin
      epoch_issued_next = {EPOCH_ISSUE_W{1'b0}};
      epoch_useful_next = {EPOCH_USEFUL_W{1'b0}};
    end else if (issue_valid_reg) begin
      epoch_issued_next = epoch_issued_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_issued_reg <= {EPOCH_ISSUE_W{1'b0}};
      epoch_useful_reg <= {EPOCH_USEFUL_W{1'b0}};
    end else begin
      epoch_issued_reg <= epoch_issued_next;
      epoch_useful_reg <= epoch_useful_next;
    end
  end

  // accuracy against the thresholds, useful * 256 against thresh * issued
  wire [SCALED_W-1:0] useful_scaled;
  wire [SCALED_W-1:0] low_scaled;
  wire [SCALED_W-1:0] high_scaled;
  wire                accuracy_low;
  wire                accuracy_high;

  assign useful_scaled = {{(SCALED_W - EPOCH_USEFUL_W) {1'b0}}, epoch_useful_sat} * THRESH_ONE;
  assign low_scaled = {{(SCALED_W - `MPF_ACC_THRESH_W) {1'b0}}, ctrl_low_thresh} * EPOCH_ISSUES;
  assign high_scaled = {{(SCALED_W - `MPF_ACC_THRESH_W) {1'b0}}, ctrl_high_thresh} * EPOCH_ISSUES;
  assign accuracy_low = epoch_end & (useful_scaled < low_scaled);
  assign accuracy_high = epoch_end & (useful_scaled > high_scaled);

  // k and d limits
  reg  [`MPF_K_W-1:0] k_limit_reg;
  reg  [`MPF_K_W-1:0] k_limit_next;
  reg  [`MPF_D_W-1:0] d_limit_reg;
  reg  [`MPF_D_W-1:0] d_limit_next;
  wire [`MPF_K_W-1:0] k_limit;
  wire [`MPF_D_W-1:0] d_limit;

  assign k_limit = (k_limit_reg > ctrl_k_max) ? ctrl_k_max : k_limit_reg;
  assign d_limit = (d_limit_reg > ctrl_d) ? ctrl_d : d_limit_reg;

  always @* begin
    k_limit_next = k_limit;
    d_limit_next = d_limit;
    if (accuracy_low) begin
      k_limit_next = (k_limit > 1) ? (k_limit >> 1) : 1;
      d_limit_next = (d_limit > 1) ? (d_limit >> 1) : 1;
    end else if (accuracy_high) begin
      k_limit_next = (k_limit < ctrl_k_max) ? (k_limit + 1'b1) : ctrl_k_max;
      d_limit_next = (d_limit < ctrl_d) ? (d_limit + 1'b1) : ctrl_d;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      k_limit_reg <= `MPF_K_MAX;
      d_limit_reg <= `MPF_D_MAX;
    end else begin
      k_limit_reg <= k_limit_next;
      d_limit_reg <= d_limit_next;
    end
  end

  assign m_k_limit = k_limit;
  assign m_d_limit = d_limit;

  // useful counters
  reg [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_inc;

  always @* begin
    cnt_inc = {(`MPF_NUM_CNT * `MPF_CNT_INC_W) {1'b0}};
    cnt_inc[`MPF_CNT_USEFUL_L1*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {
      {(`MPF_CNT_INC_W - 1) {1'b0}}, fb_l1_valid_reg
    };
    cnt_inc[`MPF_CNT_USEFUL_L2*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = {
      {(`MPF_CNT_INC_W - 1) {1'b0}}, fb_l2_valid_reg
    };
  end

  assign m_cnt_inc = cnt_inc;

endmodule
