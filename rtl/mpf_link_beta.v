`include "mpf_defs.vh"

// Third stage operands of one link bank: beta_i = a - alpha * V for the four
// registered observations and four alphas, and its range and marker test
module mpf_link_beta (
    input wire [`MPF_LINK_SLOTS*`MPF_VA_W-1:0] obs_va,
    input wire [                `MPF_XLEN-1:0] last_value,

    output wire [`MPF_LINK_SLOTS*`MPF_ALPHAS*`MPF_BETA_W-1:0] beta_i,
    output wire [            `MPF_LINK_SLOTS*`MPF_ALPHAS-1:0] obs_ok
);

  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer A = `MPF_ALPHAS;
  localparam integer VW = `MPF_VA_W;
  localparam integer XW = `MPF_XLEN;
  localparam integer BW = `MPF_BETA_W;
  localparam integer SUM_W = `MPF_XLEN + 4;
  localparam [BW-1:0] UNUSABLE = {1'b1, {(BW - 1) {1'b0}}};

  // beta_i = a + b + 1 for each observation and alpha, with a the address and
  // b the inverted alpha * V. One 47-bit sum gives the low bits of beta_i and
  // the carry into bit 47, which the range test takes. The compare does not
  // use beta_i (mpf_link_update compares the slot's beta sum-addressed) and the
  // high bits are tested carry-free for both carries beside the sum. The marker
  // -2^47 is a carry-free equality on the low 48 bits, which is enough because
  // an in-range beta_i has its high bits equal to bit 47.
  localparam integer LO_W = BW - 1;
  localparam integer HI_W = SUM_W - LO_W;
  localparam [BW-1:0] MARKER_M1 = UNUSABLE - {{(BW - 1) {1'b0}}, 1'b1};
  reg  [   S*A*SUM_W-1:0] sub_a;
  reg  [   S*A*SUM_W-1:0] sub_b;
  wire [S*A*(LO_W+1)-1:0] low_sum;
  reg  [      S*A*BW-1:0] beta_i_c;
  reg  [         S*A-1:0] obs_ok_c;

  always @(*) begin : p_sub_a
    integer c;
    integer a;

    for (c = 0; c < S; c = c + 1) begin
      for (a = 0; a < A; a = a + 1) begin
        sub_a[(c*A+a)*SUM_W+:SUM_W] = {{(SUM_W - VW) {obs_va[c*VW+VW-1]}}, obs_va[c*VW+:VW]};
        sub_b[(c*A+a)*SUM_W+:SUM_W] = ~({{(SUM_W - XW) {last_value[XW-1]}}, last_value} << a);
      end
    end
  end

  genvar gi;
  generate
    for (gi = 0; gi < S * A; gi = gi + 1) begin : g_low
      mpf_link_add #(
          .WIDTH(LO_W + 1)
      ) u_low (
          .a  ({1'b0, sub_a[gi*SUM_W+:LO_W]}),
          .b  ({1'b0, sub_b[gi*SUM_W+:LO_W]}),
          .cin(1'b1),
          .sum(low_sum[gi*(LO_W+1)+:LO_W+1])
      );
    end
  endgenerate

  always @(*) begin : p_beta_i
    integer i;

    for (i = 0; i < S * A; i = i + 1) begin
      beta_i_c[i*BW+:LO_W] = low_sum[i*(LO_W+1)+:LO_W];
      beta_i_c[i*BW+LO_W]  = sub_a[i*SUM_W+LO_W] ^ sub_b[i*SUM_W+LO_W] ^ low_sum[i*(LO_W+1)+LO_W];
    end
  end

  wire [S*A-1:0] hi_zero;
  wire [S*A-1:0] hi_ones;
  wire [S*A-1:0] hi_m2;
  wire [S*A-1:0] is_marker;

  generate
    for (gi = 0; gi < S * A; gi = gi + 1) begin : g_range
      mpf_link_sumeq #(
          .WIDTH(HI_W)
      ) u_zero (
          .a (sub_a[gi*SUM_W+LO_W+:HI_W]),
          .b (sub_b[gi*SUM_W+LO_W+:HI_W]),
          .k ({HI_W{1'b0}}),
          .eq(hi_zero[gi])
      );
      mpf_link_sumeq #(
          .WIDTH(HI_W)
      ) u_ones (
          .a (sub_a[gi*SUM_W+LO_W+:HI_W]),
          .b (sub_b[gi*SUM_W+LO_W+:HI_W]),
          .k ({HI_W{1'b1}}),
          .eq(hi_ones[gi])
      );
      mpf_link_sumeq #(
          .WIDTH(HI_W)
      ) u_m2 (
          .a (sub_a[gi*SUM_W+LO_W+:HI_W]),
          .b (sub_b[gi*SUM_W+LO_W+:HI_W]),
          .k ({{(HI_W - 1) {1'b1}}, 1'b0}),
          .eq(hi_m2[gi])
      );
      mpf_link_sumeq #(
          .WIDTH(BW)
      ) u_marker (
          .a (sub_a[gi*SUM_W+:BW]),
          .b (sub_b[gi*SUM_W+:BW]),
          .k (MARKER_M1),
          .eq(is_marker[gi])
      );
    end
  endgenerate

  // the high bits of the sum are all equal when they are 0 or -1 after the
  // carry from the low bits
  always @(*) begin : p_obs_ok
    integer i;

    for (i = 0; i < S * A; i = i + 1) begin
      obs_ok_c[i] = (low_sum[i*(LO_W+1)+LO_W] ? (hi_ones[i] || hi_m2[i]) : (hi_zero[i] || hi_ones[i])) &&
          !is_marker[i];
    end
  end

  // the same test and beta_i from the full sum, read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  reg [  S*A-1:0] obs_ok_ref;
  reg             beta_i_equal;
  reg [SUM_W-1:0] diff;
  // verilator lint_on UNUSEDSIGNAL
  always @(*) begin : p_obs_ok_ref
    integer i;

    beta_i_equal = 1'b1;
    for (i = 0; i < S * A; i = i + 1) begin
      diff = sub_a[i*SUM_W+:SUM_W] + sub_b[i*SUM_W+:SUM_W] + {{(SUM_W - 1) {1'b0}}, 1'b1};
      obs_ok_ref[i] = ((diff[SUM_W-1:BW-1] == {(SUM_W - BW + 1) {1'b0}}) ||
          (diff[SUM_W-1:BW-1] == {(SUM_W - BW + 1) {1'b1}})) && diff[BW-1:0] != UNUSABLE;
      if (diff[BW-1:0] != beta_i_c[i*BW+:BW]) begin
        beta_i_equal = 1'b0;
      end
    end
  end

  assign beta_i = beta_i_c;
  assign obs_ok = obs_ok_c;

endmodule
