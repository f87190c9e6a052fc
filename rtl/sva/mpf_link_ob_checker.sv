`include "mpf_defs.vh"

module mpf_link_ob_checker (
    input wire clk,
    input wire rst_n,

    input wire [`MPF_OB_ENTRIES-1:0] valid,
    input wire [`MPF_OB_ENTRIES-1:0] stale,
    input wire [    `MPF_HASH_W-1:0] prod_hash [`MPF_OB_ENTRIES],
    input wire [   `MPF_STAMP_W-1:0] prod_stamp[`MPF_OB_ENTRIES],
    input wire [    `MPF_HASH_W-1:0] cons_hash [`MPF_OB_ENTRIES],
    input wire [`MPF_OB_ENTRIES-1:0] awaited,
    input wire [`MPF_OB_ENTRIES-1:0] seen,
    input wire [`MPF_OB_ENTRIES-1:0] removed,

    input wire [`MPF_REC_LANES-1:0] op_valid,
    input wire [`MPF_REC_LANES*`MPF_HASH_W-1:0] op_hash,
    input wire [`MPF_REC_LANES*`MPF_STAMP_W-1:0] op_stamp,
    input wire [`MPF_REC_LANES*(`MPF_OB_ENTRIES+1)-1:0] cand,
    input wire [`MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] sel_valid,
    input wire [`MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_HASH_W-1:0] sel_cons_hash,
    input wire [`MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_VA_W-1:0] sel_va,
    input wire [`MPF_VA_W-1:0] va[`MPF_OB_ENTRIES],
    input wire [`MPF_OB_ENTRIES*`MPF_OB_ENTRIES-1:0] older,
    input wire [`MPF_STAMP_W-1:0] stg_prod_stamp,
    input wire [`MPF_HASH_W-1:0] stg_cons_hash,
    input wire [`MPF_VA_W-1:0] stg_va,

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

  // the selection of an op's bank holds the newest candidates of the entry's
  // stamp, the same-group one first, up to four, and nothing else
  function automatic logic select_ok(input int b);
    logic [N-1:0] pairs;
    int shift;
    int count;
    int position;
    int selected;
    select_ok = 1'b1;
    shift = (cand[b*(N+1)+N] && stg_prod_stamp == op_stamp[b*`MPF_STAMP_W+:`MPF_STAMP_W]) ? 1 : 0;
    for (int i = 0; i < N; i++) begin
      pairs[i] = cand[b*(N+1)+i] && prod_stamp[i] == op_stamp[b*`MPF_STAMP_W+:`MPF_STAMP_W];
    end
    count = shift + $countones(pairs);
    selected = $countones(sel_valid[b*`MPF_LINK_SLOTS+:`MPF_LINK_SLOTS]);
    if (selected != ((count < `MPF_LINK_SLOTS) ? count : `MPF_LINK_SLOTS)) select_ok = 1'b0;
    if (shift == 1 && (sel_cons_hash[(b*`MPF_LINK_SLOTS)*`MPF_HASH_W+:`MPF_HASH_W] != stg_cons_hash ||
                       sel_va[(b*`MPF_LINK_SLOTS)*`MPF_VA_W+:`MPF_VA_W] != stg_va)) begin
      select_ok = 1'b0;
    end
    for (int i = 0; i < N; i++) begin
      if (pairs[i]) begin
        position = shift;
        for (int j = 0; j < N; j++) begin
          if (pairs[j] && older[i*N+j]) position++;
        end
        if (position < `MPF_LINK_SLOTS &&
            (!sel_valid[b*`MPF_LINK_SLOTS+position] ||
             sel_cons_hash[(b*`MPF_LINK_SLOTS+position)*`MPF_HASH_W+:`MPF_HASH_W] != cons_hash[i] ||
             sel_va[(b*`MPF_LINK_SLOTS+position)*`MPF_VA_W+:`MPF_VA_W] != va[i])) begin
          select_ok = 1'b0;
        end
      end
    end
  endfunction

  a_ob_select_0 :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid[0] |-> select_ok(0));
  a_ob_select_1 :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid[1] |-> select_ok(1));
  a_ob_select_idle_0 :
  assert property (@(posedge clk) disable iff (!rst_n) !op_valid[0] |->
                   sel_valid[0+:`MPF_LINK_SLOTS] == '0);
  a_ob_select_idle_1 :
  assert property (@(posedge clk) disable iff (!rst_n) !op_valid[1] |->
                   sel_valid[`MPF_LINK_SLOTS+:`MPF_LINK_SLOTS] == '0);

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

  // an op from a queue sees only entries that its push flagged, and frees
  // every one of them, so the flag never has to be cleared by an op
  a_ob_awaited_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) (valid & seen & ~awaited) == '0);
  a_ob_awaited_freed :
  assert property (@(posedge clk) disable iff (!rst_n) (valid & seen & ~removed) == '0);
  // the selection ranks an entry once, for the bank of its hash bit 0
  a_ob_op_bank_0 :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid[0] |-> !op_hash[0]);
  a_ob_op_bank_1 :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid[1] |-> op_hash[`MPF_HASH_W]);

  a_ob_awaited_free :
  assert property (@(posedge clk) disable iff (!rst_n) (~valid & awaited) == '0);

endmodule

bind mpf_link_ob mpf_link_ob_checker u_ob_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid_reg),
    .stale(stale_reg),
    .prod_hash(prod_hash_reg),
    .prod_stamp(prod_stamp_reg),
    .cons_hash(cons_hash_reg),
    .awaited(awaited_reg),
    .seen(seen),
    .removed(remove[0+:`MPF_OB_ENTRIES] | remove[`MPF_OB_ENTRIES+1+:`MPF_OB_ENTRIES]),
    .op_valid(op_valid),
    .op_hash(op_hash),
    .op_stamp(op_stamp),
    .cand(cand_c),
    .sel_valid(sel_valid_c),
    .sel_cons_hash(sel_cons_c),
    .sel_va(sel_va_c),
    .va(va_reg),
    .older(older_flat),
    .stg_prod_stamp(stg_prod_stamp[0+:`MPF_STAMP_W]),
    .stg_cons_hash(stg_cons_hash[0+:`MPF_HASH_W]),
    .stg_va(stg_va[0+:`MPF_VA_W]),
    .insert(insert),
    .target(target),
    .supersede(supersede)
);
