// directed cases and random traffic, each compared cycle by cycle with the reference

localparam bit [`MPF_PA_LINE_W-1:0] LineBase = 50'h0_0000_1234_0000;

function automatic bit [`MPF_PA_LINE_W-1:0] line_at(int index);
  return LineBase + `MPF_PA_LINE_W'(index);
endfunction

task automatic case_prefetch_l1();
  begin_case("prefetch_l1");
  send(`MPF_REQ_PF_L1, line_at(1), 0, 0, 12'h8a5);
  send(`MPF_REQ_PF_L2, line_at(2), 0, 0, 12'h013);
  send(`MPF_REQ_PF_L1, line_at(1), 0, 0, 12'h8a5);
  ticks(4);
  expect_total("ISSUE_PF_L1", `MPF_CNT_ISSUE_PF_L1, 1, 1);
  expect_total("ISSUE_PF_L2", `MPF_CNT_ISSUE_PF_L2, 1, 1);
  expect_total("DROP_FILTER", `MPF_CNT_DROP_FILTER, 1, 1);
  end_case("prefetch_l1");
endtask

// a second read of a line in flight waits for it and takes its word after the owner
task automatic case_read_waits();
  begin_case("read_waits");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b1;
  send(`MPF_REQ_VREAD, line_at(3), 4, 1);
  ticks(3);
  send(`MPF_REQ_VREAD, line_at(3), 2, 5);
  local_read({8'h0, line_at(3)}, 7, 6);
  ticks(3);
  answer(0, line_at(3));
  ticks(6);
  expect_total("ISSUE_VREAD", `MPF_CNT_ISSUE_VREAD, 1, 1);
  expect_total("DROP_FILTER", `MPF_CNT_DROP_FILTER, 0, 0);
  // served from the value buffer afterwards
  send(`MPF_REQ_VREAD, line_at(3), 9, 2);
  ticks(4);
  end_case("read_waits");
endtask

// a read that joins in the cycle of its line's answer
task automatic case_join_on_answer();
  begin_case("join_on_answer");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b1;
  send(`MPF_REQ_VREAD, line_at(4), 1, 0);
  ticks(2);
  s_xreq_valid = 1'b1;
  s_xreq_type = `MPF_REQ_VREAD;
  s_xreq_pa_line = line_at(4);
  s_xreq_va_line = {8'h0, line_at(4)};
  s_xreq_owner = 5'd3;
  s_xreq_gen = ctx_gen;
  s_xreq_tgen = xlat_tgen;
  answer(0, line_at(4), 1'b0);
  ticks(2);
  send(`MPF_REQ_VREAD, line_at(5), 5, 0);
  ticks(2);
  s_xreq_valid   = 1'b1;
  s_xreq_pa_line = line_at(5);
  s_xreq_va_line = {8'h0, line_at(5)};
  s_xreq_owner   = 5'd6;
  answer(0, line_at(5), 1'b1);
  ticks(4);
  expect_total("DROP_L2_ERR", `MPF_CNT_DROP_L2_ERR, 1, 1);
  end_case("join_on_answer");
endtask

task automatic case_withdraw();
  begin_case("withdraw");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b0;
  send(`MPF_REQ_PF_L2, line_at(10));
  send(`MPF_REQ_VREAD, line_at(11), 3, 0);
  ticks(2);
  s_ctx_switch = 1'b1;
  tick();
  ticks(3);
  expect_total("DROP_WITHDRAW", `MPF_CNT_DROP_WITHDRAW, 2, 2);
  // a flush withdraws as a stale translation and ends the waiting read
  send(`MPF_REQ_VREAD, line_at(12), 4, 0);
  send(`MPF_REQ_PF_L1, line_at(13));
  xlat_flush = 1'b1;
  xlat_tgen  = xlat_tgen + 1'b1;
  tick();
  ticks(3);
  expect_total("DROP_TLB_STALE", `MPF_CNT_DROP_TLB_STALE, 2, 2);
  // translation turned off: the flush line without a new generation
  send(`MPF_REQ_VREAD, line_at(14), 5, 0);
  send(`MPF_REQ_PF_L2, line_at(15));
  m_l2_req_ready = 1'b1;
  xlat_flush = 1'b1;
  tick();
  ticks(3);
  expect_total("DROP_WITHDRAW after translation off", `MPF_CNT_DROP_WITHDRAW, 4, 4);
  expect_total("issues", `MPF_CNT_ISSUE_VREAD, 0, 0);
  end_case("withdraw");
endtask

// four lines each held by waiters still to be served, then a fifth answer
task automatic case_vbuf_full();
  int owner = 0;
  begin_case("vbuf_full");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b1;
  for (int l = 0; l < 5; l++) begin
    send(`MPF_REQ_VREAD, line_at(20 + l), owner, 0);
    owner++;
  end
  for (int l = 0; l < 5; l++) begin
    for (int j = 0; j < 5; j++) begin
      send(`MPF_REQ_VREAD, line_at(20 + l), owner, j + 1);
      owner++;
    end
  end
  ticks(2);
  for (int l = 0; l < 5; l++) answer(l, line_at(20 + l));
  ticks(40);
  expect_total("DROP_VBUF_FULL", `MPF_CNT_DROP_VBUF_FULL, 1, 6);
  end_case("vbuf_full");
endtask

// A read joined by another entry is answered in a stream of answers for other lines,
// one a cycle. The joined entry must get its word within the delivery bound of req.rst.
task automatic case_join_starve();
  localparam int Joined = `MPF_CHASE_ENTRIES - 1;
  localparam int Owner = `MPF_CHASE_ENTRIES - 2;
  localparam int Bound = `MPF_CHASE_ENTRIES + 2;
  bit [`MPF_PA_LINE_W-1:0] shared = line_at(500);
  longint answered = -1;
  longint served = -1;
  int answers_after = 0;
  int others_before = 0;
  bit done = 1'b0;
  begin_case("join_starve");
  lat_min = 12;
  lat_max = 12;
  fork
    begin
      while (!done) begin
        @(negedge clk);
        if (m_l2_rsp_valid && m_l2_rsp_line == shared && answered < 0) answered = cycle;
        if (answered >= 0 && served < 0 && m_l2_rsp_valid && m_l2_rsp_line != shared)
          answers_after++;
        if (answered >= 0 && served < 0 && m_word_valid && m_word_owner != Joined) others_before++;
        if (m_word_valid && m_word_owner == Joined && served < 0) served = cycle;
      end
    end
  join_none
  // The joined entry comes in as a local read beside a request of the stream, so
  // the answers keep coming one a cycle around the shared line's answer.
  for (int i = 0; i < 120; i++) begin
    if (i == 20) begin
      send(`MPF_REQ_VREAD, shared, Owner, 1);
    end else begin
      if (i == 22) begin
        s_lread_valid = 1'b1;
        s_lread_line = {8'h0, shared};
        s_lread_word = 3'd5;
        s_lread_owner = 5'(Joined);
        s_lread_owner_gen = 3'd2;
        s_lread_gen = ctx_gen;
      end
      send(`MPF_REQ_VREAD, line_at(520 + i), i % Owner, i % 8);
    end
  end
  ticks(40);
  done = 1'b1;
  if (answered < 0) fail("shared line never answered");
  else if (served < 0) fail("joined entry got no word");
  else if (served - answered > Bound)
    fail($sformatf(
         "joined entry served %0d cycles after the answer, bound %0d", served - answered, Bound));
  if (answered >= 0 && served >= 0)
    $display(
        "- join_starve: word %0d cycles after the answer, %0d other words and %0d other answers before it",
        served - answered,
        others_before,
        answers_after
    );
  // the stream must compete with the joined word for the delivery port
  if (others_before < 1) fail("no other word delivered while the joined entry waited");
  expect_total("DROP_ORT_FULL", `MPF_CNT_DROP_ORT_FULL, 0, 0);
  expect_total("ISSUE_VREAD", `MPF_CNT_ISSUE_VREAD, 120, 120);
  end_case("join_starve");
endtask

// no line twice while it is among the last 64 entered
task automatic case_filter_window();
  begin_case("filter_window");
  ready_pct = 100;
  for (int i = 0; i < 64; i++) send(`MPF_REQ_PF_L2, line_at(100 + i));
  send(`MPF_REQ_PF_L2, line_at(100));
  send(`MPF_REQ_PF_L1, line_at(163));
  send(`MPF_REQ_PF_L2, line_at(200));
  send(`MPF_REQ_PF_L2, line_at(100));
  send(`MPF_REQ_PF_L2, line_at(102));
  ticks(4);
  expect_total("DROP_FILTER", `MPF_CNT_DROP_FILTER, 3, 3);
  expect_total("issues", `MPF_CNT_ISSUE_PF_L2, 66, 66);
  end_case("filter_window");
endtask

task automatic case_ort_full();
  begin_case("ort_full");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b1;
  for (int i = 0; i < 17; i++) send(`MPF_REQ_VREAD, line_at(300 + i), i, 0);
  ticks(3);
  expect_total("DROP_ORT_FULL", `MPF_CNT_DROP_ORT_FULL, 1, 1);
  answer(6, line_at(306));
  send(`MPF_REQ_VREAD, line_at(317), 20, 0);
  ticks(3);
  expect_total("ISSUE_VREAD", `MPF_CNT_ISSUE_VREAD, 17, 17);
  end_case("ort_full");
endtask

task automatic case_errors_unmatched();
  begin_case("errors_unmatched");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b1;
  send(`MPF_REQ_VREAD, line_at(400), 1, 0);
  send(`MPF_REQ_VREAD, line_at(401), 2, 0);
  send(`MPF_REQ_VREAD, line_at(402), 3, 0);
  ticks(3);
  answer(0, line_at(400), 1'b1);
  answer(1, line_at(999));
  answer(7, line_at(402));
  answer(1, line_at(401));
  answer(1, line_at(401));
  ticks(2);
  // a read in flight across a switch is answered stale
  s_ctx_switch = 1'b1;
  tick();
  answer(2, line_at(402));
  ticks(4);
  expect_total("DROP_L2_ERR", `MPF_CNT_DROP_L2_ERR, 1, 1);
  expect_total("DROP_RSP_UNMATCHED", `MPF_CNT_DROP_RSP_UNMATCHED, 4, 4);
  end_case("errors_unmatched");
endtask

// The switch acts in its own cycle S. The head can still transfer in S, a request
// taken in S is of the old generation, and the rest of the queue is withdrawn.
task automatic case_switch_cycle();
  begin_case("switch_cycle");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b0;
  send(`MPF_REQ_PF_L2, line_at(600));
  ticks(2);
  present(`MPF_REQ_PF_L1, line_at(601));
  m_l2_req_ready = 1'b1;
  s_ctx_switch   = 1'b1;
  tick();
  ticks(3);
  expect_total("ISSUE_PF_L2 with the head in S", `MPF_CNT_ISSUE_PF_L2, 1, 1);
  expect_total("ISSUE_PF_L1 of the request in S", `MPF_CNT_ISSUE_PF_L1, 0, 0);
  expect_total("DROP_STALE of the request in S", `MPF_CNT_DROP_STALE, 1, 1);
  expect_total("DROP_WITHDRAW with only the head queued", `MPF_CNT_DROP_WITHDRAW, 0, 0);
  // head transfers in S, the value read behind it is withdrawn with its entry,
  // and a value read taken in S gets no entry
  m_l2_req_ready = 1'b0;
  send(`MPF_REQ_PF_L2, line_at(602));
  send(`MPF_REQ_VREAD, line_at(603), 1, 0);
  ticks(2);
  m_l2_req_ready = 1'b1;
  s_ctx_switch   = 1'b1;
  tick();
  present(`MPF_REQ_VREAD, line_at(604), 2, 0);
  s_ctx_switch = 1'b1;
  tick();
  ticks(3);
  expect_total("ISSUE_PF_L2", `MPF_CNT_ISSUE_PF_L2, 2, 2);
  expect_total("ISSUE_VREAD", `MPF_CNT_ISSUE_VREAD, 0, 0);
  expect_total("DROP_WITHDRAW", `MPF_CNT_DROP_WITHDRAW, 1, 1);
  expect_total("DROP_STALE", `MPF_CNT_DROP_STALE, 2, 2);
  // the withdrawn read entered the filter, the requests taken in S did not
  send(`MPF_REQ_PF_L1, line_at(601));
  send(`MPF_REQ_VREAD, line_at(603), 3, 0);
  send(`MPF_REQ_VREAD, line_at(604), 4, 0);
  ticks(3);
  expect_total("ISSUE_PF_L1 after the switches", `MPF_CNT_ISSUE_PF_L1, 1, 1);
  expect_total("ISSUE_VREAD after the switches", `MPF_CNT_ISSUE_VREAD, 1, 1);
  expect_total("DROP_FILTER", `MPF_CNT_DROP_FILTER, 1, 1);
  end_case("switch_cycle");
endtask

// Fifteen reads held by the L2, the last accepted in the switch cycle, are all
// answered from S + 1 on, and every answer is counted and frees its entry.
task automatic case_switch_answers();
  begin_case("switch_answers");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b1;
  for (int i = 0; i < 14; i++) send(`MPF_REQ_VREAD, line_at(650 + i), i, 0);
  tick();
  m_l2_req_ready = 1'b0;
  send(`MPF_REQ_VREAD, line_at(664), 14, 0);
  ticks(2);
  m_l2_req_ready = 1'b1;
  s_ctx_switch   = 1'b1;
  tick();
  for (int i = 0; i < 15; i++) answer(i, line_at(650 + i));
  ticks(4);
  expect_total("ISSUE_VREAD before and in S", `MPF_CNT_ISSUE_VREAD, 15, 15);
  expect_total("DROP_RSP_UNMATCHED", `MPF_CNT_DROP_RSP_UNMATCHED, 15, 15);
  for (int i = 0; i < 16; i++) send(`MPF_REQ_VREAD, line_at(680 + i), i, 0);
  ticks(3);
  expect_total("ISSUE_VREAD with every entry freed", `MPF_CNT_ISSUE_VREAD, 31, 31);
  expect_total("DROP_ORT_FULL", `MPF_CNT_DROP_ORT_FULL, 0, 0);
  end_case("switch_answers");
endtask

// Filter entries have a kind. A value read follows a prefetch of its line, a
// prefetch never follows either, and a value read never follows a value read.
task automatic case_read_after_prefetch();
  begin_case("read_after_prefetch");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b1;
  send(`MPF_REQ_PF_L2, line_at(700));
  send(`MPF_REQ_VREAD, line_at(700), 1, 2);
  ticks(2);
  send(`MPF_REQ_VREAD, line_at(700), 2, 3);
  send(`MPF_REQ_PF_L1, line_at(700));
  answer(0, line_at(700));
  ticks(4);
  send(`MPF_REQ_VREAD, line_at(700), 3, 4);
  send(`MPF_REQ_VREAD, line_at(701), 4, 0);
  send(`MPF_REQ_PF_L2, line_at(701));
  ticks(2);
  answer(0, line_at(701));
  ticks(4);
  expect_total("ISSUE_VREAD", `MPF_CNT_ISSUE_VREAD, 2, 2);
  expect_total("DROP_FILTER with the value buffer", `MPF_CNT_DROP_FILTER, 2, 2);
  // a flush empties the value buffer and keeps the filter
  xlat_flush = 1'b1;
  xlat_tgen  = xlat_tgen + 1'b1;
  tick();
  ticks(2);
  send(`MPF_REQ_VREAD, line_at(700), 5, 0);
  send(`MPF_REQ_PF_L2, line_at(700));
  send(`MPF_REQ_VREAD, line_at(701), 6, 0);
  ticks(4);
  expect_total("ISSUE_PF_L2", `MPF_CNT_ISSUE_PF_L2, 1, 1);
  expect_total("ISSUE_PF_L1", `MPF_CNT_ISSUE_PF_L1, 0, 0);
  expect_total("ISSUE_VREAD after the flush", `MPF_CNT_ISSUE_VREAD, 2, 2);
  expect_total("DROP_FILTER", `MPF_CNT_DROP_FILTER, 5, 5);
  end_case("read_after_prefetch");
endtask

// Reads the L2 accepted before a reset by rst_n alone keep their tags until their
// answers, which are discarded and counted.
task automatic case_reset_reserved();
  begin_case("reset_reserved");
  l2_auto = 1'b0;
  m_l2_req_ready = 1'b1;
  for (int i = 0; i < 4; i++) send(`MPF_REQ_VREAD, line_at(800 + i), i, 0);
  ticks(2);
  answer(1, line_at(801));
  ticks(4);
  // The L2 presents the answer of tag 2 during the reset and holds it, because
  // m_l2_rsp_ready is low, so it transfers in the first cycle after the reset.
  rst_n = 1'b0;
  m_l2_req_ready = 1'b1;
  tick();
  m_l2_rsp_valid = 1'b1;
  m_l2_rsp_tag   = 4'd2;
  m_l2_rsp_line  = line_at(802);
  m_l2_rsp_data  = line_data(line_at(802));
  m_l2_rsp_error = 1'b0;
  ticks(2);
  rst_n = 1'b1;
  ref_reset(1'b0);
  issued_window.delete();
  foreach (ref_total[i]) ref_total[i] = 0;
  tick();
  m_l2_rsp_valid = 1'b0;
  expect_total("DROP_RSP_UNMATCHED of the held answer", `MPF_CNT_DROP_RSP_UNMATCHED, 1, 1);
  // tags 0 and 3 stay reserved; a read of a reserved line takes a free tag
  send(`MPF_REQ_VREAD, line_at(800), 10, 1);
  send(`MPF_REQ_VREAD, line_at(810), 11, 2);
  ticks(2);
  answer(0, line_at(800));
  answer(1, line_at(800));
  ticks(4);
  expect_total("DROP_RSP_UNMATCHED", `MPF_CNT_DROP_RSP_UNMATCHED, 2, 2);
  // with tag 3 reserved and tag 2 in flight, the fifteenth read finds no entry
  for (int i = 0; i < 15; i++) send(`MPF_REQ_VREAD, line_at(820 + i), 12 + i, 0);
  ticks(3);
  expect_total("DROP_ORT_FULL with tag 3 reserved", `MPF_CNT_DROP_ORT_FULL, 1, 1);
  answer(3, line_at(803));
  send(`MPF_REQ_VREAD, line_at(840), 30, 0);
  ticks(3);
  expect_total("DROP_RSP_UNMATCHED of every pre-reset read", `MPF_CNT_DROP_RSP_UNMATCHED, 3, 3);
  expect_total("ISSUE_VREAD", `MPF_CNT_ISSUE_VREAD, 17, 17);
  expect_total("DROP_ORT_FULL", `MPF_CNT_DROP_ORT_FULL, 1, 1);
  end_case("reset_reserved");
endtask

// random reads, local reads and prefetches over a small set of lines
task automatic case_random(int cycles, int ready, int lat_lo, int lat_hi);
  int resets = 0;
  begin_case($sformatf("random ready %0d latency %0d-%0d", ready, lat_lo, lat_hi));
  ready_pct = ready;
  lat_min   = lat_lo;
  lat_max   = lat_hi;
  error_pct = 5;
  bogus_pct = 3;
  for (int c = 0; c < cycles; c++) begin
    int unsigned pick = $urandom_range(99);
    if (!s_xreq_valid && pick < 45) begin
      s_xreq_valid = 1'b1;
      s_xreq_type = pick < 25 ? `MPF_REQ_VREAD : 2'($urandom_range(1));
      s_xreq_pa_line = line_at(1000 + $urandom_range(120));
      s_xreq_va_line = {8'h0, s_xreq_pa_line};
      s_xreq_word = 3'($urandom());
      s_xreq_pf_id = 12'($urandom());
      s_xreq_owner = 5'($urandom());
      s_xreq_owner_gen = 3'($urandom());
      s_xreq_gen = $urandom_range(99) < 3 ? ctx_gen - 1'b1 : ctx_gen;
      s_xreq_tgen = $urandom_range(99) < 3 ? xlat_tgen - 1'b1 : xlat_tgen;
    end
    if (!s_lread_valid && $urandom_range(99) < 15) begin
      s_lread_valid = 1'b1;
      s_lread_line = {8'h0, line_at(1000 + $urandom_range(120))};
      s_lread_word = 3'($urandom());
      s_lread_owner = 5'($urandom());
      s_lread_owner_gen = 3'($urandom());
      s_lread_gen = $urandom_range(99) < 3 ? ctx_gen - 1'b1 : ctx_gen;
    end
    pick = $urandom_range(999);
    if (pick < 4) begin
      s_ctx_switch = 1'b1;
    end else if (pick < 8) begin
      xlat_flush = 1'b1;
      xlat_tgen  = xlat_tgen + 1'b1;
    end else if (pick < 10) begin
      xlat_flush = 1'b1;
    end else if (pick < 11) begin
      block_reset();
      resets++;
    end
    tick();
  end
  s_xreq_valid = 1'b0;
  s_lread_valid = 1'b0;
  ready_pct = 100;
  error_pct = 0;
  bogus_pct = 0;
  ticks(lat_hi + 20);
  $display("- random: %0d resets of the block alone, %0d unmatched answers", resets,
           ref_total[`MPF_CNT_DROP_RSP_UNMATCHED]);
  expect_total("random value reads issued", `MPF_CNT_ISSUE_VREAD, 20, cycles);
  expect_total("random prefetches issued", `MPF_CNT_ISSUE_PF_L2, 10, cycles);
  end_case("random");
endtask

task automatic run_cases();
  case_prefetch_l1();
  case_read_waits();
  case_join_on_answer();
  case_join_starve();
  case_withdraw();
  case_vbuf_full();
  case_filter_window();
  case_ort_full();
  case_errors_unmatched();
  case_switch_cycle();
  case_switch_answers();
  case_read_after_prefetch();
  case_reset_reserved();
  case_random(4000, 100, 2, 8);
  case_random(4000, 50, 5, 40);
  case_random(4000, 20, 1, 3);
endtask
