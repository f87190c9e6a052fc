`timescale 1ns / 1ps
`include "mpf_defs.vh"

module tb_stride;

  localparam int REC = `MPF_REC_LANES;
  localparam int W = `MPF_CNT_INC_W;
  localparam int STRIDE_W = `MPF_STRIDE_W;
  localparam int HIST = 16;
  localparam int SETS = `MPF_STRIDE_SETS;
  localparam int WAYS = `MPF_STRIDE_WAYS;
  localparam int ENTRIES = SETS * WAYS;

  typedef struct {
    bit valid;
    int unsigned hash;
    logic [63:0] va;
    logic [`MPF_GEN_W-1:0] gen;
  } rec_t;

  typedef struct {
    rec_t rec[REC];
    bit ra_valid[REC];
    int unsigned ra_hash[REC];
    bit ra_on[REC];
    int d;
    bit rst;
  } cyc_t;

  typedef struct {
    logic [63:0] va;
    bit ok;
    logic [11:0] pf_id;
    logic [`MPF_GEN_W-1:0] gen;
  } cand_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [`MPF_D_W-1:0] ctrl_d = 5'd4;
  logic [REC-1:0] s_rec_valid = '0;
  logic [REC*`MPF_HASH_W-1:0] s_rec_hash = '0;
  logic [REC*`MPF_VA_W-1:0] s_rec_va = '0;
  logic [REC*`MPF_GEN_W-1:0] s_rec_gen = '0;
  logic [REC-1:0] m_verdict_valid;
  logic [REC-1:0] m_verdict_conf;
  logic [REC*STRIDE_W-1:0] m_verdict_stride;
  logic m_cand_valid;
  logic [`MPF_VA_W-1:0] m_cand_va;
  logic m_cand_va_ok;
  logic [`MPF_PF_ID_W-1:0] m_cand_pf_id;
  logic [`MPF_GEN_W-1:0] m_cand_gen;
  logic [REC-1:0] s_ra_valid = '0;
  logic [REC*`MPF_HASH_W-1:0] s_ra_hash = '0;
  logic [REC-1:0] s_ra_on = '0;
  logic [`MPF_NUM_CNT*W-1:0] m_cnt_inc;

  mpf_stride dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_stride_en  (1'b1),
      .ctrl_d          (ctrl_d),
      .ctx_switch      (1'b0),
      .ctx_gen         (`MPF_GEN_W'd0),
      .s_rec_valid     (s_rec_valid),
      .s_rec_hash      (s_rec_hash),
      .s_rec_va        (s_rec_va),
      .s_rec_int       ({REC{1'b1}}),
      .s_rec_gen       (s_rec_gen),
      .m_verdict_valid (m_verdict_valid),
      .m_verdict_conf  (m_verdict_conf),
      .m_verdict_stride(m_verdict_stride),
      .m_cand_valid    (m_cand_valid),
      .m_cand_va       (m_cand_va),
      .m_cand_va_ok    (m_cand_va_ok),
      .m_cand_pf_id    (m_cand_pf_id),
      .m_cand_gen      (m_cand_gen),
      .s_ra_valid      (s_ra_valid),
      .s_ra_hash       (s_ra_hash),
      .s_ra_on         (s_ra_on),
      .m_cnt_inc       (m_cnt_inc)
  );

  always #1 clk = ~clk;

  // deterministic random numbers
  longint unsigned rnd_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 7;
    rnd_state ^= rnd_state << 17;
    return rnd_state[31:0];
  endfunction

  function automatic longint unsigned rnd64();
    longint unsigned high = rnd();
    return (high << 32) | rnd();
  endfunction

  // reference table, written from the rules of the specification
  bit ref_valid[ENTRIES];
  int unsigned ref_tag[ENTRIES];
  longint ref_last[ENTRIES];
  longint ref_stride[ENTRIES];
  int ref_q[ENTRIES];
  bit ref_eligible[ENTRIES];
  int ref_d[ENTRIES];
  bit ref_flag[ENTRIES];
  longint ref_born[ENTRIES];
  longint ref_used[ENTRIES];
  longint use_count;

  localparam longint STRIDE_MIN = -(64'sd1 <<< 23);
  localparam longint STRIDE_MAX = (64'sd1 <<< 23) - 1;

  cand_t exp_cands[$];
  cand_t got_cands[$];

  function automatic void ref_reset();
    for (int e = 0; e < ENTRIES; e++) begin
      ref_valid[e] = 1'b0;
      ref_flag[e]  = 1'b0;
      ref_used[e]  = e % WAYS;
    end
    use_count = WAYS;
  endfunction

  function automatic longint diff48(logic [63:0] va, longint last);
    longint d;
    d = (longint'(va[47:0]) - last) & 64'h0000_ffff_ffff_ffff;
    if (d[47]) d = d - (64'sd1 <<< 48);
    return d;
  endfunction

  function automatic int ref_find(int unsigned hash);
    int set = hash % SETS;
    for (int w = 0; w < WAYS; w++)
    if (ref_valid[set*WAYS+w] && ref_tag[set*WAYS+w] == hash / SETS) return set * WAYS + w;
    return -1;
  endfunction

  function automatic void ref_record(rec_t r, int d, longint when, output bit conf,
                                     output longint stride);
    int set = r.hash % SETS;
    int e = ref_find(r.hash);
    conf   = 1'b0;
    stride = 0;
    if (e < 0) begin
      // least recently used; invalid ways are never used, so they come first
      e = set * WAYS;
      for (int w = 1; w < WAYS; w++) if (ref_used[set*WAYS+w] < ref_used[e]) e = set * WAYS + w;
      ref_valid[e] = 1'b1;
      ref_tag[e] = r.hash / SETS;
      ref_last[e] = longint'(r.va[47:0]);
      ref_stride[e] = 0;
      ref_q[e] = 0;
      ref_eligible[e] = 1'b0;
      ref_d[e] = d;
      ref_flag[e] = 1'b0;
      ref_born[e] = when;
    end else begin
      longint s = diff48(r.va, ref_last[e]);
      bit in_range = (s >= STRIDE_MIN) && (s <= STRIDE_MAX);
      bit match = in_range && (s == ref_stride[e]);
      bit eligible;
      conf = (ref_q[e] >= 2) && match && (ref_stride[e] != 0);
      stride = ref_stride[e];
      eligible = conf && !ref_flag[e];
      if (eligible) begin
        logic signed [127:0] base = $signed({{64{r.va[63]}}, r.va});
        logic signed [127:0] stride_wide = 128'(ref_stride[e]);
        logic signed [127:0] line_step = 128'(64 * d);
        logic signed [127:0] target;
        logic signed [127:0] previous;
        bit repeated;
        // a stride shorter than a line counts its distance in lines
        if (ref_stride[e] > -64 && ref_stride[e] < 64)
          target = (ref_stride[e] < 0) ? base - line_step : base + line_step;
        else target = base + 128'(d) * stride_wide;
        previous = target - stride_wide;
        repeated = ref_eligible[e] && ref_d[e] == d && target[63:6] == previous[63:6];
        if (!repeated) begin
          cand_t c;
          c.va = target[63:0];
          c.ok = (target[127:63] == '0) || (target[127:63] == '1);
          c.pf_id = {1'b0, 3'b000, 6'(set), 2'(e % WAYS)};
          c.gen = r.gen;
          exp_cands.push_back(c);
        end
      end
      if (match) begin
        if (ref_q[e] < 3) ref_q[e]++;
      end else begin
        if (ref_q[e] != 3)
          ref_stride[e] = (s < STRIDE_MIN) ? STRIDE_MIN : (s > STRIDE_MAX) ? STRIDE_MAX : s;
        if (ref_q[e] > 0) ref_q[e]--;
      end
      ref_last[e] = longint'(r.va[47:0]);
      ref_eligible[e] = eligible;
      ref_d[e] = d;
    end
    ref_used[e] = use_count++;
  endfunction

  // a notice of cycle n finds entries allocated by records of cycle n - 2 or older
  function automatic void ref_notice(int unsigned hash, bit on, longint when);
    int e = ref_find(hash);
    if (e >= 0 && ref_born[e] <= when - 2) ref_flag[e] = on;
  endfunction

  // stimulus
  cyc_t stim[$];
  cyc_t hist[HIST];
  longint cycle = 0;
  int cur_d = 4;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int cand_drops = 0;
  int records = 0;
  int confident = 0;

  function automatic void fail(string msg);
    if (errors < 10) $display("  error at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic rec_t no_rec();
    rec_t r;
    r.valid = 1'b0;
    r.hash = 0;
    r.va = '0;
    r.gen = '0;
    return r;
  endfunction

  function automatic cyc_t idle();
    cyc_t c;
    for (int i = 0; i < REC; i++) begin
      c.rec[i] = no_rec();
      c.ra_valid[i] = 1'b0;
      c.ra_hash[i] = 0;
      c.ra_on[i] = 1'b0;
    end
    c.d   = cur_d;
    c.rst = 1'b0;
    return c;
  endfunction

  function automatic rec_t mk(int unsigned hash, logic [63:0] va,
                              logic [`MPF_GEN_W-1:0] gen = `MPF_GEN_W'd1);
    rec_t r;
    r.valid = 1'b1;
    r.hash = hash & 16'hffff;
    r.va = va;
    r.gen = gen;
    return r;
  endfunction

  function automatic void push2(rec_t a, rec_t b);
    cyc_t c = idle();
    c.rec[0] = a;
    c.rec[1] = b;
    stim.push_back(c);
  endfunction

  // driver
  always @(posedge clk) begin
    cyc_t c;
    #0.1;
    cycle++;
    c = (stim.size() > 0) ? stim.pop_front() : idle();
    rst_n = !c.rst;
    ctrl_d = 5'(c.d);
    for (int i = 0; i < REC; i++) begin
      s_rec_valid[i] = c.rec[i].valid;
      s_rec_hash[i*`MPF_HASH_W+:`MPF_HASH_W] = c.rec[i].hash[15:0];
      s_rec_va[i*`MPF_VA_W+:`MPF_VA_W] = c.rec[i].va;
      s_rec_gen[i*`MPF_GEN_W+:`MPF_GEN_W] = c.rec[i].gen;
      s_ra_valid[i] = c.ra_valid[i];
      s_ra_hash[i*`MPF_HASH_W+:`MPF_HASH_W] = c.ra_hash[i][15:0];
      s_ra_on[i] = c.ra_on[i];
    end
    hist[cycle%HIST] = c;
  end

  function automatic bit reset_in(longint first, longint last);
    for (longint y = first; y <= last; y++) if (y > 0 && hist[y%HIST].rst) return 1'b1;
    return 1'b0;
  endfunction

  // monitor: verdicts of the records of two cycles ago, then the notices of
  // three cycles ago, then a reset of this cycle
  always @(negedge clk) begin
    cyc_t   c;
    cyc_t   n;
    longint when;
    if (cycle > 3) begin
      when = cycle - 2;
      c = hist[when%HIST];
      n = hist[(when-1)%HIST];

      for (int k = 0; k < `MPF_NUM_CNT; k++) begin
        if (k != `MPF_CNT_DROP_QUEUE_STRIDE && m_cnt_inc[k*W+:W] != 0)
          fail($sformatf("count on counter %0d", k));
      end
      cand_drops += m_cnt_inc[`MPF_CNT_DROP_QUEUE_STRIDE*W+:W];

      if (reset_in(when, when + 1)) begin
        if (m_verdict_valid != 0) fail("verdict valid across a reset");
      end else begin
        for (int i = 0; i < REC; i++) begin
          if (m_verdict_valid[i] !== c.rec[i].valid) fail($sformatf("verdict valid lane %0d", i));
          if (c.rec[i].valid) check_verdict(c.rec[i], i, hist[(when+1)%HIST].d, when);
        end
      end

      if (!reset_in(when - 1, when + 1)) begin
        for (int i = 0; i < REC; i++)
        if (n.ra_valid[i]) ref_notice(n.ra_hash[i], n.ra_on[i], when - 1);
      end

      if (m_cand_valid) begin
        cand_t g;
        if (reset_in(cycle - 1, cycle - 1)) fail("candidate in the first cycle after reset");
        g.va = m_cand_va;
        g.ok = m_cand_va_ok;
        g.pf_id = m_cand_pf_id;
        g.gen = m_cand_gen;
        got_cands.push_back(g);
      end

      if (hist[cycle%HIST].rst) begin
        // candidates in flight are lost; what came out must still be expected
        check_cands(1'b0);
        ref_reset();
      end
    end
  end

  task automatic check_verdict(rec_t r, int lane, int d, longint when);
    bit rconf;
    longint rstride;
    bit conf;
    longint stride;
    conf   = m_verdict_conf[lane];
    stride = longint'($signed(m_verdict_stride[lane*STRIDE_W+:STRIDE_W]));
    ref_record(r, d, when, rconf, rstride);
    records++;
    if (conf) confident++;
    if (conf !== rconf || stride != rstride) begin
      fail($sformatf(
           "lane %0d hash %h va %h: verdict %0d stride %0d, reference %0d stride %0d",
           lane,
           r.hash,
           r.va,
           conf,
           stride,
           rconf,
           rstride
           ));
    end
  endtask

  // issued candidates in order, each expected one issued or counted as dropped
  function automatic void check_cands(bit exact);
    int i = 0;
    foreach (got_cands[g]) begin
      while (i < exp_cands.size() && exp_cands[i] != got_cands[g]) i++;
      if (i == exp_cands.size()) begin
        fail($sformatf(
             "candidate %h pf_id %h not expected in this order", got_cands[g].va, got_cands[g].pf_id
             ));
        break;
      end
      i++;
    end
    if (exact && exp_cands.size() != got_cands.size() + cand_drops)
      fail($sformatf(
           "%0d candidates expected, %0d issued and %0d dropped",
           exp_cands.size(),
           got_cands.size(),
           cand_drops
           ));
    exp_cands.delete();
    got_cands.delete();
    cand_drops = 0;
  endfunction

  task automatic drain();
    while (stim.size() > 0) @(posedge clk);
    repeat (12) @(posedge clk);
  endtask

  task automatic do_reset();
    cyc_t c = idle();
    c.rst = 1'b1;
    repeat (3) stim.push_back(c);
    drain();
  endtask

  int t_cands;

  // targets counted by hand for the directed line cases, held against the
  // reference before the design is held against it
  bit hand_check = 1'b0;
  logic [63:0] hand_cands[$];

  function automatic void check_hand();
    if (exp_cands.size() != hand_cands.size())
      fail($sformatf(
           "reference expects %0d candidates, %0d counted by hand",
           exp_cands.size(),
           hand_cands.size()
           ));
    foreach (hand_cands[i]) begin
      if (i < exp_cands.size() && exp_cands[i].va != hand_cands[i])
        fail($sformatf("candidate %0d: reference %h, by hand %h", i, exp_cands[i].va, hand_cands[i]
             ));
    end
    hand_cands.delete();
    hand_check = 1'b0;
  endfunction

  task automatic begin_test();
    drain();
    errors = 0;
    records = 0;
    confident = 0;
    check_cands(1'b0);
  endtask

  task automatic end_test(string name, int min_confident, bit exact_cands = 1'b1,
                          int max_confident = -1);
    int issued;
    int dropped;
    drain();
    issued  = got_cands.size();
    dropped = cand_drops;
    if (hand_check) check_hand();
    check_cands(exact_cands);
    if (confident < min_confident)
      fail($sformatf("%0d confident verdicts, at least %0d expected", confident, min_confident));
    if (max_confident >= 0 && confident > max_confident)
      fail($sformatf("%0d confident verdicts, at most %0d expected", confident, max_confident));
    if (errors == 0) begin
      passed++;
      $display("pass %s: %0d records, %0d confident, %0d candidates, %0d queue drops", name,
               records, confident, issued, dropped);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, errors);
    end
  endtask

  // pc streams
  typedef struct {
    int unsigned hash;
    logic [63:0] va;
    longint stride;
  } pc_t;

  pc_t pcs[$];

  function automatic int unsigned hash_of(int unsigned tag, int unsigned set);
    return ((tag % 1024) << 6) | (set % SETS);
  endfunction

  function automatic longint pick_stride(int i);
    longint table_[8] = '{8, 64, -16, 200, 4096, -72, 24, 1 << 20};
    return table_[i%8];
  endfunction

  function automatic void add_pc(int unsigned hash, longint stride);
    pc_t p;
    p.hash = hash;
    p.va = 64'h0000_1000_0000_0000 + (longint'(rnd()) << 12);
    p.stride = stride;
    pcs.push_back(p);
  endfunction

  function automatic rec_t pc_next(int i);
    rec_t r = mk(pcs[i].hash, pcs[i].va);
    pcs[i].va = pcs[i].va + pcs[i].stride;
    return r;
  endfunction

  // every pc once per round, two records per cycle, in list order
  task automatic rounds(int count);
    rec_t pending[$];
    for (int k = 0; k < count; k++)
      for (int i = 0; i < pcs.size(); i++) pending.push_back(pc_next(i));
    while (pending.size() > 1) begin
      rec_t a = pending.pop_front();
      rec_t b = pending.pop_front();
      push2(a, b);
    end
    if (pending.size() == 1) push2(pending.pop_front(), no_rec());
  endtask

  task automatic test_64_one_per_set();
    begin_test();
    pcs.delete();
    for (int s = 0; s < SETS; s++) add_pc(hash_of(rnd(), s), pick_stride(s));
    rounds(12);
    end_test("64 PCs one per set, two records per cycle", 64 * 8);
  endtask

  task automatic test_64_random();
    bit used[int unsigned];
    begin_test();
    pcs.delete();
    while (pcs.size() < 64) begin
      int unsigned h = rnd() & 16'hffff;
      if (!used.exists(h)) begin
        used[h] = 1'b1;
        add_pc(h, pick_stride(pcs.size()));
      end
    end
    rounds(12);
    end_test("64 PCs with random hashes", 1);
  endtask

  task automatic test_256(bit by_set);
    begin_test();
    pcs.delete();
    for (int i = 0; i < ENTRIES; i++) begin
      if (by_set) add_pc(hash_of(i % WAYS + 7 * (i / WAYS), i / WAYS), pick_stride(i));
      else add_pc(hash_of(i / SETS + 11, i % SETS), pick_stride(i));
    end
    rounds(10);
    end_test(by_set ? "256 PCs, pairs in one set" : "256 PCs, pairs in two sets", ENTRIES * 6);
  endtask

  task automatic test_same_set_pairs();
    begin_test();
    pcs.delete();
    add_pc(hash_of(3, 9), 8);
    add_pc(hash_of(5, 9), -40);
    rounds(200);
    pcs.delete();
    add_pc(hash_of(21, 9), 8);
    add_pc(hash_of(22, 9), 16);
    add_pc(hash_of(23, 9), 24);
    add_pc(hash_of(24, 9), 32);
    rounds(100);
    end_test("pairs in one set", 400 - 8 + 400 - 16);

    // five pcs in rotation over four ways always miss
    begin_test();
    pcs.delete();
    for (int i = 0; i < 5; i++) add_pc(hash_of(40 + i, 17), 8);
    rounds(60);
    end_test("five PCs over four ways", 0, 1'b1, 0);
  endtask

  task automatic test_same_entry();
    pc_t p;
    longint diffs[$];
    begin_test();
    pcs.delete();
    add_pc(hash_of(77, 33), 8);
    for (int k = 0; k < 300; k++) push2(pc_next(0), pc_next(0));
    end_test("one PC on both lanes", 600 - 4);

    // irregular differences on both lanes
    begin_test();
    p.hash = hash_of(78, 34);
    p.va   = 64'h0000_2000_0000_0000;
    for (int k = 0; k < 2000; k++) begin
      rec_t a;
      rec_t b;
      int pick = rnd() % 16;
      longint step = (pick < 11) ? 64 : (pick < 13) ? 128 : (pick < 14) ? 0 :
          (pick < 15) ? -64 : longint'(rnd());
      a = mk(p.hash, p.va);
      p.va += step;
      pick = rnd() % 16;
      step = (pick < 11) ? 64 : (pick < 13) ? 128 : (pick < 14) ? 0 : (pick < 15) ? -64 :
          longint'(rnd64());
      b = mk(p.hash, p.va);
      p.va += step;
      if (rnd() % 8 == 0) push2(a, no_rec());
      else push2(a, b);
    end
    end_test("one PC on both lanes, irregular differences", 200);
  endtask

  // the same pc at one and two cycles distance, with other pcs of its set
  // allocating and evicting in between
  task automatic test_forwarding();
    begin_test();
    pcs.delete();
    for (int i = 0; i < 6; i++) add_pc(hash_of(90 + i, 40), 8 * (i + 1));
    for (int k = 0; k < 3000; k++) begin
      rec_t a = (rnd() % 4 != 0) ? pc_next(rnd() % 6) : no_rec();
      rec_t b = (rnd() % 4 != 0) ? pc_next(rnd() % 6) : no_rec();
      push2(a, b);
    end
    end_test("six PCs of one set at random distances", 100);

    begin_test();
    pcs.delete();
    for (int i = 0; i < 4; i++) add_pc(hash_of(100 + i, 41), 8);
    for (int k = 0; k < 400; k++) begin
      case (k % 4)
        0: push2(pc_next(0), pc_next(1));
        1: push2(pc_next(2), pc_next(0));
        2: push2(pc_next(3), pc_next(1));
        default: push2(pc_next(0), pc_next(2));
      endcase
    end
    end_test("one set, entries met after one and two cycles", 700);
  endtask

  task automatic diff_stream(int unsigned hash, logic [63:0] start, longint diffs[$],
                             int per_cycle);
    logic [63:0] va = start;
    rec_t pending[$];
    pending.push_back(mk(hash, va));
    foreach (diffs[i]) begin
      va += diffs[i];
      pending.push_back(mk(hash, va));
    end
    while (pending.size() > 0) begin
      rec_t a = pending.pop_front();
      rec_t b = (per_cycle == 2 && pending.size() > 0) ? pending.pop_front() : no_rec();
      push2(a, b);
    end
  endtask

  task automatic test_hysteresis_range();
    longint big = 64'sd1 <<< 23;
    longint diffs[$];
    begin_test();
    diffs = '{8, 8, 8, 8, 100, 8, 8, 100, 100, 8, 100, 100, 100, 8, 8, 8, 0, 0, 0, 8, 8};
    diff_stream(hash_of(200, 50), 64'h0000_3000_0000_0000, diffs, 1);
    diff_stream(hash_of(201, 51), 64'h0000_3000_0000_0000, diffs, 2);
    diffs = '{
        big - 1,
        big - 1,
        big - 1,
        big - 1,
        big,
        big,
        big,
        big - 1,
        big - 1,
        -big,
        -big,
        -big,
        -big,
        -big - 1,
        -big - 1,
        -big,
        -big,
        64'sd1 <<< 40,
        -big,
        64'sd1 <<< 47,
        64'sd1 <<< 47,
        5,
        5,
        5,
        5
    };
    diff_stream(hash_of(202, 52), 64'h0000_7fff_ff00_0000, diffs, 1);
    diff_stream(hash_of(203, 53), 64'h0000_7fff_ff00_0000, diffs, 2);
    // 48-bit wrap with upper bits that differ from bit 47
    diffs = '{64'h10, 64'h10, 64'h10, 64'h10, 64'h10, 64'h10};
    diff_stream(hash_of(204, 54), 64'hffff_ffff_ffff_ffc0, diffs, 1);
    diff_stream(hash_of(205, 55), 64'h1234_ffff_ffff_ffe0, diffs, 2);
    for (int k = 0; k < 3; k++) begin
      diffs.delete();
      for (int i = 0; i < 400; i++) begin
        int pick = rnd() % 8;
        diffs.push_back((pick < 5) ? 24 : (pick < 6) ? -24 : (pick < 7) ? 0 : longint'(rnd()));
      end
      diff_stream(hash_of(210 + k, 56 + k), 64'h0000_4000_0000_0000, diffs, 1 + k % 2);
    end
    end_test("hysteresis and differences outside 24 bits", 20);
  endtask

  task automatic test_candidates();
    cyc_t c;
    begin_test();
    pcs.delete();
    add_pc(hash_of(300, 60), 8);
    add_pc(hash_of(301, 61), -8);
    add_pc(hash_of(302, 62), 24);
    rounds(200);
    // distance changes on the way
    cur_d = 9;
    rounds(50);
    cur_d = 16;
    rounds(50);
    cur_d = 1;
    rounds(50);
    cur_d = 4;
    end_test("new line rule, small strides", 1000);

    // two new lines per cycle overflow the output queue
    begin_test();
    pcs.delete();
    add_pc(hash_of(310, 1), 200);
    add_pc(hash_of(311, 2), -4096);
    cur_d = 16;
    rounds(300);
    cur_d = 4;
    end_test("two candidates per cycle", 500);

    // targets that do not fit 64-bit signed, and the generation
    begin_test();
    pcs.delete();
    for (int k = 0; k < 40; k++) begin
      push2(mk(hash_of(320, 3), 64'h7fff_ffff_ffff_f000 + 64'(k * 1024), 4'(k)), mk(
            hash_of(321, 4), 64'h8000_0000_0000_4000 - 64'(k * 1024), 4'(k + 3)));
    end
    cur_d = 16;
    for (int k = 40; k < 60; k++) begin
      push2(mk(hash_of(320, 3), 64'h7fff_ffff_ffff_f000 + 64'(k * 1024), 4'(k)), mk(
            hash_of(321, 4), 64'h8000_0000_0000_4000 - 64'(k * 1024), 4'(k + 3)));
    end
    cur_d = 4;
    c = idle();
    stim.push_back(c);
    end_test("full-width targets and generations", 50);
  endtask

  // One PC at one record per cycle through phases of constant stride, each
  // at least five records long, so Q is 3 when the stride changes. Both a
  // new entry and a changed stride are confident from the fourth difference
  // of their phase. An eligible record that follows an eligible one sends
  // its target only when the stride is 64 or more either way or the record
  // enters a new line.
  task automatic line_case(string name, int unsigned hash, logic [63:0] start, longint strides[$],
                           int lengths[$], int d);
    logic [63:0] va = start;
    bit was_eligible = 1'b0;
    int confident_min = 0;
    begin_test();
    cur_d = d;
    hand_check = 1'b1;
    push2(mk(hash, va), no_rec());
    foreach (strides[p]) begin
      longint st = strides[p];
      bit short_stride = (st > -64) && (st < 64);
      for (int j = 0; j < lengths[p]; j++) begin
        bit eligible = (j >= 3);
        logic [63:0] prev = va;
        va += st;
        push2(mk(hash, va), no_rec());
        if (eligible) begin
          confident_min++;
          if (!was_eligible || !short_stride || va[63:6] != prev[63:6])
            hand_cands.push_back(
                short_stride ? ((st < 0) ? va - 64'(64 * d) : va + 64'(64 * d)) :
                                     va + 64'(longint'(d) * st));
        end
        was_eligible = eligible;
      end
    end
    end_test(name, confident_min, 1'b1, confident_min);
    cur_d = 4;
  endtask

  task automatic test_line_distance();
    line_case("short stride +8, D 4", hash_of(800, 20), 64'h0000_5000_0000_0000, '{8}, '{60}, 4);
    line_case("short stride -8, D 4", hash_of(801, 21), 64'h0000_5000_0000_1000, '{-8}, '{60}, 4);
    line_case("short stride +24, D 2", hash_of(802, 22), 64'h0000_5000_0000_2010, '{24}, '{60}, 2);
    line_case("short stride -40, D 16", hash_of(803, 23), 64'h0000_5000_0000_3008, '{-40}, '{60},
              16);
    line_case("line stride +64, D 4", hash_of(804, 24), 64'h0000_5000_0000_4000, '{64}, '{40}, 4);
    line_case("line stride -64, D 3", hash_of(805, 25), 64'h0000_5000_0000_5000, '{-64}, '{40}, 3);
    line_case("stride +8 then +200, D 4", hash_of(806, 26), 64'h0000_5000_0000_6000, '{8, 200},
              '{40, 30}, 4);
    line_case("stride -24 then -4096, D 5", hash_of(807, 27), 64'h0000_5000_0001_0000,
              '{-24, -4096}, '{40, 30}, 5);
    line_case("stride +200 then +8, D 4", hash_of(808, 28), 64'h0000_5000_0000_7000, '{200, 8},
              '{40, 40}, 4);
    line_case("stride +63 then +65, D 16", hash_of(809, 29), 64'h0000_5000_0000_8000, '{63, 65},
              '{40, 40}, 16);
  endtask

  task automatic test_run_ahead();
    begin_test();
    pcs.delete();
    for (int i = 0; i < 12; i++) add_pc(hash_of(400 + i, i % 3), 64 + 64 * i);
    for (int k = 0; k < 3000; k++) begin
      cyc_t c = idle();
      for (int l = 0; l < REC; l++) begin
        if (rnd() % 4 != 0) c.rec[l] = pc_next(rnd() % 12);
        if (rnd() % 3 == 0) begin
          c.ra_valid[l] = 1'b1;
          c.ra_hash[l] = (rnd() % 8 == 0) ? hash_of(500, rnd() % 3) : pcs[rnd()%12].hash;
          c.ra_on[l] = rnd() % 2;
        end
      end
      stim.push_back(c);
    end
    end_test("run-ahead notices", 500);

    // a notice that meets its entry's allocation
    begin_test();
    pcs.delete();
    for (int i = 0; i < 6; i++) add_pc(hash_of(600 + i, 5), 128);
    for (int k = 0; k < 2000; k++) begin
      cyc_t c = idle();
      int   i = rnd() % 6;
      c.rec[0] = pc_next(i);
      c.rec[1] = pc_next((i + 1 + rnd() % 2) % 6);
      c.ra_valid[0] = 1'b1;
      c.ra_hash[0] = pcs[rnd()%6].hash;
      c.ra_on[0] = rnd() % 4 != 0;
      c.ra_valid[1] = rnd() % 2;
      c.ra_hash[1] = c.ra_hash[0];
      c.ra_on[1] = !c.ra_on[0];
      stim.push_back(c);
    end
    end_test("notices on entries being replaced", 0);
  endtask

  task automatic test_reset();
    cyc_t c;
    begin_test();
    pcs.delete();
    for (int i = 0; i < 8; i++) add_pc(hash_of(700 + i, 8 + i % 2), 32);
    rounds(40);
    c = idle();
    c.rst = 1'b1;
    stim.push_back(c);
    stim.push_back(c);
    rounds(40);
    c.rst = 1'b1;
    stim.push_back(c);
    rounds(40);
    end_test("reset in mid-traffic", 100, 1'b0);
  endtask

  task automatic test_random(int phase);
    int npc = 16 + rnd() % 48;
    int nsets = 4 + rnd() % 12;
    int rate = 2 + rnd() % 3;
    begin_test();
    pcs.delete();
    for (int i = 0; i < npc; i++) begin
      int kind = rnd() % 8;
      longint stride = (kind < 4) ? pick_stride(
          rnd()
      ) : (kind < 5) ? 0 : (kind < 6) ? longint'(rnd() % 1024) - 512 : longint'(rnd64());
      add_pc(hash_of(rnd(), rnd() % nsets), stride);
    end
    for (int k = 0; k < 4000; k++) begin
      cyc_t c = idle();
      if (k % 500 == 499) begin
        cur_d = 1 + rnd() % 16;
        c.d   = cur_d;
      end
      for (int l = 0; l < REC; l++) begin
        if (rnd() % 4 < rate) begin
          int i = rnd() % npc;
          c.rec[l] = pc_next(i);
          c.rec[l].gen = `MPF_GEN_W'(rnd());
          if (rnd() % 32 == 0) pcs[i].va += rnd() % 4096;
        end
        if (rnd() % 8 == 0) begin
          c.ra_valid[l] = 1'b1;
          c.ra_hash[l] = pcs[rnd()%npc].hash;
          c.ra_on[l] = rnd() % 2;
        end
      end
      stim.push_back(c);
    end
    cur_d = 4;
    end_test($sformatf("random streams, phase %0d (%0d PCs over %0d sets)", phase, npc, nsets), 1);
  endtask

  initial begin
    ref_reset();
    do_reset();
    test_64_one_per_set();
    test_64_random();
    test_256(1'b0);
    test_256(1'b1);
    test_same_set_pairs();
    test_same_entry();
    test_forwarding();
    test_hysteresis_range();
    test_candidates();
    test_line_distance();
    test_run_ahead();
    test_reset();
    for (int p = 0; p < 6; p++) test_random(p);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
