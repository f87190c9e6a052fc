`timescale 1ns / 1ps
`include "mpf_defs.vh"

module tb_stride #(
    parameter int MSHRS = 8
);

  localparam int REC = `MPF_REC_LANES;
  localparam int W = `MPF_CNT_INC_W;
  localparam int STRIDE_W = `MPF_STRIDE_W;
  localparam int HIST = 8;

  // how a verdict is judged against the reference
  localparam int MODE_NONE = 0;
  localparam int MODE_EXACT = 1;
  localparam int MODE_IMPLY = 2;
  localparam int MODE_NOCONF = 3;

  typedef struct {
    bit valid;
    int unsigned hash;
    logic [63:0] va;
    logic [3:0] gen;
    int mode;
    bit has_truth;
    longint truth;
    bit drop;
  } rec_t;

  typedef struct {
    rec_t rec[REC];
    bit ra_valid[REC];
    int unsigned ra_hash[REC];
    bit ra_on[REC];
  } cyc_t;

  typedef struct {
    logic [63:0] va;
    bit ok;
    logic [9:0] id_high;
    logic [3:0] gen;
  } cand_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [`MPF_D_W-1:0] ctrl_d = 5'd4;
  logic [REC-1:0] s_rec_valid;
  logic [REC*`MPF_HASH_W-1:0] s_rec_hash;
  logic [REC*`MPF_VA_W-1:0] s_rec_va;
  logic [REC*`MPF_GEN_W-1:0] s_rec_gen;
  logic [REC-1:0] m_verdict_valid;
  logic [REC-1:0] m_verdict_conf;
  logic [REC*STRIDE_W-1:0] m_verdict_stride;
  logic m_cand_valid;
  logic [`MPF_VA_W-1:0] m_cand_va;
  logic m_cand_va_ok;
  logic [`MPF_PF_ID_W-1:0] m_cand_pf_id;
  logic [`MPF_GEN_W-1:0] m_cand_gen;
  logic [REC-1:0] s_ra_valid;
  logic [REC*`MPF_HASH_W-1:0] s_ra_hash;
  logic [REC-1:0] s_ra_on;
  logic [`MPF_NUM_CNT*W-1:0] m_cnt_inc;

  mpf_stride #(
      .MSHRS(MSHRS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_stride_en  (1'b1),
      .ctrl_d          (ctrl_d),
      .ctx_switch      (1'b0),
      .ctx_gen         (4'd0),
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

  // reference stride table: unlimited, one entry per hash, written from the update rule
  bit ref_present[int unsigned];
  longint ref_last[int unsigned];
  longint ref_stride[int unsigned];
  int ref_q[int unsigned];
  bit ref_ra[int unsigned];
  bit ref_line_known[int unsigned];
  logic [57:0] ref_line[int unsigned];
  bit ref_unsynced[int unsigned];

  localparam longint STRIDE_MIN = -(64'sd1 <<< 23);
  localparam longint STRIDE_MAX = (64'sd1 <<< 23) - 1;

  function automatic longint diff48(logic [63:0] va, longint last);
    longint d;
    d = (longint'(va[47:0]) - last) & 64'h0000_ffff_ffff_ffff;
    if (d[47]) d = d - (64'sd1 <<< 48);
    return d;
  endfunction

  function automatic void ref_reset();
    ref_present.delete();
    ref_last.delete();
    ref_stride.delete();
    ref_q.delete();
    ref_ra.delete();
    ref_line_known.delete();
    ref_line.delete();
    ref_unsynced.delete();
    set_hashes.delete();
  endfunction

  function automatic void ref_apply(int unsigned hash, logic [63:0] va, output bit conf,
                                    output longint stride);
    longint d;
    bit in_range;
    bit match;
    conf = 1'b0;
    stride = 0;
    set_hashes[hash&63][hash] = 1'b1;
    if (!ref_present.exists(hash)) begin
      ref_present[hash] = 1'b1;
      ref_last[hash] = longint'(va[47:0]);
      ref_stride[hash] = 0;
      ref_q[hash] = 0;
      return;
    end
    d = diff48(va, ref_last[hash]);
    in_range = (d >= STRIDE_MIN) && (d <= STRIDE_MAX);
    match = in_range && (d == ref_stride[hash]);
    stride = ref_stride[hash];
    conf = (ref_q[hash] >= 2) && match && (ref_stride[hash] != 0);
    if (match) begin
      if (ref_q[hash] < 3) ref_q[hash]++;
    end else begin
      if (ref_q[hash] != 3)
        ref_stride[hash] = (d < STRIDE_MIN) ? STRIDE_MIN : (d > STRIDE_MAX) ? STRIDE_MAX : d;
      if (ref_q[hash] > 0) ref_q[hash]--;
    end
    ref_last[hash] = longint'(va[47:0]);
  endfunction

  // scenario bookkeeping
  cyc_t stim[$];
  cyc_t hist[HIST];
  int unsigned cycle = 0;
  bit rst_seen = 1'b0;
  bit ref_cleared = 1'b0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int record_drops = 0;
  int cand_drops = 0;
  int verdicts = 0;
  int confident = 0;
  bit strict_cands = 1'b1;
  cand_t exp_cands[$];
  cand_t all_cands[$];
  cand_t got_cands[$];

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
    r.mode = MODE_NONE;
    r.has_truth = 1'b0;
    r.truth = 0;
    r.drop = 1'b0;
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
    return c;
  endfunction

  function automatic rec_t mk(int unsigned hash, logic [63:0] va, int mode, bit has_truth = 1'b0,
                              longint truth = 0, logic [3:0] gen = 4'd1);
    rec_t r;
    r.valid = 1'b1;
    r.hash = hash;
    r.va = va;
    r.gen = gen;
    r.mode = mode;
    r.has_truth = has_truth;
    r.truth = truth;
    r.drop = 1'b0;
    return r;
  endfunction

  // driver
  always @(posedge clk) begin
    cyc_t c;
    rst_seen <= rst_n;
    #0.1;
    cycle++;
    c = idle();
    if (rst_n && stim.size() > 0) c = stim.pop_front();
    for (int i = 0; i < REC; i++) begin
      s_rec_valid[i] = c.rec[i].valid;
      s_rec_hash[i*`MPF_HASH_W+:`MPF_HASH_W] = c.rec[i].hash[15:0];
      s_rec_va[i*`MPF_VA_W+:`MPF_VA_W] = c.rec[i].va;
      s_rec_gen[i*`MPF_GEN_W+:`MPF_GEN_W] = c.rec[i].gen;
      s_ra_valid[i] = c.ra_valid[i];
      s_ra_hash[i*`MPF_HASH_W+:`MPF_HASH_W] = c.ra_hash[i][15:0];
      s_ra_on[i] = c.ra_on[i];
      if (c.ra_valid[i]) ref_ra[c.ra_hash[i]] = c.ra_on[i];
    end
    hist[cycle%HIST] = c;
  end

  // entry state against the reference when an entry is installed or evicted
  bit inst_seen = 1'b0;
  logic [3:0] inst_seen_slot;
  int state_checks = 0;
  bit set_hashes[int unsigned][int unsigned];

  always @(posedge clk) begin
    inst_seen <= dut.inst_valid && rst_n;
    inst_seen_slot <= dut.inst_slot;
  end

  function automatic void check_state(logic [3:0] slot, string what);
    int unsigned hash;
    longint stride;
    hash = dut.slot_hash_reg[slot];
    // entries of a set with more than four pcs may leave the table
    if (ref_unsynced.exists(hash) || set_hashes[hash&63].size() > 4) return;
    if (!ref_present.exists(hash)) begin
      fail($sformatf("%s: hash %h unknown to the reference", what, hash));
      return;
    end
    stride = longint'($signed(dut.slot_stride_reg[slot]));
    state_checks++;
    if (stride != ref_stride[hash] || int'(dut.slot_q_reg[slot]) != ref_q[hash] ||
        longint'(dut.slot_last_reg[slot]) != ref_last[hash]) begin
      fail($sformatf(
           "%s: hash %h stride %0d q %0d, reference stride %0d q %0d",
           what,
           hash,
           stride,
           dut.slot_q_reg[slot],
           ref_stride[hash],
           ref_q[hash]
           ));
    end
  endfunction

  // monitor: verdicts of the records of two cycles ago
  always @(negedge clk) begin
    cyc_t c;
    int   drops;
    int   nvalid;
    int   named;
    c = hist[(cycle+HIST-2)%HIST];
    hist[(cycle+HIST-2)%HIST] = idle();

    for (int n = 0; n < `MPF_NUM_CNT; n++) begin
      if (n != `MPF_CNT_DROP_STRIDE_QUEUE && n != `MPF_CNT_DROP_QUEUE_STRIDE &&
          m_cnt_inc[n*W+:W] != 0) begin
        fail($sformatf("unexpected count on counter %0d", n));
      end
    end

    if (!rst_seen) begin
      if (m_verdict_valid != 0 || m_cand_valid) fail("output valid after a reset cycle");
      if (!ref_cleared) begin
        ref_reset();
        ref_cleared = 1'b1;
        exp_cands.delete();
        all_cands.delete();
        got_cands.delete();
      end
    end else begin
      ref_cleared = 1'b0;
      drops = m_cnt_inc[`MPF_CNT_DROP_STRIDE_QUEUE*W+:W];
      cand_drops += m_cnt_inc[`MPF_CNT_DROP_QUEUE_STRIDE*W+:W];
      record_drops += drops;
      nvalid = 0;
      named  = 0;
      for (int i = 0; i < REC; i++) begin
        nvalid += c.rec[i].valid;
        named += c.rec[i].valid && c.rec[i].drop;
      end
      if (drops > nvalid) fail("more drops than records");
      if (named != 0 && drops != named)
        fail($sformatf("%0d records dropped, expected %0d", drops, named));
      for (int i = 0; i < REC; i++) begin
        if (m_verdict_valid[i] !== c.rec[i].valid) fail($sformatf("verdict valid lane %0d", i));
      end
      // an ambiguous single drop of two different entries takes both out of the check
      if (drops == 1 && nvalid == 2 && named == 0) begin
        ref_unsynced[c.rec[0].hash] = 1'b1;
        ref_unsynced[c.rec[1].hash] = 1'b1;
      end
      for (int i = 0; i < REC; i++) begin
        if (c.rec[i].valid)
          check_verdict(c.rec[i], i, (named != 0) ? c.rec[i].drop : drops == nvalid);
      end
      if (inst_seen) check_state(inst_seen_slot, "install");
      for (int l = 0; l < REC; l++) begin
        if (dut.u_wb_push[l]) check_state(dut.u_victim[l], "eviction");
      end
    end

    if (m_cand_valid && rst_seen) begin
      cand_t g;
      g.va = m_cand_va;
      g.ok = m_cand_va_ok;
      g.id_high = m_cand_pf_id[11:2];
      g.gen = m_cand_gen;
      got_cands.push_back(g);
    end
  end

  task automatic check_verdict(rec_t r, int lane, bit dropped);
    bit rconf;
    longint rstride;
    bit conf;
    longint stride;
    bit checked;
    conf   = m_verdict_conf[lane];
    stride = longint'($signed(m_verdict_stride[lane*STRIDE_W+:STRIDE_W]));
    verdicts++;
    if (conf) confident++;
    rconf   = 1'b0;
    rstride = 0;
    if (dropped) begin
      if (conf) fail("dropped record has a confident verdict");
      return;
    end
    if (!ref_unsynced.exists(r.hash)) ref_apply(r.hash, r.va, rconf, rstride);
    checked = 1'b0;
    if (r.has_truth && conf && stride != r.truth) begin
      fail($sformatf(
           "hash %h confident with stride %0d, pattern stride %0d", r.hash, stride, r.truth));
    end
    if (ref_unsynced.exists(r.hash)) begin
      if (r.mode == MODE_NOCONF && conf) fail($sformatf("hash %h unexpected confidence", r.hash));
      checked = conf && r.has_truth;
    end else begin
      case (r.mode)
        MODE_EXACT: begin
          if (conf != rconf || (conf && stride != rstride)) begin
            fail($sformatf(
                 "hash %h va %h: verdict %0d/%0d, reference %0d/%0d",
                 r.hash,
                 r.va,
                 conf,
                 stride,
                 rconf,
                 rstride
                 ));
          end
          checked = conf;
        end
        MODE_IMPLY: begin
          if (conf && (!rconf || stride != rstride)) begin
            fail($sformatf(
                 "hash %h va %h: confident %0d, reference %0d/%0d",
                 r.hash,
                 r.va,
                 stride,
                 rconf,
                 rstride
                 ));
          end
          checked = conf;
        end
        MODE_NOCONF: begin
          if (conf) fail($sformatf("hash %h unexpected confidence", r.hash));
        end
        default: checked = conf && r.has_truth;
      endcase
    end
    if (checked) expect_cand(r, stride);
  endtask

  function automatic void expect_cand(rec_t r, longint stride);
    logic [64:0] wide;
    logic [63:0] product;
    logic [63:0] sum;
    cand_t e;
    product = 64'(stride * longint'(ctrl_d));
    sum = r.va + product;
    wide = {r.va[63], r.va} + {product[63], product};
    e.va = sum;
    e.ok = (wide[64] == wide[63]);
    e.id_high = {4'b0000, r.hash[5:0]};
    e.gen = r.gen;
    if (ref_ra.exists(r.hash) && ref_ra[r.hash]) return;
    all_cands.push_back(e);
    if (!ref_line_known.exists(r.hash) || ref_line[r.hash] != sum[63:6]) begin
      exp_cands.push_back(e);
      ref_line_known[r.hash] = 1'b1;
      ref_line[r.hash] = sum[63:6];
    end
  endfunction

  // every issued candidate must appear, in order, in the expected list
  function automatic int subsequence(ref cand_t sub[$], ref cand_t full[$]);
    int k = 0;
    for (int n = 0; n < sub.size(); n++) begin
      while (k < full.size() && !(full[k].va == sub[n].va && full[k].ok == sub[n].ok &&
                                  full[k].id_high == sub[n].id_high &&
                                  full[k].gen == sub[n].gen)) begin
        k++;
      end
      if (k == full.size()) return n;
      k++;
    end
    return -1;
  endfunction

  task automatic wait_drain();
    wait (stim.size() == 0);
    repeat (16) @(posedge clk);
  endtask

  task automatic do_reset();
    @(posedge clk);
    #0.2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
  endtask

  task automatic begin_test(string name);
    do_reset();
    errors = 0;
    record_drops = 0;
    cand_drops = 0;
    verdicts = 0;
    confident = 0;
    state_checks = 0;
    strict_cands = 1'b1;
    exp_cands.delete();
    all_cands.delete();
    got_cands.delete();
    $display("%s", name);
  endtask

  // drops: -1 any, -2 at least one, otherwise exact
  task automatic end_test(string name, int want_record_drops, int min_confident);
    int bad;
    wait_drain();
    if (want_record_drops >= 0 && record_drops != want_record_drops) begin
      fail($sformatf("%0d records dropped, expected %0d", record_drops, want_record_drops));
    end
    if (want_record_drops == -2 && record_drops == 0) fail("no record dropped under overload");
    if (confident < min_confident) begin
      fail($sformatf("%0d confident verdicts, expected at least %0d", confident, min_confident));
    end
    if (strict_cands) begin
      bad = subsequence(got_cands, exp_cands);
      if (bad >= 0) fail($sformatf("candidate %0d (va %h) not expected", bad, got_cands[bad].va));
      if (exp_cands.size() != got_cands.size() + cand_drops) begin
        fail($sformatf(
             "%0d candidates expected, %0d issued and %0d dropped",
             exp_cands.size(),
             got_cands.size(),
             cand_drops
             ));
      end
    end else begin
      bad = subsequence(got_cands, all_cands);
      if (bad >= 0) fail($sformatf("candidate %0d (va %h) not expected", bad, got_cands[bad].va));
      if (got_cands.size() + cand_drops < exp_cands.size()) fail("candidates missing");
    end
    $display("  %0d verdicts, %0d confident, %0d record drops, %0d candidates, %0d candidate drops",
             verdicts, confident, record_drops, got_cands.size(), cand_drops);
    $display("  %0d entry states compared", state_checks);
    if (errors == 0) begin
      passed++;
      $display("  PASS %s", name);
    end else begin
      failed++;
      $display("  FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // a set of constant-stride program counters
  int unsigned pc_hash[];
  logic [63:0] pc_va[];
  longint pc_stride[];

  function automatic int unsigned hash_of(int unsigned tag, int unsigned set);
    return ((tag & 10'h3ff) << 6) | (set & 6'h3f);
  endfunction

  function automatic void make_pcs(int n, int first_set, int set_step, longint base_stride);
    pc_hash = new[n];
    pc_va = new[n];
    pc_stride = new[n];
    for (int i = 0; i < n; i++) begin
      pc_hash[i] = hash_of(17 + 3 * i, first_set + i * set_step);
      pc_va[i] = 64'h0000_2000_0000_0000 + (64'(i) << 32);
      pc_stride[i] = base_stride * (i % 5 + 1) * ((i % 3 == 2) ? -1 : 1);
    end
  endfunction

  function automatic rec_t pc_next(int i, int mode);
    rec_t r;
    r = mk(pc_hash[i], pc_va[i], mode, 1'b1, pc_stride[i]);
    pc_va[i] = pc_va[i] + 64'(pc_stride[i]);
    return r;
  endfunction

  // rotation over pcs[first..first+n-1], records per cycle 2 (full) or one every gap cycles
  task automatic rotate(int first, int n, int records, int per_cycle, int gap, int mode);
    int   k = 0;
    cyc_t c;
    while (k < records) begin
      c = idle();
      for (int l = 0; l < per_cycle && k < records; l++) begin
        c.rec[l] = pc_next(first + (k % n), mode);
        k++;
      end
      stim.push_back(c);
      for (int g = 1; g < gap; g++) stim.push_back(idle());
    end
  endtask

  // one pc with a list of address differences
  task automatic diff_stream(int unsigned hash, logic [63:0] start, longint diffs[$], int per_cycle,
                             int gap, int mode, int warm);
    logic [63:0] va = start;
    int k = 0;
    cyc_t c;
    while (k <= diffs.size()) begin
      c = idle();
      for (int l = 0; l < per_cycle && k <= diffs.size(); l++) begin
        c.rec[l] = mk(hash, va, (k < warm) ? MODE_IMPLY : mode);
        if (k < diffs.size()) va = va + 64'(diffs[k]);
        k++;
      end
      stim.push_back(c);
      for (int g = 1; g < gap; g++) stim.push_back(idle());
    end
  endtask

  // tests
  task automatic test_one_pc_loop();
    begin_test("one pc loop, two records per cycle");
    ctrl_d = 5'd4;
    make_pcs(1, 5, 1, 8);
    rotate(0, 1, 24, 2, 1, MODE_IMPLY);
    rotate(0, 1, 800, 2, 1, MODE_EXACT);
    end_test("one pc loop, two records per cycle", 0, 790);

    begin_test("one pc loop, new line every record");
    ctrl_d = 5'd16;
    make_pcs(1, 6, 1, 200);
    rotate(0, 1, 24, 2, 1, MODE_IMPLY);
    rotate(0, 1, 400, 2, 1, MODE_EXACT);
    end_test("one pc loop, new line every record", 0, 390);
  endtask

  task automatic test_rotation12();
    begin_test("twelve pcs in rotation");
    ctrl_d = 5'd2;
    make_pcs(12, 1, 5, 16);
    rotate(0, 12, 48, 1, 2, MODE_IMPLY);
    rotate(0, 12, 1200, 2, 1, MODE_EXACT);
    end_test("twelve pcs in rotation", 0, 1100);
  endtask

  task automatic test_rotation20();
    begin_test("twenty pcs in rotation, paced, then twelve of them");
    ctrl_d = 5'd3;
    make_pcs(20, 2, 3, 24);
    rotate(0, 20, 400, 1, 2, MODE_NOCONF);
    rotate(0, 12, 24, 1, 2, MODE_IMPLY);
    rotate(0, 12, 600, 2, 1, MODE_EXACT);
    end_test("twenty pcs in rotation, paced, then twelve of them", 0, 500);

    begin_test("twenty pcs in rotation at two per cycle");
    ctrl_d = 5'd3;
    make_pcs(20, 2, 3, 24);
    rotate(0, 20, 1000, 2, 1, MODE_NONE);
    strict_cands = 1'b0;
    end_test("twenty pcs in rotation at two per cycle", -2, 0);
  endtask

  task automatic test_same_set();
    begin_test("same set, four entries refilled through write-back");
    ctrl_d = 5'd4;
    make_pcs(20, 20, 1, 40);
    // entries 0, 5, 10 and 15 share set 7, placed so that misses to the set meet
    for (int i = 0; i < 4; i++) pc_hash[i*5] = hash_of(100 + i, 7);
    rotate(0, 20, 600, 1, 2, MODE_NOCONF);
    begin
      int unsigned h[4];
      logic [63:0] v[4];
      longint st[4];
      for (int i = 0; i < 4; i++) begin
        h[i]  = pc_hash[i*5];
        v[i]  = pc_va[i*5];
        st[i] = pc_stride[i*5];
      end
      make_pcs(4, 0, 1, 0);
      for (int i = 0; i < 4; i++) begin
        pc_hash[i] = h[i];
        pc_va[i] = v[i];
        pc_stride[i] = st[i];
      end
    end
    rotate(0, 4, 16, 1, 2, MODE_IMPLY);
    rotate(0, 4, 600, 2, 1, MODE_EXACT);
    end_test("same set, four entries refilled through write-back", 0, 550);

    begin_test("same set, six entries over four ways");
    make_pcs(6, 9, 0, 8);
    for (int i = 0; i < 6; i++) pc_hash[i] = hash_of(200 + i, 9);
    rotate(0, 6, 300, 1, 2, MODE_NOCONF);
    // at two per cycle the second allocation of a cycle drops, so fewer entries compete
    rotate(0, 6, 600, 2, 1, MODE_IMPLY);
    strict_cands = 1'b0;
    end_test("same set, six entries over four ways", -1, 0);
  endtask

  // evictions of one set in consecutive cycles, so that the write-back
  // merges meet the previous write, then the evicted entries are refilled
  task automatic test_wb_burst();
    begin_test("write-back burst to one set");
    ctrl_d = 5'd2;
    for (int round = 0; round < 4; round++) begin
      make_pcs(20, 40, 1, 16);
      for (int i = 0; i < 4; i++) pc_hash[i] = hash_of(600 + 8 * round + i, 3 + round);
      for (int i = 0; i < 20; i++) pc_va[i] = pc_va[i] + (64'(round) << 40);
      rotate(0, 16, 48, 1, 2, MODE_IMPLY);
      rotate(16, 4, 4, 1, 1, MODE_IMPLY);
      repeat (12) stim.push_back(idle());
      rotate(0, 4, 12, 1, 2, MODE_EXACT);
      repeat (12) stim.push_back(idle());
    end
    // two confident records per refilled entry and round
    end_test("write-back burst to one set", -1, 32);
  endtask

  // a new pc allocates in the cycle that the other lane hits the oldest slot,
  // which must not be chosen as the victim
  task automatic test_victim_hit();
    cyc_t c;
    begin_test("victim choice beside a hit on the oldest slot");
    ctrl_d = 5'd3;
    make_pcs(15, 4, 3, 16);
    rotate(0, 15, 15, 1, 2, MODE_IMPLY);
    for (int round = 0; round < 40; round++) begin
      int mode = (round < 2) ? MODE_IMPLY : MODE_EXACT;
      c = idle();
      c.rec[0] = pc_next(0, mode);
      c.rec[1] = mk(
          hash_of(
              700 + round, 50 + round % 12
          ),
          64'h0000_4000_0000_0000 + (64'(round) << 24),
          MODE_NOCONF
      );
      stim.push_back(c);
      for (int k = 1; k < 15; k += 2) begin
        c = idle();
        c.rec[0] = pc_next(k, mode);
        c.rec[1] = pc_next(k + 1, mode);
        stim.push_back(c);
      end
    end
    end_test("victim choice beside a hit on the oldest slot", 0, 500);
  endtask

  // new pcs in pairs, burst cycles of two misses each, then idle cycles
  task automatic miss_pairs(int first, int n, int burst, int idle_cycles, int mode);
    cyc_t c;
    int   k = 0;
    while (k < n) begin
      for (int b = 0; b < burst && k < n; b++) begin
        c = idle();
        c.rec[0] = pc_next(first + k, mode);
        if (k + 1 < n) c.rec[1] = pc_next(first + k + 1, mode);
        k += 2;
        stim.push_back(c);
      end
      repeat (idle_cycles) stim.push_back(idle());
    end
  endtask

  task automatic test_two_misses();
    begin_test("two misses per cycle on different pcs, different sets");
    ctrl_d = 5'd3;
    make_pcs(12, 1, 5, 16);
    miss_pairs(0, 12, 1, 2, MODE_EXACT);
    repeat (8) stim.push_back(idle());
    make_pcs(12, 1, 5, 16);
    for (int i = 0; i < 12; i++) pc_hash[i] = hash_of(900 + i, 2 + 5 * i);
    miss_pairs(0, 12, 2, 6, MODE_EXACT);
    rotate(0, 12, 1200, 2, 1, MODE_EXACT);
    end_test("two misses per cycle on different pcs, different sets", 0, 1000);

    begin_test("two misses per cycle on different pcs, same set");
    ctrl_d = 5'd2;
    make_pcs(4, 0, 0, 24);
    for (int i = 0; i < 4; i++) pc_hash[i] = hash_of(800 + 7 * i, 9);
    // both pairs of the set miss in consecutive cycles
    miss_pairs(0, 4, 2, 0, MODE_EXACT);
    repeat (8) stim.push_back(idle());
    rotate(0, 4, 200, 2, 1, MODE_EXACT);
    end_test("two misses per cycle on different pcs, same set", 0, 180);

    begin_test("two misses per cycle, same set refilled from the table");
    ctrl_d = 5'd2;
    make_pcs(20, 20, 1, 40);
    for (int i = 0; i < 4; i++) pc_hash[i] = hash_of(820 + 3 * i, 11);
    miss_pairs(0, 4, 1, 3, MODE_EXACT);
    rotate(0, 4, 40, 2, 1, MODE_EXACT);
    // sixteen other pcs, paced, push the set out to the table
    miss_pairs(4, 16, 1, 3, MODE_EXACT);
    rotate(4, 16, 64, 2, 3, MODE_EXACT);
    // The set comes back as two same-cycle misses per cycle. A miss is never
    // confident, so those records are judged by implication and the refilled
    // state by the install check.
    miss_pairs(0, 4, 2, 6, MODE_IMPLY);
    rotate(0, 4, 200, 2, 1, MODE_EXACT);
    end_test("two misses per cycle, same set refilled from the table", 0, 200);

    begin_test("three cycles of two misses on new pcs");
    ctrl_d = 5'd2;
    make_pcs(6, 30, 3, 8);
    miss_pairs(0, 6, 3, 8, MODE_EXACT);
    rotate(0, 6, 300, 2, 1, MODE_EXACT);
    end_test("three cycles of two misses on new pcs", burst_drops(MSHRS, 3), 250);

    test_four_cycle_burst();
    test_evicting_burst();
    test_full_set_victim();

    // one cycle more than the miss entries absorb
    begin_test("five cycles of two misses on new pcs");
    ctrl_d = 5'd2;
    make_pcs(10, 33, 3, 8);
    miss_pairs(0, 10, 5, 8, MODE_EXACT);
    rotate(0, 10, 400, 2, 1, MODE_EXACT);
    end_test("five cycles of two misses on new pcs", burst_drops(MSHRS, 5), 250);
  endtask

  // Drops of a burst of two new pcs per cycle from idle, from the stated
  // rule: fills read one per cycle in allocation order and install three
  // cycles later, and an entry is free again in the lookup cycle of its
  // install. Lane 1 needs a second free entry.
  function automatic int burst_drops(int entries, int cycles);
    int install[$];
    int next_read = 1;
    int drops = 0;
    int free;
    for (int c = 0; c < cycles; c++) begin
      free = entries;
      foreach (install[k]) if (install[k] > c) free--;
      for (int l = 0; l < REC; l++) begin
        if (free > 0) begin
          free--;
          if (next_read < c + 1) next_read = c + 1;
          install.push_back(next_read + 3);
          next_read++;
        end else begin
          drops++;
        end
      end
    end
    return drops;
  endfunction

  // The last pc of the burst waits longest for its read, so both lanes
  // carry it until its install and its miss entry holds the longest list.
  task automatic test_four_cycle_burst();
    longint held  [$] = '{8, 8, 16, 16, 16, 8, 8, 8, 8, 24, 24, 24, 8, 8, 8, 8, 8};
    cyc_t   c;
    int     k = 0;
    begin_test("four cycles of two misses on new pcs, records held");
    ctrl_d = 5'd3;
    make_pcs(8, 31, 3, 8);
    pc_stride[7] = 8;
    miss_pairs(0, 8, 4, 0, MODE_EXACT);
    while (k < held.size()) begin
      c = idle();
      for (int l = 0; l < REC && k < held.size(); l++) begin
        c.rec[l] = mk(pc_hash[7], pc_va[7], MODE_IMPLY, 1'b0);
        pc_va[7] = pc_va[7] + 64'(held[k]);
        k++;
      end
      stim.push_back(c);
    end
    repeat (8) stim.push_back(idle());
    rotate(0, 8, 400, 2, 1, MODE_EXACT);
    end_test("four cycles of two misses on new pcs, records held", burst_drops(MSHRS, 4), 300);
  endtask

  // From reset no slot is valid, so a miss to a set with four slots filling
  // has no victim and is dropped. The other lane's set decides nothing for lane 0.
  task automatic test_full_set_victim();
    cyc_t c;
    begin_test("full set on lane 0, free set on lane 1");
    ctrl_d = 5'd2;
    make_pcs(6, 0, 0, 16);
    for (int i = 0; i < 6; i++) pc_hash[i] = hash_of(1000 + i, (i == 4) ? 13 : 12);
    c = idle();
    c.rec[0] = pc_next(0, MODE_EXACT);
    c.rec[1] = pc_next(1, MODE_EXACT);
    stim.push_back(c);
    c.rec[0] = pc_next(2, MODE_EXACT);
    c.rec[1] = pc_next(3, MODE_EXACT);
    stim.push_back(c);
    c.rec[0] = pc_next(5, MODE_EXACT);
    c.rec[0].drop = 1'b1;
    c.rec[1] = pc_next(4, MODE_EXACT);
    stim.push_back(c);
    repeat (8) stim.push_back(idle());
    rotate(0, 5, 400, 2, 1, MODE_EXACT);
    end_test("full set on lane 0, free set on lane 1", 1, 300);

    begin_test("set full for lane 1 only, lane 0 takes an empty slot");
    ctrl_d = 5'd2;
    make_pcs(5, 0, 0, 16);
    for (int i = 0; i < 5; i++) pc_hash[i] = hash_of(1100 + i, 12);
    c = idle();
    c.rec[0] = pc_next(0, MODE_EXACT);
    c.rec[1] = pc_next(1, MODE_EXACT);
    stim.push_back(c);
    c = idle();
    c.rec[0] = pc_next(2, MODE_EXACT);
    stim.push_back(c);
    // lane 1 counts lane 0's miss as the fourth slot of the set
    c.rec[0] = pc_next(3, MODE_EXACT);
    c.rec[1] = pc_next(4, MODE_EXACT);
    c.rec[1].drop = 1'b1;
    stim.push_back(c);
    repeat (8) stim.push_back(idle());
    rotate(0, 4, 400, 2, 1, MODE_EXACT);
    end_test("set full for lane 1 only, lane 0 takes an empty slot", 1, 300);
  endtask

  // sixteen valid slots first, so every miss of the burst evicts
  task automatic test_evicting_burst();
    begin_test("four cycles of two misses that evict");
    ctrl_d = 5'd2;
    make_pcs(24, 0, 1, 16);
    for (int i = 0; i < 16; i++) pc_hash[i] = hash_of(300 + i, 4 * i);
    for (int i = 16; i < 24; i++) pc_hash[i] = hash_of(400 + i, 2 + 8 * (i - 16));
    rotate(0, 16, 32, 1, 2, MODE_EXACT);
    repeat (8) stim.push_back(idle());
    miss_pairs(16, 8, 4, 8, MODE_EXACT);
    rotate(16, 8, 240, 2, 1, MODE_EXACT);
    rotate(0, 16, 64, 1, 2, MODE_IMPLY);
    end_test("four cycles of two misses that evict", burst_drops(MSHRS, 4), 150);
  endtask

  task automatic test_hysteresis();
    longint d[$];
    longint s = 24;
    longint t = -40;
    begin_test("hysteresis, directed");
    ctrl_d = 5'd2;
    d = {
      s,
      s,
      s,
      s,
      s,
      s,
      t,
      s,
      s,
      s,
      t,
      t,
      s,
      s,
      s,
      s,
      s,
      t,
      s,
      t,
      s,
      s,
      s,
      s,
      0,
      0,
      0,
      0,
      0,
      s,
      s,
      s,
      s,
      t,
      t,
      t,
      t,
      s,
      s,
      s,
      s
    };
    diff_stream(hash_of(300, 11), 64'h0000_3000_0000_0000, d, 1, 3, MODE_EXACT, 0);
    diff_stream(hash_of(301, 12), 64'h0000_3100_0000_0000, d, 2, 1, MODE_EXACT, 8);
    end_test("hysteresis, directed", 0, 10);

    begin_test("hysteresis, random differences");
    ctrl_d = 5'd5;
    d.delete();
    for (int i = 0; i < 1600; i++) begin
      int unsigned r = rnd() % 16;
      d.push_back((r < 11) ? s : (r < 13) ? t : (r < 15) ? 0 : 64);
    end
    diff_stream(hash_of(302, 13), 64'h0000_3200_0000_0000, d, 2, 1, MODE_EXACT, 8);
    end_test("hysteresis, random differences", 0, 100);
  endtask

  task automatic test_range();
    longint d[$];
    begin_test("differences outside 24 bits");
    ctrl_d = 5'd1;
    d = {
      64'sd1 <<< 24,
      64'sd1 <<< 24,
      64'sd1 <<< 24,
      STRIDE_MAX,
      STRIDE_MAX,
      STRIDE_MAX,
      STRIDE_MAX,
      STRIDE_MAX,
      STRIDE_MIN,
      STRIDE_MIN,
      STRIDE_MIN,
      STRIDE_MIN,
      STRIDE_MIN,
      STRIDE_MAX + 1,
      STRIDE_MAX + 1,
      STRIDE_MIN - 1,
      STRIDE_MIN - 1,
      -(64'sd1 <<< 30),
      STRIDE_MIN,
      STRIDE_MIN,
      STRIDE_MIN,
      64'sd1 <<< 40,
      STRIDE_MAX,
      STRIDE_MAX,
      STRIDE_MAX,
      STRIDE_MAX,
      64'sd1 <<< 47,
      64'sd1 <<< 47,
      64'sd1 <<< 47
    };
    diff_stream(hash_of(400, 20), 64'h0000_7fff_ff00_0000, d, 1, 3, MODE_EXACT, 0);
    diff_stream(hash_of(401, 21), 64'hffff_ffff_fe00_0000, d, 2, 1, MODE_EXACT, 8);
    end_test("differences outside 24 bits", 0, 8);
  endtask

  task automatic test_run_ahead();
    cyc_t c;
    begin_test("run-ahead notices");
    ctrl_d = 5'd1;
    make_pcs(2, 30, 1, 256);
    rotate(0, 1, 40, 1, 2, MODE_EXACT);
    repeat (4) stim.push_back(idle());
    c = idle();
    c.ra_valid[1] = 1'b1;
    c.ra_hash[1] = pc_hash[0];
    c.ra_on[1] = 1'b1;
    c.ra_valid[0] = 1'b1;
    c.ra_hash[0] = pc_hash[1];
    c.ra_on[0] = 1'b0;
    stim.push_back(c);
    repeat (4) stim.push_back(idle());
    rotate(0, 1, 40, 1, 2, MODE_EXACT);
    repeat (4) stim.push_back(idle());
    c = idle();
    c.ra_valid[0] = 1'b1;
    c.ra_hash[0] = pc_hash[0];
    c.ra_on[0] = 1'b0;
    stim.push_back(c);
    repeat (4) stim.push_back(idle());
    rotate(0, 1, 40, 1, 2, MODE_EXACT);
    end_test("run-ahead notices", 0, 100);
  endtask

  task automatic test_generation();
    cyc_t c;
    begin_test("candidates carry the record generation");
    ctrl_d = 5'd2;
    make_pcs(1, 40, 1, 128);
    for (int k = 0; k < 120; k++) begin
      c = idle();
      c.rec[0] = pc_next(0, (k < 8) ? MODE_IMPLY : MODE_EXACT);
      c.rec[0].gen = 4'(k / 30 + 7);
      stim.push_back(c);
      stim.push_back(idle());
    end
    end_test("candidates carry the record generation", 0, 100);
  endtask

  task automatic test_reset();
    begin_test("reset in mid-traffic");
    ctrl_d = 5'd4;
    make_pcs(12, 3, 5, 32);
    rotate(0, 12, 48, 1, 2, MODE_IMPLY);
    rotate(0, 12, 300, 2, 1, MODE_EXACT);
    wait (stim.size() < 60);
    stim.delete();
    do_reset();
    // first record lands in the first cycle after reset
    rotate(0, 12, 48, 1, 2, MODE_IMPLY);
    rotate(0, 12, 400, 2, 1, MODE_EXACT);
    strict_cands = 1'b0;
    end_test("reset in mid-traffic", 0, 300);
  endtask

  task automatic test_random();
    cyc_t c;
    int unsigned kind[24];
    int rate;
    begin_test("random traffic, fixed seed");
    make_pcs(24, 0, 7, 8);
    for (int i = 0; i < 24; i++) begin
      kind[i] = rnd() % 4;
      if (i % 6 == 0) pc_hash[i] = hash_of(500 + i, 33);
      if (kind[i] == 3) pc_stride[i] = 0;
    end
    for (int phase = 0; phase < 12; phase++) begin
      rate   = (phase % 3 == 0) ? 4 : (phase % 3 == 1) ? 10 : 16;
      ctrl_d = 5'(1 + rnd() % 16);
      for (int k = 0; k < 300; k++) begin
        c = idle();
        for (int l = 0; l < REC; l++) begin
          if (rnd() % 16 < rate) begin
            int p = (rnd() % 4 == 0) ? int'(rnd() % 24) : int'((k / 8 + l) % 8);
            if (kind[p] == 2) begin
              c.rec[l] = mk(pc_hash[p], rnd64(), MODE_IMPLY);
            end else begin
              c.rec[l] = pc_next(p, MODE_IMPLY);
            end
          end
        end
        // the same pc twice in one cycle is applied in order
        if (rnd() % 8 == 0 && c.rec[0].valid) begin
          for (int p = 0; p < 24; p++) begin
            if (pc_hash[p] == c.rec[0].hash && kind[p] != 2) c.rec[1] = pc_next(p, MODE_IMPLY);
          end
        end
        stim.push_back(c);
      end
      wait (stim.size() < 100);
      wait (stim.size() == 0);
      repeat (16) @(posedge clk);
    end
    strict_cands = 1'b0;
    end_test("random traffic, fixed seed", -1, 200);
  endtask

  // hazard paths seen in the design, counted over the whole run
  localparam int EVENTS = 14;
  int events[EVENTS];
  string event_name[EVENTS] = '{
      "fill read meets last-cycle write",
      "write-back read meets last-cycle write",
      "fill forwarded from write-back queue",
      "write-back cancelled as it issues",
      "queued write-back cancelled",
      "entry refilled from the table",
      "eviction forced inside a full set",
      "record joins its install",
      "record held for a fill",
      "two records of one entry in one cycle",
      "two allocations in one cycle",
      "fill read waits for the port",
      "three fills wait for the port",
      "miss entry above nine records"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_fill.f1_valid_reg && dut.u_fill.lw_valid_reg &&
          dut.u_fill.lw_set_reg == dut.u_fill.f1_set_reg)
        events[0]++;
      if (dut.u_fill.w1_valid_reg && dut.u_fill.lw_valid_reg &&
          dut.u_fill.lw_set_reg == dut.u_fill.w1_set_reg)
        events[1]++;
      for (int q = 0; q < $bits(dut.u_fill.wbq_live_reg); q++) begin
        if (dut.u_fill.f1_valid_reg && dut.u_fill.wbq_live_reg[q] &&
            dut.u_fill.wbq_set_reg[q] == dut.u_fill.f1_set_reg &&
            dut.u_fill.f1_match[dut.u_fill.wbq_way_reg[q]])
          events[2]++;
      end
      if (dut.u_fill.wbq_issue && dut.u_fill.wbq_cancel[dut.u_fill.wbq_head_reg]) events[3]++;
      if ((dut.u_fill.wbq_cancel & dut.u_fill.wbq_live_reg) != 0) events[4]++;
      if (dut.inst_valid && dut.inst_found) events[5]++;
      if ((dut.set_full & dut.a_alloc) != 0) events[6]++;
      if (dut.u_join != 0) events[7]++;
      if (dut.u_append != 0) events[8]++;
      if (dut.chained) events[9]++;
      if (dut.u_alloc == 2'b11) events[10]++;
      if (dut.u_fill.fq_count_reg != 0) events[11]++;
      if (dut.u_fill.fq_count_reg >= 3) events[12]++;
      for (int m = 0; m < MSHRS; m++) begin
        if (dut.mshr_count_reg[m] > 9) events[13]++;
      end
    end
  end

  task automatic check_events();
    int missing = 0;
    $display("hazard paths exercised");
    for (int e = 0; e < EVENTS; e++) begin
      $display("  %-40s %0d", event_name[e], events[e]);
      if (events[e] == 0) missing++;
    end
    if (missing == 0) begin
      passed++;
      $display("  PASS hazard paths exercised");
    end else begin
      failed++;
      $display("  FAIL hazard paths exercised (%0d never seen)", missing);
    end
  endtask

  initial begin
    s_rec_valid = '0;
    s_ra_valid = '0;
    s_rec_hash = '0;
    s_rec_va = '0;
    s_rec_gen = '0;
    s_ra_hash = '0;
    s_ra_on = '0;
    for (int i = 0; i < HIST; i++) hist[i] = idle();

    test_one_pc_loop();
    test_rotation12();
    test_rotation20();
    test_same_set();
    test_wb_burst();
    test_victim_hit();
    test_two_misses();
    test_hysteresis();
    test_range();
    test_run_ahead();
    test_generation();
    test_reset();
    test_random();
    check_events();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #4000000;
    $display("time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
