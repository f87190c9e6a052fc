`include "mpf_defs.vh"

module mpf_link_update #(
    parameter integer SLOT_W = 217
) (
    input wire                              hit,
    input wire [`MPF_LINK_SLOTS*SLOT_W-1:0] slots,
    input wire [           `MPF_HASH_W-1:0] own_hash,
    input wire [             `MPF_XLEN-1:0] value,

    // applied observations, in priority order
    input wire [                        `MPF_LINK_SLOTS-1:0] obs_valid,
    input wire [            `MPF_LINK_SLOTS*`MPF_HASH_W-1:0] obs_cons_hash,
    input wire [            `MPF_LINK_SLOTS*`MPF_BETA_W-1:0] obs_va_low,
    input wire [                            `MPF_BETA_W-1:0] last_value_low,
    input wire [`MPF_LINK_SLOTS*`MPF_ALPHAS*`MPF_BETA_W-1:0] obs_beta,
    input wire [            `MPF_LINK_SLOTS*`MPF_ALPHAS-1:0] obs_ok,

    output reg [`MPF_LINK_SLOTS*SLOT_W-1:0] slots_next,
    output reg                              confident,

    // predictions from the slots as read
    output reg  [             `MPF_LINK_SLOTS-1:0] pred,
    output reg  [             `MPF_LINK_SLOTS-1:0] pred_self,
    output reg  [`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] pred_alpha,
    output reg  [ `MPF_LINK_SLOTS*`MPF_BETA_W-1:0] pred_beta,
    output wire [   `MPF_LINK_SLOTS*`MPF_VA_W-1:0] pred_va,
    output wire [             `MPF_LINK_SLOTS-1:0] pred_va_ok,

    output reg [                                2:0] recognized,
    output reg [                                2:0] unplaced,
    output reg [                `MPF_LINK_SLOTS-1:0] flip,
    output reg [`MPF_LINK_SLOTS*`MPF_CSEL_IDX_W-1:0] flip_index
);

  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer A = `MPF_ALPHAS;
  localparam integer HW = `MPF_HASH_W;
  localparam integer BW = `MPF_BETA_W;
  localparam integer QW = `MPF_Q_W;
  localparam integer SUM_W = `MPF_XLEN + 4;

  // slot fields
  localparam integer F_VALID = 0;
  localparam integer F_HASH = 1;
  localparam integer F_ALPHA = F_HASH + HW;
  localparam integer ALPHA_W = BW + QW;

  localparam [BW-1:0] UNUSABLE = {1'b1, {(BW - 1) {1'b0}}};
  localparam [QW-1:0] Q_MAX = {QW{1'b1}};
  localparam [QW-1:0] Q_PREDICT = 2'd2;


  reg [S-1:0] slot_valid;
  reg [HW-1:0] slot_hash[0:S-1];
  reg [BW-1:0] beta[0:S-1][0:A-1];
  reg [QW-1:0] q[0:S-1][0:A-1];
  reg [QW-1:0] best_q[0:S-1];
  reg [1:0] best_alpha[0:S-1];

  reg [S-1:0] match[0:S-1];
  reg [S-1:0] matched;
  reg [S-1:0] taken;
  reg [S-1:0] newcomer;
  reg [S-1:0] victim;
  reg [S-1:0] has_obs;
  reg [S-1:0] is_new;
  reg found;
  reg [QW-1:0] low_q;
  reg [BW-1:0] new_beta[0:S-1][0:A-1];
  reg [A-1:0] new_ok[0:S-1];
  reg [A-1:0] equal[0:S-1];
  reg [BW-1:0] new_va[0:S-1];
  reg [S*A*BW-1:0] eq_a;
  reg [S*A*BW-1:0] eq_b;
  wire [S*A-1:0] sum_equal;
  // verilator lint_off UNUSEDSIGNAL // read only by the bound checker
  reg [S*A-1:0] equal_ref;
  reg fast_equal_ok;
  // verilator lint_on UNUSEDSIGNAL
  reg [QW-1:0] q_next;
  reg [BW-1:0] beta_next;
  reg all_zero;
  reg any_recognized;
  reg [S*SUM_W-1:0] add_a;
  reg [S*SUM_W-1:0] add_b;
  wire [S*SUM_W-1:0] add_sum;
  reg any_high;
  reg any_odd;
  reg any_three;
  reg all_high;
  reg all_odd_high;
  reg all_odd_low;
  reg [A-1:0] newcomer_ok;
  reg [HW-1:0] newcomer_hash;
  reg [BW-1:0] newcomer_beta[0:A-1];
  reg [BW-1:0] csa_x;
  reg [BW-1:0] csa_y;
  reg [BW-1:0] csa_z;
  reg [BW-2:0] csa_g;

  always @(*) begin : p_slot_valid
    integer s;
    integer c;
    integer a;

    // unpack and rank alphas
    for (s = 0; s < S; s = s + 1) begin
      slot_valid[s] = slots[s*SLOT_W+F_VALID];
      slot_hash[s] = slots[s*SLOT_W+F_HASH+:HW];
      best_q[s] = {QW{1'b0}};
      best_alpha[s] = 2'd0;
      for (a = 0; a < A; a = a + 1) begin
        beta[s][a] = slots[s*SLOT_W+F_ALPHA+a*ALPHA_W+:BW];
        q[s][a] = slots[s*SLOT_W+F_ALPHA+a*ALPHA_W+BW+:QW];
      end

      // highest Q, ties to the smaller alpha, found in parallel
      any_high  = 1'b0;
      any_odd   = 1'b0;
      any_three = 1'b0;
      for (a = 0; a < A; a = a + 1) begin
        any_high  = any_high | q[s][a][1];
        any_odd   = any_odd | q[s][a][0];
        any_three = any_three | (q[s][a] == Q_MAX);
      end
      best_q[s] = {any_high, any_high ? any_three : any_odd};
      found = 1'b0;
      for (a = 0; a < A; a = a + 1) begin
        if (!found && q[s][a] == best_q[s]) begin
          best_alpha[s] = a[1:0];
          found = 1'b1;
        end
      end
    end

    // consumer to slot
    matched = {S{1'b0}};
    taken   = {S{1'b0}};
    for (c = 0; c < S; c = c + 1) begin
      match[c] = {S{1'b0}};
      for (s = 0; s < S; s = s + 1) begin
        match[c][s] = obs_valid[c] && slot_valid[s] && slot_hash[s] == obs_cons_hash[c*HW+:HW];
      end
      matched[c] = (match[c] != {S{1'b0}});
      taken = taken | match[c];
    end

    // only the first unknown consumer gets a slot
    newcomer = {S{1'b0}};
    found = 1'b0;
    unplaced = 3'd0;
    for (c = 0; c < S; c = c + 1) begin
      if (obs_valid[c] && !matched[c]) begin
        if (!found) begin
          newcomer[c] = 1'b1;
          found = 1'b1;
        end else begin
          unplaced = unplaced + 3'd1;
        end
      end
    end

    // victim: lowest free slot, else lowest best Q
    victim = {S{1'b0}};
    found  = 1'b0;
    for (s = 0; s < S; s = s + 1) begin
      if (!found && !slot_valid[s] && !taken[s]) begin
        victim[s] = 1'b1;
        found = 1'b1;
      end
    end

    // lowest best Q among the slots not taken, 3 when every slot is taken
    all_high = 1'b1;
    all_odd_high = 1'b1;
    all_odd_low = 1'b1;
    for (s = 0; s < S; s = s + 1) begin
      if (!taken[s]) begin
        all_high = all_high & best_q[s][1];
        all_odd_high = all_odd_high & best_q[s][0];
        all_odd_low = all_odd_low & (best_q[s][1] | best_q[s][0]);
      end
    end
    low_q = {all_high, all_high ? all_odd_high : all_odd_low};
    for (s = 0; s < S; s = s + 1) begin
      if (!found && !taken[s] && best_q[s] == low_q) begin
        victim[s] = 1'b1;
        found = 1'b1;
      end
    end
    if (newcomer == {S{1'b0}}) begin
      victim = {S{1'b0}};
    end

    // the newcomer's observation, for the victim slot
    newcomer_ok   = {A{1'b0}};
    newcomer_hash = {HW{1'b0}};
    for (a = 0; a < A; a = a + 1) begin
      newcomer_beta[a] = {BW{1'b0}};
    end
    for (c = 0; c < S; c = c + 1) begin
      newcomer_ok   = newcomer_ok | ({A{newcomer[c]}} & obs_ok[c*A+:A]);
      newcomer_hash = newcomer_hash | ({HW{newcomer[c]}} & obs_cons_hash[c*HW+:HW]);
      for (a = 0; a < A; a = a + 1) begin
        newcomer_beta[a] = newcomer_beta[a] | ({BW{newcomer[c]}} & obs_beta[(c*A+a)*BW+:BW]);
      end
    end

    // observation routed to each slot; a victim is never matched, so the
    // compare uses the matched observation alone and runs beside the slot choice
    has_obs = {S{1'b0}};
    for (s = 0; s < S; s = s + 1) begin
      new_ok[s] = {A{1'b0}};
      new_va[s] = {BW{1'b0}};
      for (a = 0; a < A; a = a + 1) begin
        new_beta[s][a] = {BW{1'b0}};
      end
      for (c = 0; c < S; c = c + 1) begin
        if (match[c][s]) begin
          has_obs[s] = 1'b1;
          new_ok[s]  = obs_ok[c*A+:A];
          new_va[s]  = obs_va_low[c*BW+:BW];
          for (a = 0; a < A; a = a + 1) begin
            new_beta[s][a] = obs_beta[(c*A+a)*BW+:BW];
          end
        end
      end
      if (victim[s]) begin
        has_obs[s] = 1'b1;
      end
    end
  end

  // low 48 bits of va - alpha * V == beta, as va + ~(alpha * V) + ~beta + 2 == 0
  // through one carry-save step so the compare does not wait for the sum, with
  // the range and marker flag of the observation covering the high bits
  always @(*) begin : p_csa
    integer s;
    integer a;

    for (s = 0; s < S; s = s + 1) begin
      for (a = 0; a < A; a = a + 1) begin
        csa_x = new_va[s];
        csa_y = ~(last_value_low << a);
        csa_z = ~beta[s][a];
        eq_a[(s*A+a)*BW+:BW] = csa_x ^ csa_y ^ csa_z;
        csa_g = (csa_x[BW-2:0] & csa_y[BW-2:0]) | (csa_x[BW-2:0] & csa_z[BW-2:0]) |
            (csa_y[BW-2:0] & csa_z[BW-2:0]);
        eq_b[(s*A+a)*BW+:BW] = {csa_g, 1'b0};
      end
    end
  end

  always @(*) begin : p_update
    integer s;
    integer a;

    is_new = victim;
    recognized = 3'd0;
    fast_equal_ok = 1'b1;
    for (s = 0; s < S; s = s + 1) begin
      for (a = 0; a < A; a = a + 1) begin
        equal[s][a] = new_ok[s][a] && sum_equal[s*A+a];
        equal_ref[s*A+a] = new_ok[s][a] && new_beta[s][a] == beta[s][a];
        if (equal[s][a] != equal_ref[s*A+a]) begin
          fast_equal_ok = 1'b0;
        end
      end

      // compare and update
      slots_next[s*SLOT_W+:SLOT_W] = slots[s*SLOT_W+:SLOT_W];
      all_zero = 1'b1;
      any_recognized = 1'b0;
      for (a = 0; a < A; a = a + 1) begin
        q_next = q[s][a];
        beta_next = beta[s][a];
        if (is_new[s]) begin
          q_next = {QW{1'b0}};
          beta_next = newcomer_ok[a] ? newcomer_beta[a] : UNUSABLE;
        end else if (has_obs[s]) begin
          // a match means beta_i equals the stored beta, so the written beta
          // is beta_i or the marker and does not wait for the compare
          beta_next = new_ok[s][a] ? new_beta[s][a] : UNUSABLE;
          if (equal[s][a]) begin
            q_next = (q[s][a] == Q_MAX) ? Q_MAX : q[s][a] + 2'd1;
            if (q[s][a] >= Q_PREDICT) begin
              any_recognized = 1'b1;
            end
          end else begin
            q_next = (q[s][a] == {QW{1'b0}}) ? {QW{1'b0}} : q[s][a] - 2'd1;
          end
        end
        if (q_next != {QW{1'b0}}) begin
          all_zero = 1'b0;
        end
        slots_next[s*SLOT_W+F_ALPHA+a*ALPHA_W+:BW] = beta_next;
        slots_next[s*SLOT_W+F_ALPHA+a*ALPHA_W+BW+:QW] = q_next;
      end
      if (is_new[s]) begin
        slots_next[s*SLOT_W+F_VALID] = 1'b1;
        slots_next[s*SLOT_W+F_HASH+:HW] = newcomer_hash;
      end
      flip[s] = hit && has_obs[s] && !is_new[s] && all_zero;
      flip_index[s*`MPF_CSEL_IDX_W+:`MPF_CSEL_IDX_W] = slot_hash[s][`MPF_CSEL_IDX_W-1:0];
      if (hit && has_obs[s] && !is_new[s] && any_recognized) begin
        recognized = recognized + 3'd1;
      end
    end

    // confidence after the update keeps the entry
    confident = 1'b0;
    for (s = 0; s < S; s = s + 1) begin
      for (a = 0; a < A; a = a + 1) begin
        if (slots_next[s*SLOT_W+F_VALID] &&
            slots_next[s*SLOT_W+F_ALPHA+a*ALPHA_W+BW+:QW] >= Q_PREDICT) begin
          confident = 1'b1;
        end
      end
    end

    // predictions on the old Q and old beta
    for (s = 0; s < S; s = s + 1) begin
      pred[s] = hit && slot_valid[s] && !is_new[s] && best_q[s] >= Q_PREDICT &&
          beta[s][best_alpha[s]] != UNUSABLE && (!has_obs[s] || equal[s][best_alpha[s]]);
      pred_self[s] = slot_valid[s] && slot_hash[s] == own_hash;
      pred_alpha[s*`MPF_ALPHA_W+:`MPF_ALPHA_W] = best_alpha[s];
      pred_beta[s*BW+:BW] = beta[s][best_alpha[s]];
      add_a[s*SUM_W+:SUM_W] = {{(SUM_W - `MPF_XLEN) {value[`MPF_XLEN-1]}}, value} << best_alpha[s];
      add_b[s*SUM_W+:SUM_W] = {
        {(SUM_W - BW) {beta[s][best_alpha[s]][BW-1]}}, beta[s][best_alpha[s]]
      };
    end
  end

  genvar ge;
  generate
    for (ge = 0; ge < S * A; ge = ge + 1) begin : g_equal
      mpf_link_sumeq #(
          .WIDTH(BW)
      ) u_equal (
          .a (eq_a[ge*BW+:BW]),
          .b (eq_b[ge*BW+:BW]),
          .k ({{(BW - 1) {1'b1}}, 1'b0}),
          .eq(sum_equal[ge])
      );
    end
  endgenerate

  // alpha * V + beta
  genvar gs;
  generate
    for (gs = 0; gs < S; gs = gs + 1) begin : g_sum
      mpf_link_add #(
          .WIDTH(SUM_W)
      ) u_sum (
          .a  (add_a[gs*SUM_W+:SUM_W]),
          .b  (add_b[gs*SUM_W+:SUM_W]),
          .cin(1'b0),
          .sum(add_sum[gs*SUM_W+:SUM_W])
      );

      assign pred_va[gs*`MPF_VA_W+:`MPF_VA_W] = add_sum[gs*SUM_W+:`MPF_VA_W];
      assign pred_va_ok[gs] =
          (add_sum[gs*SUM_W+`MPF_VA_W-1+:SUM_W-`MPF_VA_W+1] == {(SUM_W - `MPF_VA_W + 1) {1'b0}}) ||
          (add_sum[gs*SUM_W+`MPF_VA_W-1+:SUM_W-`MPF_VA_W+1] == {(SUM_W - `MPF_VA_W + 1) {1'b1}});
    end
  endgenerate

endmodule
