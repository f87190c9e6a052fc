`include "mpf_defs.vh"

// Drives mpf_link_ob alone. Expected entries and counts come from a list model of the
// write rules in interface.rst (Link table) and link.rst (Observation buffer), applied
// one observation at a time in lane order, and from hand counts in the directed cases.
module tb_ob;

  localparam integer N = `MPF_OB_ENTRIES;
  localparam integer C = N + 1;
  localparam integer L = `MPF_REC_LANES;
  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer HW = `MPF_HASH_W;
  localparam integer TW = `MPF_STAMP_W;
  localparam integer VW = `MPF_VA_W;
  localparam integer SEQ_W = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctx_switch = 1'b0;
  logic [SEQ_W-1:0] seq = '0;

  logic [L-1:0] stg_valid = '0;
  logic [L*HW-1:0] stg_prod_hash = '0;
  logic [L*TW-1:0] stg_prod_stamp = '0;
  logic [L*HW-1:0] stg_cons_hash = '0;
  logic [L*VW-1:0] stg_va = '0;
  logic [SEQ_W-1:0] stg_seq = '0;

  logic [L*HW-1:0] look_hash = '0;
  logic [L-1:0] look_has;
  logic [L-1:0] look_queued = '0;

  logic [L-1:0] op_valid = '0;
  logic [L-1:0] op_current = '0;
  logic [L*HW-1:0] op_hash = '0;
  logic [L*SEQ_W-1:0] op_seq = '0;
  logic [L-1:0] op_lane = '0;
  logic [L-1:0] op_group = '0;
  logic [L*TW-1:0] op_stamp = '0;
  logic [L*C-1:0] cand_vec;
  logic [L*S-1:0] sel_valid;
  logic [L*S*HW-1:0] sel_cons_hash;
  logic [L*S*VW-1:0] sel_va;
  logic [L*C-1:0] remove;

  logic [4:0] expire_count;
  logic [1:0] superseded;

  always #5 clk = ~clk;

  // every op frees what it sees, whether its tag matches or not
  always_comb begin
    for (int b = 0; b < L; b++) remove[b*C+:C] = op_valid[b] ? cand_vec[b*C+:C] : '0;
  end

  mpf_link_ob #(
      .SEQ_W(SEQ_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_switch    (ctx_switch),
      .seq           (seq),
      .stg_valid     (stg_valid),
      .stg_prod_hash (stg_prod_hash),
      .stg_prod_stamp(stg_prod_stamp),
      .stg_cons_hash (stg_cons_hash),
      .stg_va        (stg_va),
      .stg_seq       (stg_seq),
      .look_hash     (look_hash),
      .look_has      (look_has),
      .look_queued   (look_queued),
      .op_valid      (op_valid),
      .op_current    (op_current),
      .op_hash       (op_hash),
      .op_seq        (op_seq),
      .op_lane       (op_lane),
      .op_group      (op_group),
      .op_stamp      (op_stamp),
      .cand_vec      (cand_vec),
      .sel_valid     (sel_valid),
      .sel_cons_hash (sel_cons_hash),
      .sel_va        (sel_va),
      .remove        (remove),
      .expire_count  (expire_count),
      .superseded    (superseded)
  );

  int errors = 0;
  int passed = 0;
  int failed = 0;
  longint expired_total;
  longint superseded_total;
  longint unsigned va_next = 64'h1000;

  function automatic void fail(string what);
    errors++;
    $display("  error: %s", what);
  endfunction

  // list model, oldest first
  typedef struct {
    logic [HW-1:0] hash;
    logic [TW-1:0] stamp;
    logic [HW-1:0] cons;
    logic [VW-1:0] va;
  } obs_t;

  obs_t model[$];
  longint model_expired;
  longint model_superseded;
  longint model_freed;

  function automatic void model_write(obs_t o);
    int count = 0;
    for (int i = 0; i < model.size(); i++) begin
      if (model[i].hash == o.hash && model[i].stamp == o.stamp && model[i].cons == o.cons) begin
        model.delete(i);
        model.push_back(o);
        return;
      end
    end
    foreach (model[i]) if (model[i].hash == o.hash && model[i].stamp == o.stamp) count++;
    if (count >= S) begin
      for (int i = 0; i < model.size(); i++) begin
        if (model[i].hash == o.hash && model[i].stamp == o.stamp) begin
          model.delete(i);
          break;
        end
      end
      model_superseded++;
    end else if (model.size() == N) begin
      model.delete(0);
      model_expired++;
    end
    model.push_back(o);
  endfunction

  function automatic void model_remove(logic [HW-1:0] hash);
    for (int i = model.size() - 1; i >= 0; i--) begin
      if (model[i].hash == hash) begin
        model.delete(i);
        model_freed++;
      end
    end
  endfunction

  // the RTL entries in age order
  function automatic void rtl_entries(output obs_t list[$]);
    int order[N];
    list = {};
    for (int i = 0; i < N; i++) begin
      order[i] = -1;
      if (dut.valid_reg[i]) begin
        order[i] = 0;
        for (int j = 0; j < N; j++) if (dut.valid_reg[j] && dut.older[j][i]) order[i]++;
      end
    end
    for (int k = 0; k < N; k++) begin
      for (int i = 0; i < N; i++) begin
        if (order[i] == k) begin
          obs_t o;
          o.hash = dut.prod_hash_reg[i];
          o.stamp = dut.prod_stamp_reg[i];
          o.cons = dut.cons_hash_reg[i];
          o.va = dut.va_reg[i];
          list.push_back(o);
        end
      end
    end
  endfunction

  function automatic void compare_entries(string where);
    obs_t list[$];
    rtl_entries(list);
    if (list.size() != model.size()) begin
      fail($sformatf("%s: %0d entries, model %0d", where, list.size(), model.size()));
      return;
    end
    foreach (list[i]) begin
      if (list[i] != model[i]) begin
        fail($sformatf(
             "%s: entry %0d holds %h/%0d/%h va %h, model %h/%0d/%h va %h",
             where,
             i,
             list[i].hash,
             list[i].stamp,
             list[i].cons,
             list[i].va,
             model[i].hash,
             model[i].stamp,
             model[i].cons,
             model[i].va
             ));
        return;
      end
    end
  endfunction

  // one cycle, with the counts sampled before the edge
  task automatic step();
    @(negedge clk);
    expired_total += expire_count;
    superseded_total += superseded;
    @(posedge clk);
    #1;
    seq <= seq + 1'b1;
    stg_valid <= '0;
    op_valid <= '0;
    look_queued <= '0;
    ctx_switch <= 1'b0;
    #1;
  endtask

  function automatic obs_t make_obs(logic [HW-1:0] hash, logic [TW-1:0] stamp, logic [HW-1:0] cons);
    obs_t o;
    o.hash = hash;
    o.stamp = stamp;
    o.cons = cons;
    o.va = va_next;
    va_next += 64'h40;
    return o;
  endfunction

  // observations of one retire group, written to the model in lane order
  task automatic stage(int lane, obs_t o);
    stg_valid[lane] = 1'b1;
    stg_prod_hash[lane*HW+:HW] = o.hash;
    stg_prod_stamp[lane*TW+:TW] = o.stamp;
    stg_cons_hash[lane*HW+:HW] = o.cons;
    stg_va[lane*VW+:VW] = o.va;
    stg_seq = seq;
  endtask

  // an op of the bank that sees every entry written before this cycle, on an
  // entry whose last value has the stamp given; in lane 1 of its group it also
  // sees the staged observation of lane 0
  task automatic op(int bank, logic [HW-1:0] hash, bit queued = 1'b0, bit current = 1'b1,
                    logic [TW-1:0] stamp = '0, bit lane = 1'b0);
    op_valid[bank] = 1'b1;
    op_current[bank] = current;
    op_hash[bank*HW+:HW] = hash;
    op_seq[bank*SEQ_W+:SEQ_W] = seq;
    op_lane[bank] = lane;
    op_group[bank] = !queued;
    op_stamp[bank*TW+:TW] = stamp;
  endtask

  // the selection an op must see: the staged observation of its group if it
  // has the entry's stamp, then the model's entries of that stamp, newest
  // first, four in all at most
  function automatic void expected_selection(int bank, bit staged, output obs_t list[$]);
    logic [HW-1:0] hash = op_hash[bank*HW+:HW];
    logic [TW-1:0] stamp = op_stamp[bank*TW+:TW];
    list = {};
    if (staged && stg_valid[0] && stg_prod_hash[0+:HW] == hash &&
        stg_prod_stamp[0+:TW] == stamp) begin
      list.push_back(make_obs_copy(0));
    end
    for (int i = model.size() - 1; i >= 0 && list.size() < S; i--) begin
      if (model[i].hash == hash && model[i].stamp == stamp) list.push_back(model[i]);
    end
  endfunction

  // checks the selection of every bank with an op
  task automatic check_selection(string where);
    #1;
    for (int bank = 0; bank < L; bank++) begin
      if (op_valid[bank]) check_bank(where, bank);
      else if (sel_valid[bank*S+:S] != '0)
        fail($sformatf("%s: bank %0d selects without an op", where, bank));
    end
  endtask

  function automatic void check_bank(string where, int bank);
    obs_t list[$];
    expected_selection(bank, op_lane[bank] && op_group[bank], list);
    for (int k = 0; k < S; k++) begin
      if (k < list.size()) begin
        if (!sel_valid[bank*S+k] || sel_cons_hash[(bank*S+k)*HW+:HW] != list[k].cons ||
            sel_va[(bank*S+k)*VW+:VW] != list[k].va) begin
          fail($sformatf(
               "%s: bank %0d selection %0d is %0d/%h va %h, expected %h va %h",
               where,
               bank,
               k,
               sel_valid[bank*S+k],
               sel_cons_hash[(bank*S+k)*HW+:HW],
               sel_va[(bank*S+k)*VW+:VW],
               list[k].cons,
               list[k].va
               ));
        end
      end else if (sel_valid[bank*S+k]) begin
        fail($sformatf("%s: bank %0d selection %0d valid, expected %0d", where, bank, k, list.size()
             ));
      end
    end
  endfunction

  task automatic reset_unit();
    rst_n = 1'b0;
    stg_valid = '0;
    op_valid = '0;
    look_queued = '0;
    ctx_switch = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model = {};
    model_expired = 0;
    model_superseded = 0;
    model_freed = 0;
    expired_total = 0;
    superseded_total = 0;
  endtask

  task automatic finish_case(string name);
    if (errors == 0) begin
      passed++;
      $display("%-24s pass", name);
    end else begin
      failed++;
      $display("%-24s FAIL", name);
    end
    errors = 0;
  endtask

  task automatic expect_counts(string where, longint expired, longint replaced);
    // expiries leave a cycle after their write, so the last cycle's are still on the port
    if (expired_total + expire_count != expired)
      fail($sformatf(
           "%s: DROP_OB_EXPIRE %0d, expected %0d", where, expired_total + expire_count, expired));
    if (superseded_total != replaced)
      fail($sformatf("%s: OB_SUPERSEDED %0d, expected %0d", where, superseded_total, replaced));
  endtask

  // writes one observation per cycle in lane 0, of one instance or, spread, of one each
  task automatic fill(logic [HW-1:0] hash, logic [TW-1:0] stamp, int count, int cons_base,
                      bit spread = 1'b0);
    for (int k = 0; k < count; k++) begin
      obs_t o = make_obs(hash, spread ? stamp + 10'(k) : stamp, 16'(cons_base + k));
      stage(0, o);
      model_write(o);
      step();
    end
  endtask

  localparam logic [HW-1:0] P = 16'h0102;
  localparam logic [HW-1:0] Q = 16'h0204;
  localparam logic [HW-1:0] R = 16'h0306;
  localparam logic [HW-1:0] T = 16'h0408;

  // two entries of P, one op pushed before a switch and one in its cycle
  task automatic two_ops_across_switch();
    reset_unit();
    fill(P, 10'd7, 2, 16'h200);
    look_hash[0+:HW] = P;
    look_queued[0]   = 1'b1;
    step();
    look_hash[HW+:HW] = P;
    look_queued[1] = 1'b1;
    ctx_switch = 1'b1;
    step();
  endtask

  // lanes 0 and 1 both observe P's instance, which holds three entries
  task automatic case_two_lanes();
    obs_t a;
    obs_t b;
    reset_unit();
    fill(P, 10'd5, 3, 16'h100);
    a = make_obs(P, 10'd5, 16'h200);
    b = make_obs(P, 10'd5, 16'h201);
    stage(0, a);
    stage(1, b);
    model_write(a);
    model_write(b);
    step();
    compare_entries("two lanes");
    expect_counts("two lanes", 0, 1);

    // the same consumer in both lanes: only the younger is kept
    a = make_obs(P, 10'd5, 16'h300);
    b = make_obs(P, 10'd5, 16'h300);
    stage(0, a);
    stage(1, b);
    model_write(a);
    model_write(b);
    step();
    compare_entries("two lanes, one consumer");
    expect_counts("two lanes, one consumer", 0, 2);
    finish_case("two_lanes");
  endtask

  // a fifth observation of an instance while the buffer is full supersedes, and does not expire
  task automatic case_fifth_full();
    obs_t o;
    reset_unit();
    fill(Q, 10'd1, 6, 16'h100, 1'b1);
    fill(P, 10'd7, 4, 16'h200);
    fill(R, 10'd20, 6, 16'h300, 1'b1);
    o = make_obs(P, 10'd7, 16'h2ff);
    stage(0, o);
    model_write(o);
    step();
    compare_entries("fifth, full");
    expect_counts("fifth, full", 0, 1);

    // lane 0 expires the oldest entry, lane 1 supersedes in its instance
    stage(0, make_obs(T, 10'd3, 16'h400));
    stage(1, make_obs(P, 10'd7, 16'h2fe));
    model_write(make_obs_copy(0));
    model_write(make_obs_copy(1));
    step();
    compare_entries("expire and supersede");
    expect_counts("expire and supersede", 1, 2);
    finish_case("fifth_full");
  endtask

  function automatic obs_t make_obs_copy(int lane);
    obs_t o;
    o.hash = stg_prod_hash[lane*HW+:HW];
    o.stamp = stg_prod_stamp[lane*TW+:TW];
    o.cons = stg_cons_hash[lane*HW+:HW];
    o.va = stg_va[lane*VW+:VW];
    return o;
  endfunction

  // P's op frees its four entries in the cycle its fifth observation is written
  task automatic case_freed_same_cycle();
    obs_t o;
    reset_unit();
    fill(P, 10'd7, 4, 16'h200);
    fill(Q, 10'd1, 12, 16'h100, 1'b1);
    o = make_obs(P, 10'd7, 16'h2ff);
    stage(0, o);
    op(0, P);
    model_remove(P);
    model_write(o);
    step();
    compare_entries("freed in the write cycle");
    expect_counts("freed in the write cycle", 0, 0);

    // the same with three entries left by the write of that cycle
    fill(P, 10'd7, 3, 16'h210);
    o = make_obs(P, 10'd7, 16'h2fe);
    stage(0, o);
    op(0, P);
    model_remove(P);
    model_write(o);
    step();
    compare_entries("three freed");
    expect_counts("three freed", 0, 0);
    finish_case("freed_same_cycle");
  endtask

  // an op frees its producer's entries in a full buffer, and the four writes after it
  // take free entries
  task automatic case_freed_then_full();
    obs_t a;
    obs_t b;
    reset_unit();
    fill(P, 10'd7, 4, 16'h200);
    fill(Q, 10'd1, 12, 16'h100, 1'b1);
    op(0, P);
    model_remove(P);
    step();
    for (int k = 0; k < 2; k++) begin
      a = make_obs(R, 10'(20 + k), 16'h300);
      b = make_obs(T, 10'(3 + k), 16'h400);
      stage(0, a);
      stage(1, b);
      model_write(a);
      model_write(b);
      step();
    end
    compare_entries("freed, full again");
    expect_counts("freed, full again", 0, 0);
    fill(R, 10'd30, 1, 16'h310);
    compare_entries("one more");
    expect_counts("one more", 1, 0);
    finish_case("freed_then_full");
  endtask

  // the oldest entry is both lane 1's replacement and lane 0's expiry
  task automatic case_replace_lost();
    obs_t a;
    obs_t b;
    reset_unit();
    fill(Q, 10'd1, 1, 16'h100);
    fill(R, 10'd20, 15, 16'h300, 1'b1);
    a = make_obs(T, 10'd3, 16'h400);
    b = make_obs(Q, 10'd1, 16'h100);
    stage(0, a);
    stage(1, b);
    model_write(a);
    model_write(b);
    step();
    compare_entries("replacement lost");
    expect_counts("replacement lost", 2, 0);

    // lane 0 supersedes the entry lane 1 would replace
    reset_unit();
    fill(P, 10'd7, 4, 16'h200);
    a = make_obs(P, 10'd7, 16'h2f0);
    b = make_obs(P, 10'd7, 16'h200);
    stage(0, a);
    stage(1, b);
    model_write(a);
    model_write(b);
    step();
    compare_entries("replacement superseded");
    expect_counts("replacement superseded", 0, 2);
    finish_case("replace_lost");
  endtask

  // stale entries: no instance, count only while an op that sees them waits
  task automatic case_switch();
    reset_unit();
    fill(P, 10'd7, 4, 16'h200);
    look_hash[0+:HW] = P;
    look_queued[0]   = 1'b1;
    step();
    for (int i = 0; i < N; i++)
      if (dut.valid_reg[i] && !dut.awaited_reg[i])
        fail($sformatf("entry %0d not awaited after a push", i));

    // a switch in the cycle of a write of the same instance: that entry is stale as well
    stage(0, make_obs(P, 10'd8, 16'h2f0));
    ctx_switch = 1'b1;
    step();
    if (dut.stale_reg != {N{1'b1}}) fail("switch leaves entries not stale");

    // a new-generation observation of the same hash and stamp is not a fifth of the stale four
    stage(0, make_obs(P, 10'd7, 16'h2f1));
    step();
    expect_counts("new observation beside stale ones", 0, 0);

    // eleven more fill the buffer, the next four expire the stale entries, of which the four
    // seen by the queued op count and the one written in the switch cycle does not
    fill(Q, 10'd1, 10, 16'h100, 1'b1);
    expect_counts("buffer full", 0, 0);
    fill(R, 10'd20, 5, 16'h300, 1'b1);
    expect_counts("stale entries give way", 4, 0);
    fill(R, 10'd20, 1, 16'h305);
    expect_counts("live entry expires", 5, 0);
    finish_case("switch_give_way");

    // two ops wait across a switch, and a second switch frees the stale entries
    two_ops_across_switch();
    for (int i = 0; i < N; i++)
      if (dut.valid_reg[i] && !dut.awaited_reg[i])
        fail($sformatf("entry %0d not awaited after two pushes", i));
    ctx_switch = 1'b1;
    step();
    expect_counts("second switch", 2, 0);
    if (dut.valid_reg != '0) fail("second switch leaves entries");

    // without a waiting op a stale entry goes without a count
    fill(P, 10'd7, 2, 16'h200);
    ctx_switch = 1'b1;
    step();
    ctx_switch = 1'b1;
    step();
    expect_counts("switch without ops", 2, 0);
    finish_case("switch_free");

    // the first op of the old generation frees the stale entries it sees, so
    // nothing is left for the second op or for the next switch
    two_ops_across_switch();
    op(0, P, 1'b1, 1'b0);
    step();
    if (dut.valid_reg != '0) fail("op of the old generation leaves its stale entries");
    ctx_switch = 1'b1;
    step();
    expect_counts("switch after the op", 0, 0);
    finish_case("switch_op_frees");

    // the last waiting op frees its stale entries in the cycle a write needs a place
    reset_unit();
    fill(P, 10'd7, 2, 16'h200);
    look_hash[0+:HW] = P;
    look_queued[0] = 1'b1;
    ctx_switch = 1'b1;
    step();
    fill(Q, 10'd1, 14, 16'h100, 1'b1);
    expect_counts("buffer full", 0, 0);
    stage(0, make_obs(R, 10'd20, 16'h300));
    op(0, P, 1'b1, 1'b0);
    step();
    expect_counts("op in its second stage", 0, 0);
    fill(R, 10'd21, 1, 16'h301);
    expect_counts("op gone", 0, 0);
    if ((dut.valid_reg & dut.stale_reg) != '0) fail("stale entries left");
    finish_case("switch_last_op");
  endtask

  // an op selects the newest observations of its entry's stamp, behind newer
  // ones of later producer instances
  task automatic case_select_stamp();
    obs_t o;
    reset_unit();
    fill(P, 10'd7, 2, 16'h200);
    fill(P, 10'd8, 4, 16'h300, 1'b1);
    op(0, P, 1'b0, 1'b1, 10'd7);
    check_selection("two of stamp 7 behind four newer");
    if ($countones(cand_vec[0+:C]) != 6) fail("op does not see all six entries");
    model_remove(P);
    step();
    compare_entries("after the op");

    // the same-group observation comes first, and a fifth of the stamp is left out
    fill(P, 10'd7, 4, 16'h400);
    fill(P, 10'd8, 1, 16'h500);
    o = make_obs(P, 10'd7, 16'h4ff);
    stage(0, o);
    op(0, P, 1'b0, 1'b1, 10'd7, 1'b1);
    check_selection("same-group observation first");
    model_remove(P);
    step();
    compare_entries("same-group observation freed");

    // a same-group observation of another stamp is not selected
    fill(P, 10'd7, 2, 16'h600);
    o = make_obs(P, 10'd9, 16'h6ff);
    stage(0, o);
    op(0, P, 1'b0, 1'b1, 10'd7, 1'b1);
    check_selection("same-group observation of another stamp");
    model_remove(P);
    step();
    compare_entries("other stamp freed");

    // an op on an entry whose stamp no observation has selects nothing
    fill(R, 10'd4, 3, 16'h700, 1'b1);
    op(0, R, 1'b0, 1'b1, 10'd9);
    check_selection("no observation of the stamp");
    if (sel_valid[0+:S] != '0) fail("selection without an observation of the stamp");
    model_remove(R);
    step();
    expect_counts("select", 0, 0);
    finish_case("select_stamp");
  endtask

  // random groups and ops against the list model, without switches
  task automatic case_random();
    logic [HW-1:0] hashes[8] = '{P, Q, R, T, 16'h0503, 16'h0605, 16'h0707, 16'h0809};
    reset_unit();
    for (int cycle = 0; cycle < 20000; cycle++) begin
      obs_t o[L];
      bit written[L];
      for (int b = 0; b < L; b++) begin
        if ($urandom_range(3) == 0) begin
          logic [HW-1:0] h = hashes[$urandom_range(7)];
          op(h[0], h, 1'b0, 1'b1, 10'($urandom_range(1)), 1'($urandom_range(1)));
        end
      end
      for (int lane = 0; lane < L; lane++) begin
        written[lane] = $urandom_range(4) != 0;
        if (written[lane]) begin
          o[lane] =
              make_obs(hashes[$urandom_range(7)], 10'($urandom_range(1)), 16'($urandom_range(5)));
          stage(lane, o[lane]);
        end
      end
      check_selection($sformatf("cycle %0d", cycle));

      // an op in lane 1 frees the lane 0 observation of its producer before it is written
      for (int b = 0; b < L; b++) begin
        if (op_valid[b]) begin
          model_remove(op_hash[b*HW+:HW]);
          if (op_lane[b] && written[0] && o[0].hash == op_hash[b*HW+:HW]) written[0] = 1'b0;
        end
      end
      for (int lane = 0; lane < L; lane++) begin
        if (written[lane]) model_write(o[lane]);
      end
      step();
      if (cycle % 97 == 0) compare_entries($sformatf("cycle %0d", cycle));
      if (errors > 5) break;
    end
    compare_entries("end");
    expect_counts("random", model_expired, model_superseded);
    if (model_expired == 0 || model_superseded == 0 || model_freed == 0)
      fail("random traffic left a rule unused");
    $display("  random: %0d expired, %0d superseded, %0d freed by ops", model_expired,
             model_superseded, model_freed);
    finish_case("random");
  endtask

  initial begin
    case_two_lanes();
    case_fifth_full();
    case_freed_same_cycle();
    case_freed_then_full();
    case_replace_lost();
    case_switch();
    case_select_stamp();
    case_random();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
