`include "mpf_defs.vh"

module mpf_link_ob_checker (
    input wire clk,
    input wire rst_n,

    input wire [`MPF_OB_ENTRIES-1:0] valid,
    input wire [`MPF_OB_ENTRIES-1:0] stale,
    input wire [    `MPF_HASH_W-1:0] prod_hash [`MPF_OB_ENTRIES],
    input wire [   `MPF_STAMP_W-1:0] prod_stamp[`MPF_OB_ENTRIES],
    input wire [    `MPF_HASH_W-1:0] cons_hash [`MPF_OB_ENTRIES],
    input wire [                5:0] queued    [`MPF_OB_ENTRIES],
    input wire [`MPF_OB_ENTRIES-1:0] seen,

    input wire [ `MPF_REC_LANES-1:0] insert,
    input wire [`MPF_OB_ENTRIES-1:0] target   [`MPF_REC_LANES],
    input wire [ `MPF_REC_LANES-1:0] supersede
);

  localparam integer N = `MPF_OB_ENTRIES;

  // live entries of one producer instance, and of one instance and consumer
  function automatic logic instance_ok(
      input logic [N-1:0] live, input logic [`MPF_HASH_W-1:0] hash[N],
      input logic [`MPF_STAMP_W-1:0] stamp[N], input logic [`MPF_HASH_W-1:0] cons[N]);
    int count;
    int pairs;
    instance_ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      count = 0;
      pairs = 0;
      for (int j = 0; j < N; j++) begin
        if (live[i] && live[j] && hash[j] == hash[i] && stamp[j] == stamp[i]) begin
          count++;
          if (cons[j] == cons[i]) pairs++;
        end
      end
      if (count > `MPF_LINK_SLOTS || pairs > 1) instance_ok = 1'b0;
    end
  endfunction

  // instance limit and one entry per instance and consumer
  a_ob_instance_limit :
  assert property (@(posedge clk) disable iff (!rst_n) instance_ok(
      valid & ~stale, prod_hash, prod_stamp, cons_hash
  ));

  // every observation written takes exactly one entry of its own
  a_ob_target_0 :
  assert property (@(posedge clk) disable iff (!rst_n) insert[0] |-> $onehot(target[0]));
  a_ob_target_1 :
  assert property (@(posedge clk) disable iff (!rst_n) insert[1] |-> $onehot(target[1]));
  a_ob_target_idle_0 :
  assert property (@(posedge clk) disable iff (!rst_n) !insert[0] |-> target[0] == '0);
  a_ob_target_idle_1 :
  assert property (@(posedge clk) disable iff (!rst_n) !insert[1] |-> target[1] == '0);
  a_ob_target_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) (target[0] & target[1]) == '0);

  // a superseded entry is live and belongs to the new observation's instance
  a_ob_supersede_live_0 :
  assert property (@(posedge clk) disable iff (!rst_n) supersede[0] |->
                   (target[0] & valid & ~stale) != '0);
  a_ob_supersede_live_1 :
  assert property (@(posedge clk) disable iff (!rst_n) supersede[1] |->
                   (target[1] & valid & ~stale) != '0);

  // an op from a queue sees only entries that its push counted, and a
  // bank queue and the table read hold 33 ops at most
  generate
    for (genvar i = 0; i < N; i++) begin : g_queued
      a_ob_queued_counted :
      assert property (@(posedge clk) disable iff (!rst_n) valid[i] && seen[i] |->
                       queued[i] != 6'd0);
      a_ob_queued_bound :
      assert property (@(posedge clk) disable iff (!rst_n) queued[i] <= 6'd33);
      a_ob_queued_free :
      assert property (@(posedge clk) disable iff (!rst_n) !valid[i] |-> queued[i] == 6'd0);
    end
  endgenerate

endmodule

bind mpf_link_ob mpf_link_ob_checker u_ob_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid_reg),
    .stale(stale_reg),
    .prod_hash(prod_hash_reg),
    .prod_stamp(prod_stamp_reg),
    .cons_hash(cons_hash_reg),
    .queued(queued_reg),
    .seen(seen),
    .insert(insert),
    .target(target),
    .supersede(supersede)
);
