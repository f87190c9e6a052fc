// L2 model

typedef struct {
  bit [3:0] tag;
  bit [49:0] line;
  bit error;
  bit bogus;
  bit before_reset;
  int switch_mark;
  longint due;
  longint issued;
} l2_read_t;

l2_read_t l2_pending[$];
l2_read_t l2_current;
bit l2_presenting = 1'b0;
bit l2_taken = 1'b0;
longint l2_reads = 0;
longint l2_answers = 0;
longint l2_errors_sent = 0;
longint l2_bogus_sent = 0;
longint l2_late_sent = 0;
longint l2_prereset_sent = 0;
longint l2_unmatched_due = 0;

function automatic bit [511:0] l2_line_data(bit [49:0] line);
  bit [511:0] data;
  for (int w = 0; w < 8; w++) data[w*64+:64] = mpf_env_read64({8'h0, line, 6'h0} + 64'(w * 8));
  return data;
endfunction

function automatic void l2_inject_bogus(bit [3:0] tag, bit [49:0] line);
  l2_read_t rsp;
  rsp.tag = tag;
  rsp.line = line;
  rsp.error = 1'b0;
  rsp.bogus = 1'b1;
  rsp.before_reset = 1'b0;
  rsp.switch_mark = 0;
  rsp.due = cycle;
  rsp.issued = cycle;
  l2_pending.push_back(rsp);
endfunction

// A tag is held from the edge that accepts its read up to the edge that takes its answer,
// including an answer presented now, so a read in the cycle of its tag's answer is a reuse.
function automatic void l2_check_tag(bit [3:0] tag);
  foreach (l2_pending[i])
  if (!l2_pending[i].bogus && l2_pending[i].tag == tag)
    fail($sformatf(
         "L2: read tag %0d sent while the L2 holds its read of line 0x%0h accepted @%0d%s",
         tag,
         l2_pending[i].line,
         l2_pending[i].issued - 1,
         l2_pending[i].before_reset ? " before the reset" : ""
         ));
  if (l2_presenting && !l2_current.bogus && l2_current.tag == tag)
    fail($sformatf(
         "L2: read tag %0d sent while the L2 presents the answer to its read of line 0x%0h",
         tag,
         l2_current.line
         ));
endfunction

function automatic void drive_l2();
  m_l2_req_ready = !l2_hold && rnd(100) < l2_ready_pct;

  if (l2_taken) begin
    l2_presenting = 1'b0;
    l2_taken = 1'b0;
  end
  if (!l2_presenting) begin
    int due[$];
    for (int i = 0; i < l2_pending.size(); i++) if (l2_pending[i].due <= cycle) due.push_back(i);
    if (due.size() > 0) begin
      int pick = due[rnd(due.size())];
      l2_current = l2_pending[pick];
      l2_pending.delete(pick);
      l2_presenting = 1'b1;
    end
  end
  m_l2_rsp_valid = l2_presenting;
  m_l2_rsp_tag   = l2_presenting ? l2_current.tag : 4'h0;
  m_l2_rsp_line  = l2_presenting ? l2_current.line : 50'h0;
  m_l2_rsp_error = l2_presenting && l2_current.error;
  m_l2_rsp_data  = l2_presenting && !l2_current.error ? l2_line_data(l2_current.line) : '0;
endfunction

function automatic void monitor_l2(bit live);
  if (live && m_l2_req_valid && m_l2_req_ready) begin
    note_progress();
    sb_l2_request(m_l2_req_type, m_l2_req_line, m_l2_req_tag, m_l2_req_pf_id);
    mpf_acc_issue(cycle, int'(m_l2_req_type), int'(m_l2_req_pf_id));
    timing_block_request(m_l2_req_type, m_l2_req_line);
    need_request(m_l2_req_type, m_l2_req_line, m_l2_req_pf_id);
    if (m_l2_req_type == `MPF_REQ_VREAD) begin
      l2_read_t rd;
      l2_check_tag(m_l2_req_tag);
      rd.tag = m_l2_req_tag;
      rd.line = m_l2_req_line;
      rd.error = rnd(100) < l2_err_pct;
      rd.bogus = 1'b0;
      rd.before_reset = 1'b0;
      rd.switch_mark = switches_before(cycle);
      rd.due = cycle + 1 + longint'(l2_lat_min + int'(rnd(l2_lat_max - l2_lat_min + 1)));
      rd.issued = cycle + 1;
      l2_reads++;
      l2_pending.push_back(rd);
    end
  end
  sb_l2_payload(live);
  need_expire(1'b0);

  if (live && m_l2_rsp_valid && m_l2_rsp_ready) begin
    note_progress();
    l2_taken = 1'b1;
    if (l2_current.bogus) l2_bogus_sent++;
    else l2_answers++;
    if (l2_current.error) l2_errors_sent++;
    if (l2_current.before_reset) l2_prereset_sent++;
    // an answer to a read from before a reset or a switch matches no live read
    if (l2_current.bogus || l2_current.before_reset || switches_before(
            cycle
        ) > l2_current.switch_mark)
      l2_unmatched_due++;
    if (!l2_current.bogus && !l2_current.error && !l2_current.before_reset)
      need_returned(longint'(l2_current.line));
    if (!l2_current.bogus && l2_current.error && !l2_current.before_reset)
      need_error_answer(longint'(l2_current.line));
    if (!l2_current.bogus && (l2_current.before_reset ||
          (l2_current.issued <= switch_cycle + 2 && cycle > switch_cycle)))
      l2_late_sent++;
  end
endfunction

function automatic void l2_mark_reset();
  for (int i = 0; i < l2_pending.size(); i++) l2_pending[i].before_reset = 1'b1;
  if (l2_presenting) l2_current.before_reset = 1'b1;
endfunction

function automatic int l2_outstanding();
  return l2_pending.size() + int'(l2_presenting);
endfunction
