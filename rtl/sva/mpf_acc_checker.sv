`include "mpf_defs.vh"

module mpf_acc_checker #(
    parameter int TAG_W = `MPF_PF_ID_W - 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [                   `MPF_K_W-1:0] ctrl_k_max,
    input logic [                   `MPF_D_W-1:0] ctrl_d,
    input logic [               `MPF_PF_ID_W-1:0] s_dis_pf_id,
    input logic                                   s_dis_disabled,
    input logic [                   `MPF_K_W-1:0] m_k_limit,
    input logic [                   `MPF_D_W-1:0] m_d_limit,
    input logic [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc,
    input logic [           `MPF_ACC_ENTRIES-1:0] entry_valid,
    input logic [           `MPF_ACC_ENTRIES-1:0] entry_disabled,
    input logic [           `MPF_ACC_ENTRIES-1:0] entry_settling,
    input logic [     `MPF_ACC_ENTRIES*TAG_W-1:0] entry_tag
);

  localparam int SETTLE_COUNT_W = $clog2(`MPF_ACC_SETTLE) + 1;

  logic                                   duplicate;
  logic                                   query_disabled;
  logic [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] useful_fields;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < `MPF_ACC_ENTRIES; i++) begin
      for (int j = i + 1; j < `MPF_ACC_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] &&
            entry_tag[i*TAG_W+:TAG_W] == entry_tag[j*TAG_W+:TAG_W]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  always_comb begin
    query_disabled = 1'b0;
    for (int i = 0; i < `MPF_ACC_ENTRIES; i++) begin
      if (entry_valid[i] && entry_disabled[i] &&
          entry_tag[i*TAG_W+:TAG_W] == s_dis_pf_id[TAG_W-1:0]) begin
        query_disabled = s_dis_pf_id[`MPF_PF_ID_LINK_BIT];
      end
    end
  end

  always_comb begin
    useful_fields = '0;
    useful_fields[`MPF_CNT_USEFUL_L1*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = '1;
    useful_fields[`MPF_CNT_USEFUL_L2*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = '1;
  end

  // link table
  a_no_duplicate_link :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  a_disabled_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_disabled & ~entry_valid) == '0);

  a_settling_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_settling & ~entry_valid) == '0);

  a_disable_answer :
  assert property (@(posedge clk) disable iff (!rst_n) s_dis_disabled == query_disabled);

  // settle time
  // A replaced entry always takes a new tag, so a settle time that ends with
  // the tag unchanged has ended in a verdict.
  for (genvar i = 0; i < `MPF_ACC_ENTRIES; i++) begin : g_settle
    logic [SETTLE_COUNT_W-1:0] settle_cycles;
    logic                      was_settling;
    logic                      was_disabled;
    logic [         TAG_W-1:0] last_tag;
    logic                      verdict;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        settle_cycles <= '0;
        was_settling  <= 1'b0;
        was_disabled  <= 1'b0;
      end else begin
        settle_cycles <= entry_settling[i] ? settle_cycles + 1'b1 : '0;
        was_settling  <= entry_settling[i];
        was_disabled  <= entry_disabled[i];
      end
      last_tag <= entry_tag[i*TAG_W+:TAG_W];
    end

    assign verdict = was_settling & ~entry_settling[i] & (entry_tag[i*TAG_W+:TAG_W] == last_tag);

    a_settle_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_settling[i] |-> settle_cycles < SETTLE_COUNT_W'(`MPF_ACC_SETTLE));

    a_settle_full_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict |-> settle_cycles == SETTLE_COUNT_W'(`MPF_ACC_SETTLE));

    a_settling_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        was_settling |-> entry_tag[i*TAG_W+:TAG_W] == last_tag);

    a_disabled_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        was_disabled |-> entry_tag[i*TAG_W+:TAG_W] == last_tag);

    a_disable_after_settle :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_disabled[i] && !was_disabled |-> verdict);
  end

  // limits
  a_k_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_k_max != 0 |-> m_k_limit >= 1 && m_k_limit <= ctrl_k_max);

  a_d_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_d != 0 |-> m_d_limit >= 1 && m_d_limit <= ctrl_d);

  // counts
  a_only_useful_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (m_cnt_inc & ~useful_fields) == '0);

endmodule

bind mpf_acc mpf_acc_checker u_mpf_acc_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_k_max    (ctrl_k_max),
    .ctrl_d        (ctrl_d),
    .s_dis_pf_id   (s_dis_pf_id),
    .s_dis_disabled(s_dis_disabled),
    .m_k_limit     (m_k_limit),
    .m_d_limit     (m_d_limit),
    .m_cnt_inc     (m_cnt_inc),
    .entry_valid   (entry_valid),
    .entry_disabled(entry_disabled),
    .entry_settling(entry_settling),
    .entry_tag     (entry_tag)
);
