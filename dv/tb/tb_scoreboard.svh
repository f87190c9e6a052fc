// scoreboard

bit verbose = 1'b0;

// A request may still transfer at the first edge with s_ctx_xlat_en low and is withdrawn at
// the next one. None transfers from then until the second edge after the level is high again.
localparam int XlatOffTransfers = 0;

longint issued[3];
longint issued_expected = 0;
longint issued_allowed = 0;
longint issued_after_switch = 0;
longint withdrawals = 0;
longint walks_seen = 0;
longint filter_history[$];
bit filter_read_history[$];
longint filter_kind_repeats = 0;
longint ctx_events = 0;

bit walk_live[2];
bit [35:0] walk_vpn[2];

bit req_prev_valid = 1'b0;
bit req_prev_taken = 1'b0;
bit [65:0] req_prev_payload;

bit walk_prev_valid = 1'b0;
bit walk_prev_taken = 1'b0;
bit [52:0] walk_prev_payload;

// latency probe
longint probe_line = -1;
longint probe_latency = -1;

// callback for tests that follow value reads
longint vread_lines[$];

function automatic void sb_reset();
  issued = '{default: 0};
  issued_expected = 0;
  issued_allowed = 0;
  withdrawals = 0;
  walks_seen = 0;
  filter_history.delete();
  filter_read_history.delete();
  walk_live = '{default: 0};
  fb_l1_sent = 0;
  fb_l2_sent = 0;
  l2_bogus_sent = 0;
  tlb_bogus_sent = 0;
  l2_prereset_sent = 0;
  tlb_prereset_sent = 0;
  l2_unmatched_due = 0;
  tlb_unmatched_due = 0;
  l2_mark_reset();
  tlb_mark_reset();
  mpf_model_reset();
  need_abandon(1'b1);
endfunction

function automatic void filter_push(longint line, bit read);
  filter_history.push_back(line);
  filter_read_history.push_back(read);
  while (filter_history.size() > FilterWindow) begin
    void'(filter_history.pop_front());
    void'(filter_read_history.pop_front());
  end
endfunction

function automatic void sb_context_event();
  // withdrawn entries entered the filter without issuing, so the window shrinks
  repeat (`MPF_OUTQ_DEPTH) filter_push(-1, 1'b0);
  walk_live = '{default: 0};
  if (switch_cycle == cycle) switches++;
  if (flush_cycle == cycle) flushes++;
  ctx_events++;
  need_abandon(switch_cycle == cycle);
endfunction

function automatic bit in_switch_window(int slack);
  return cycle <= switch_cycle + slack;
endfunction

// Only the head of the output queue and a walk already presented can still transfer in the
// cycle of a switch. Nothing of the old context is presented after it.
function automatic bit old_context_open();
  return mpf_model_min_epoch(cycle) < mpf_model_epoch();
endfunction

function automatic bit old_context_line(bit [49:0] line);
  longint vpn;
  int flags;
  if (prev_asid == cur_asid) return 1'b0;
  return mpf_env_reverse(
      cur_asid, longint'(line[49:6]), vpn, flags
  ) == 0 && mpf_env_reverse(
      prev_asid, longint'(line[49:6]), vpn, flags
  ) != 0;
endfunction

function automatic void sb_l2_request(bit [1:0] req_type, bit [49:0] line, bit [3:0] tag,
                                      bit [11:0] pf_id);
  longint vpn;
  int flags;
  int found = 0;
  int asid_used = cur_asid;
  int min_epoch;
  int result;
  longint unsigned va;
  longint unsigned va_line;

  if (verbose)
    $display(
        "REQ @%0d type %0d line 0x%0h tag %0d pf_id 0x%03h", cycle + 1, req_type, line, tag, pf_id
    );
  if (req_type > 2) begin
    fail($sformatf("request type %0d", req_type));
    return;
  end
  issued[req_type]++;
  if (cycle > switch_cycle + 2) issued_after_switch++;

  // translated and permitted for the current ASID
  found = mpf_env_reverse(cur_asid, longint'(line[49:6]), vpn, flags);
  if (found == 0 && old_context_open()) begin
    found = mpf_env_reverse(prev_asid, longint'(line[49:6]), vpn, flags);
    asid_used = prev_asid;
  end
  if (found == 0 && old_context_line(line)) begin
    fail($sformatf(
         "type %0d line 0x%0h of ASID %0d transferred %0d cycles after the switch to ASID %0d",
         req_type,
         line,
         prev_asid,
         cycle - switch_cycle,
         cur_asid
         ));
    return;
  end
  if (found == 0) begin
    fail($sformatf("type %0d line 0x%0h is no page of ASID %0d", req_type, line, cur_asid));
    return;
  end
  if ((flags & PageFault) != 0 || (flags & PageUser) != PageUser)
    fail($sformatf(
         "type %0d line 0x%0h on a page without R, U or C (flags 0x%0h)", req_type, line, flags));
  if (!cur_xlat_en && cycle > xlat_change_cycle + XlatOffTransfers)
    fail($sformatf("type %0d line 0x%0h issued with translation disabled", req_type, line));
  if (cur_xlat_en && cycle <= xlat_change_cycle + 1)
    fail($sformatf("type %0d line 0x%0h issued as translation returned", req_type, line));

  // a candidate of the model in the current context
  va = sext48({vpn[35:0], line[5:0], 6'h0});
  va_line = va >> 6;
  min_epoch = mpf_model_min_epoch(cycle);
  result = mpf_model_match(min_epoch, int'(req_type), va_line, int'(pf_id));
  if (result == MatchExpected) issued_expected++;
  else if (result == MatchAllowed) issued_allowed++;
  else
    fail($sformatf(
         "no model candidate: type %0d va 0x%0h pf_id 0x%03h (ASID %0d)",
         req_type,
         va,
         pf_id,
         asid_used
         ));

  // within the filter window a line is prefetched at most once and value-read at most once,
  // and a prefetch never follows a value read of it
  foreach (filter_history[i]) begin
    if (filter_history[i] == longint'(line) && (req_type != `MPF_REQ_VREAD || filter_read_history[i]))
    begin
      filter_kind_repeats++;
      fail($sformatf(
           "%s of line 0x%0h after a %s of it within %0d requests",
           req_type == `MPF_REQ_VREAD ? "value read" : "prefetch",
           line,
           filter_read_history[i] ? "value read" : "prefetch",
           filter_history.size() - i
           ));
    end
  end
  filter_push(longint'(line), req_type == `MPF_REQ_VREAD);

  // the L2 model checks that a read tag is not in use
  if (req_type == `MPF_REQ_VREAD) vread_lines.push_back(longint'(va_line));
  feedback_track(req_type, line, pf_id);
endfunction

// payload held until transfer, and withdrawn only after a switch or flush
function automatic void sb_l2_payload(bit live);
  bit [65:0] payload = {m_l2_req_type, m_l2_req_line, m_l2_req_tag, m_l2_req_pf_id};
  if (live && req_prev_valid && !req_prev_taken) begin
    bit event_window = cycle <= switch_cycle + 4 || cycle <= flush_cycle + 4 ||
        (!cur_xlat_en && cycle <= xlat_change_cycle + XlatOffTransfers + 1);
    if (!m_l2_req_valid) begin
      withdrawals++;
      if (!event_window) fail("m_l2_req_valid fell without a transfer");
    end else if (payload != req_prev_payload && !event_window) begin
      fail("m_l2_req payload changed before the transfer");
    end
  end
  if (live && m_l2_req_valid && cycle > switch_cycle && cycle <= switch_cycle + FilterWindow &&
      old_context_line(
          m_l2_req_line
      ))
    fail($sformatf(
         "line 0x%0h of ASID %0d presented %0d cycles after the switch to ASID %0d",
         m_l2_req_line,
         prev_asid,
         cycle - switch_cycle,
         cur_asid
         ));
  if (live && m_l2_req_valid && probe_line >= 0 && probe_latency < 0 && m_l2_req_line == probe_line[49:0])
    probe_latency = cycle - probe_drive_cycle;
  req_prev_valid   = live && m_l2_req_valid;
  req_prev_taken   = live && m_l2_req_valid && m_l2_req_ready;
  req_prev_payload = payload;
endfunction

function automatic void sb_walk(bit id, bit [35:0] vpn, bit [15:0] asid);
  walks_seen++;
  evidence_walk(longint'(vpn));
  if (int'(asid) != cur_asid && !(old_context_open() && int'(asid) == prev_asid))
    fail($sformatf("walk for vpn 0x%0h with ASID %0d, current %0d", vpn, asid, cur_asid));
  if (!cur_xlat_en && cycle > xlat_change_cycle + 8) fail("walk with translation disabled");
  if (walk_live[!id] && walk_vpn[!id] == vpn) fail($sformatf("two walks for vpn 0x%0h", vpn));
  walk_live[id] = 1'b1;
  walk_vpn[id]  = vpn;
endfunction

// A waiting walk holds its ASID, and one waiting in the cycle of a switch is gone in the next.
function automatic void sb_walk_presented(bit live);
  bit [52:0] payload = {m_tlb_req_id, m_tlb_req_vpn, m_tlb_req_asid};
  bit waiting = live && walk_prev_valid && !walk_prev_taken && m_tlb_req_valid &&
      payload[52:16] == walk_prev_payload[52:16];
  if (waiting && payload[15:0] != walk_prev_payload[15:0])
    fail($sformatf(
         "walk for vpn 0x%0h changed its ASID from %0d to %0d while waiting",
         m_tlb_req_vpn,
         walk_prev_payload[15:0],
         m_tlb_req_asid
         ));
  if (waiting && cycle == switch_cycle + 1)
    fail($sformatf("walk for vpn 0x%0h still presented after the switch", m_tlb_req_vpn));
  if (live && m_tlb_req_valid && cycle > switch_cycle && int'(m_tlb_req_asid) == prev_asid &&
      prev_asid != cur_asid)
    fail($sformatf(
         "walk for vpn 0x%0h with the old ASID %0d presented %0d cycles after the switch",
         m_tlb_req_vpn,
         m_tlb_req_asid,
         cycle - switch_cycle
         ));
  walk_prev_valid   = live && m_tlb_req_valid;
  walk_prev_taken   = live && m_tlb_req_valid && m_tlb_req_ready;
  walk_prev_payload = payload;
endfunction

function automatic void sb_walk_done(bit id, bit [35:0] vpn, bit bogus);
  if (!bogus && walk_live[id] && walk_vpn[id] == vpn) walk_live[id] = 1'b0;
endfunction

// ready and valid outputs follow rst_n as it is now, because a transfer at the next edge
// would happen in reset
function automatic void monitor_reset_levels();
  if (!rst_n) begin
    if (m_l2_req_valid !== 1'b0 || m_tlb_req_valid !== 1'b0) fail("valid output not low in reset");
    if (m_l2_rsp_ready !== 1'b0 || m_tlb_rsp_ready !== 1'b0 || s_apb_pready !== 1'b0)
      fail("ready output not low in reset");
  end else if (m_l2_rsp_ready !== 1'b1 || m_tlb_rsp_ready !== 1'b1) begin
    fail("response ready not high outside reset");
  end
endfunction

// end of test

task automatic drain(int quiet_cycles = 400);
  int quiet = 0;
  while (quiet < quiet_cycles) begin
    tick();
    if (ret_q.size() == 0 && l2_outstanding() == 0 && tlb_outstanding() == 0 && !m_l2_req_valid &&
          !m_tlb_req_valid && fb_l1_q.size() == 0 && fb_l2_q.size() == 0)
      quiet++;
    else quiet = 0;
    if (quiet > 0 && quiet % 100 == 0) note_progress();
  end
endtask

string counter_name[`MPF_NUM_CNT] = '{
    "DROP_RECORD",
    "DROP_OB_EXPIRE",
    "DROP_OB_PURGE",
    "DROP_LINK_QUEUE",
    "OB_SUPERSEDED",
    "DROP_CHASE_FULL",
    "DROP_QUEUE_VREAD",
    "DROP_QUEUE_CHASE",
    "DROP_QUEUE_DIRECT",
    "DROP_QUEUE_STRIDE",
    "DROP_STALE",
    "DROP_DISABLED",
    "DROP_NONCANON",
    "DROP_NULL",
    "DROP_CROSS",
    "DROP_FAULT",
    "DROP_PERM",
    "DROP_MISSQ",
    "DROP_XLAT_OFF",
    "DROP_FILTER",
    "DROP_L2_ERR",
    "DROP_TIMEOUT",
    "DROP_RSP_UNMATCHED",
    "DROP_TLB_UNMATCHED",
    "DROP_TLB_STALE",
    "DROP_WITHDRAW",
    "DROP_ORT_FULL",
    "DROP_CHASE_EVT",
    "ISSUE_PF_L2",
    "ISSUE_PF_L1",
    "ISSUE_VREAD",
    "USEFUL_L1",
    "USEFUL_L2",
    "LOADS",
    "RECORDS",
    "OBS_RECOGNIZED",
    "LINKS_ALLOCATED",
    "RUNAHEAD",
    "HOPS",
    "WALKS",
    "DROP_FLIP",
    "DROP_VBUF_FULL",
    "CHASE_OFFWALK",
    "CHASE_CYCLE",
    "CHASE_LIFETIME"
};

function automatic void expect_eq(string what, longint seen, longint expected);
  if (seen != expected) fail($sformatf("%s: seen %0d, expected %0d", what, seen, expected));
endfunction

function automatic void expect_ge(string what, longint seen, longint bound);
  if (seen < bound) fail($sformatf("%s: seen %0d, expected at least %0d", what, seen, bound));
endfunction

function automatic void expect_le(string what, longint seen, longint bound);
  if (seen > bound) fail($sformatf("%s: seen %0d, expected at most %0d", what, seen, bound));
endfunction

function automatic longint candidate_drops();
  longint total = 0;
  int reasons[15] = '{
      `MPF_CNT_DROP_QUEUE_VREAD,
      `MPF_CNT_DROP_QUEUE_CHASE,
      `MPF_CNT_DROP_QUEUE_DIRECT,
      `MPF_CNT_DROP_QUEUE_STRIDE,
      `MPF_CNT_DROP_STALE,
      `MPF_CNT_DROP_DISABLED,
      `MPF_CNT_DROP_NONCANON,
      `MPF_CNT_DROP_NULL,
      `MPF_CNT_DROP_CROSS,
      `MPF_CNT_DROP_FAULT,
      `MPF_CNT_DROP_PERM,
      `MPF_CNT_DROP_MISSQ,
      `MPF_CNT_DROP_XLAT_OFF,
      `MPF_CNT_DROP_FILTER,
      `MPF_CNT_DROP_TLB_STALE
  };
  foreach (reasons[i]) total += counter_value[reasons[i]];
  return total + counter_value[`MPF_CNT_DROP_WITHDRAW] + counter_value[`MPF_CNT_DROP_ORT_FULL];
endfunction

function automatic longint model_missing();
  longint missing = 0;
  for (int s = 0; s < 4; s++)
  missing += mpf_model_stat(StatExpected + s) - mpf_model_stat(StatMatched + s);
  return missing;
endfunction

// drop accounting

longint drop_fates_checked = 0;

function automatic longint counter_sum(int indices[]);
  longint total = 0;
  foreach (indices[i]) total += counter_value[indices[i]];
  return total;
endfunction

// Every expected candidate issued or dropped with a counted reason. A lost link op forms no
// candidate, so it accounts for between the fewest and the most expected candidates that any
// model op of the test formed.
function automatic void check_drop_accounting(bit exact_training);
  longint missing = model_missing();
  longint drops = candidate_drops();
  longint optional = mpf_model_stat(StatOptional);
  longint link_lost = counter_value[`MPF_CNT_DROP_LINK_QUEUE];
  longint op_min = mpf_model_stat(StatOpCandMin);
  longint op_max = mpf_model_stat(StatOpCandMax);
  longint timing_drops;
  int timing[] = '{
      `MPF_CNT_DROP_QUEUE_VREAD,
      `MPF_CNT_DROP_QUEUE_CHASE,
      `MPF_CNT_DROP_QUEUE_DIRECT,
      `MPF_CNT_DROP_QUEUE_STRIDE,
      `MPF_CNT_DROP_STALE,
      `MPF_CNT_DROP_MISSQ,
      `MPF_CNT_DROP_TLB_STALE,
      `MPF_CNT_DROP_WITHDRAW,
      `MPF_CNT_DROP_LINK_QUEUE
  };
  int fate_counter[7] = '{
      -1,
      `MPF_CNT_DROP_DISABLED,
      `MPF_CNT_DROP_XLAT_OFF,
      `MPF_CNT_DROP_NONCANON,
      `MPF_CNT_DROP_NULL,
      `MPF_CNT_DROP_FAULT,
      `MPF_CNT_DROP_PERM
  };

  if (missing > drops + op_max * link_lost) begin
    fail($sformatf(
         "%0d expected candidates neither issued nor counted (drops %0d, %0d lost ops of %0d to %0d)",
         missing,
         drops,
         link_lost,
         op_min,
         op_max
         ));
    mpf_model_dump_missing(12);
  end
  if (drops + op_min * link_lost > missing + optional)
    fail($sformatf(
         "%0d candidate drops and %0d lost ops of at least %0d for %0d lost candidates (%0d optional)",
         drops,
         link_lost,
         op_min,
         missing,
         optional
         ));

  // Address, page and enable outcomes equal the model when nothing else can come first: no
  // allowed-only candidate, no event, no timing drop, no link disabled by the accuracy monitor
  // and no translation level change with candidates in flight.
  timing_drops = counter_sum(timing);
  drop_fates_checked = 0;
  if (optional == 0 && ctx_events == 0 && timing_drops == 0 && mpf_model_stat(
          StatXlatUnsure
      ) == 0 && counter_value[`MPF_CNT_DROP_DISABLED] == mpf_model_stat(
          StatFate + FateDisabled
      )) begin
    for (int f = FateDisabled; f <= FatePerm; f++) begin
      expect_eq({counter_name[fate_counter[f]], " against the model"},
                counter_value[fate_counter[f]], mpf_model_stat(StatFate + f));
      drop_fates_checked++;
    end
  end

  // training drops against the model
  if (exact_training) begin
    expect_eq("DROP_OB_EXPIRE", counter_value[`MPF_CNT_DROP_OB_EXPIRE], mpf_model_counter(
              `MPF_CNT_DROP_OB_EXPIRE));
    expect_eq("DROP_OB_PURGE", counter_value[`MPF_CNT_DROP_OB_PURGE], mpf_model_counter(
              `MPF_CNT_DROP_OB_PURGE));
    expect_eq("OB_SUPERSEDED", counter_value[`MPF_CNT_OB_SUPERSEDED], mpf_model_counter(
              `MPF_CNT_OB_SUPERSEDED));
  end
  $display(
      "RESULT %s: drop accounting: missing %0d, drops %0d, optional %0d, lost ops %0d (%0d to %0d candidates), outcome counters %s",
      test_name, missing, drops, optional, link_lost, op_min, op_max,
      drop_fates_checked > 0 ? "equal to the model" : "not compared");
endfunction

// Reads the counters and compares them with the model and the scoreboard. With exact_training
// the link counters must equal the model, which holds when no op or observation was lost.
task automatic check_end(bit exact_training = 1'b1);
  longint missing, drops, lost_ops;
  drain();
  read_counters();

  expect_eq("LOADS", counter_value[`MPF_CNT_LOADS], mpf_model_counter(`MPF_CNT_LOADS));
  expect_eq("RECORDS", counter_value[`MPF_CNT_RECORDS], mpf_model_counter(`MPF_CNT_RECORDS));
  expect_eq("DROP_RECORD", counter_value[`MPF_CNT_DROP_RECORD], mpf_model_counter(
            `MPF_CNT_DROP_RECORD));
  expect_eq("ISSUE_PF_L2", counter_value[`MPF_CNT_ISSUE_PF_L2], issued[`MPF_REQ_PF_L2]);
  expect_eq("ISSUE_PF_L1", counter_value[`MPF_CNT_ISSUE_PF_L1], issued[`MPF_REQ_PF_L1]);
  expect_eq("ISSUE_VREAD", counter_value[`MPF_CNT_ISSUE_VREAD], issued[`MPF_REQ_VREAD]);
  expect_eq("USEFUL_L1", counter_value[`MPF_CNT_USEFUL_L1], fb_l1_sent);
  expect_eq("USEFUL_L2", counter_value[`MPF_CNT_USEFUL_L2], fb_l2_sent);
  expect_eq("WALKS", counter_value[`MPF_CNT_WALKS], walks_seen);
  expect_ge("DROP_RSP_UNMATCHED, answers to no live read",
            counter_value[`MPF_CNT_DROP_RSP_UNMATCHED], l2_unmatched_due);
  expect_ge("DROP_TLB_UNMATCHED, answers to no live walk",
            counter_value[`MPF_CNT_DROP_TLB_UNMATCHED], tlb_unmatched_due);

  // a superseded observation is no loss, because the op would not have applied it
  lost_ops = counter_value[`MPF_CNT_DROP_LINK_QUEUE] + counter_value[`MPF_CNT_DROP_OB_EXPIRE] +
        mpf_model_counter(`MPF_CNT_DROP_OB_EXPIRE);
  if (exact_training && lost_ops == 0) begin
    expect_eq("OBS_RECOGNIZED", counter_value[`MPF_CNT_OBS_RECOGNIZED], mpf_model_counter(
              `MPF_CNT_OBS_RECOGNIZED));
    expect_eq("LINKS_ALLOCATED", counter_value[`MPF_CNT_LINKS_ALLOCATED], mpf_model_counter(
              `MPF_CNT_LINKS_ALLOCATED));
  end

  check_drop_accounting(exact_training && lost_ops == 0);

  need_check();

  begin
    string list = "";
    for (int i = 0; i < `MPF_NUM_CNT; i++)
    if (counter_value[i] != 0)
      list = {list, $sformatf(" %s=%0d", counter_name[i], counter_value[i])};
    $display("RESULT %s: counters%s", test_name, list);
  end
  $display(
      "RESULT %s: loads %0d records %0d issued l2 %0d l1 %0d vread %0d (expected %0d allowed %0d)",
      test_name, counter_value[`MPF_CNT_LOADS], counter_value[`MPF_CNT_RECORDS],
      issued[`MPF_REQ_PF_L2], issued[`MPF_REQ_PF_L1], issued[`MPF_REQ_VREAD], issued_expected,
      issued_allowed);
  missing = model_missing();
  drops   = candidate_drops();
  $display(
      "RESULT %s: model expected %0d missing %0d, counted drops %0d, walks %0d, recognized %0d/%0d",
      test_name, mpf_model_stat(StatExpected) + mpf_model_stat(StatExpected + 1) + mpf_model_stat(
      StatExpected + 2) + mpf_model_stat(StatExpected + 3), missing, drops, walks_seen,
      counter_value[`MPF_CNT_OBS_RECOGNIZED], mpf_model_counter(`MPF_CNT_OBS_RECOGNIZED));
endtask

function automatic void finish_test();
  if (test_done) return;
  test_done = 1'b1;
  if (errors == 0) $display("PASS %s", test_name);
  else $display("FAIL %s (%0d errors)", test_name, errors);
  $finish;
endfunction
