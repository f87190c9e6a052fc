// L2 TLB model

typedef struct {
  bit id;
  bit [35:0] vpn;
  bit [15:0] asid;
  bit bogus;
  bit before_reset;
  int switch_mark;
  int flush_mark;
  bit table_read;
  longint ppn;
  int flags;
  longint due;
  longint issued;
} walk_t;

walk_t tlb_pending[$];
walk_t tlb_current;
bit tlb_presenting = 1'b0;
bit tlb_taken = 1'b0;
longint tlb_walks = 0;
longint tlb_answers = 0;
longint tlb_faults_sent = 0;
longint tlb_bogus_sent = 0;
longint tlb_prereset_sent = 0;
longint tlb_unmatched_due = 0;
// the page table is read when a walk is accepted rather than when it is answered
bit tlb_read_at_accept = 1'b0;

function automatic void tlb_mark_reset();
  for (int i = 0; i < tlb_pending.size(); i++) tlb_pending[i].before_reset = 1'b1;
  if (tlb_presenting) tlb_current.before_reset = 1'b1;
endfunction

function automatic void tlb_inject_bogus(bit id, bit [35:0] vpn, bit [15:0] asid);
  walk_t rsp;
  rsp.id = id;
  rsp.vpn = vpn;
  rsp.asid = asid;
  rsp.bogus = 1'b1;
  rsp.before_reset = 1'b0;
  rsp.switch_mark = 0;
  rsp.flush_mark = 0;
  rsp.table_read = 1'b0;
  rsp.due = cycle;
  rsp.issued = cycle;
  tlb_pending.push_back(rsp);
endfunction

function automatic void drive_tlb();
  longint ppn;
  int flags;
  m_tlb_req_ready = !tlb_hold && rnd(100) < tlb_ready_pct;

  if (tlb_taken) begin
    tlb_presenting = 1'b0;
    tlb_taken = 1'b0;
  end
  if (!tlb_presenting) begin
    int due[$];
    for (int i = 0; i < tlb_pending.size(); i++) if (tlb_pending[i].due <= cycle) due.push_back(i);
    if (due.size() > 0 && !tlb_hold) begin
      int pick = due[rnd(due.size())];
      tlb_current = tlb_pending[pick];
      tlb_pending.delete(pick);
      tlb_presenting = 1'b1;
    end
  end
  flags = PageFault;
  ppn   = 0;
  if (tlb_presenting && tlb_current.table_read) begin
    ppn   = tlb_current.ppn;
    flags = tlb_current.flags;
  end else if (tlb_presenting) begin
    void'(mpf_env_walk(int'(tlb_current.asid), longint'(tlb_current.vpn), ppn, flags));
  end
  m_tlb_rsp_valid = tlb_presenting;
  m_tlb_rsp_id = tlb_presenting && tlb_current.id;
  m_tlb_rsp_vpn = tlb_presenting ? tlb_current.vpn : 36'h0;
  m_tlb_rsp_asid = tlb_presenting ? tlb_current.asid : 16'h0;
  m_tlb_rsp_fault = tlb_presenting && (flags & PageFault) != 0;
  m_tlb_rsp_ppn = tlb_presenting && (flags & PageFault) == 0 ? ppn[43:0] : 44'h0;
  m_tlb_rsp_r = tlb_presenting && (flags & PageR) != 0;
  m_tlb_rsp_x = tlb_presenting && (flags & PageX) != 0;
  m_tlb_rsp_u = tlb_presenting && (flags & PageU) != 0;
  m_tlb_rsp_cacheable = tlb_presenting && (flags & PageC) != 0;
endfunction

// An id is held from the edge that accepts its walk up to the edge that takes its answer.
function automatic void tlb_check_id(bit id);
  foreach (tlb_pending[i])
  if (!tlb_pending[i].bogus && tlb_pending[i].id == id)
    fail($sformatf(
         "L2 TLB: walk id %0d sent while the L2 TLB holds its walk of vpn 0x%0h accepted @%0d%s",
         id,
         tlb_pending[i].vpn,
         tlb_pending[i].issued - 1,
         tlb_pending[i].before_reset ? " before the reset" : ""
         ));
  if (tlb_presenting && !tlb_current.bogus && tlb_current.id == id)
    fail($sformatf(
         "L2 TLB: walk id %0d sent while the L2 TLB presents the answer to its walk of vpn 0x%0h",
         id,
         tlb_current.vpn
         ));
endfunction

function automatic void monitor_tlb(bit live);
  sb_walk_presented(live);
  if (live && m_tlb_req_valid && m_tlb_req_ready) begin
    walk_t walk;
    note_progress();
    tlb_check_id(m_tlb_req_id);
    sb_walk(m_tlb_req_id, m_tlb_req_vpn, m_tlb_req_asid);
    walk.id = m_tlb_req_id;
    walk.vpn = m_tlb_req_vpn;
    walk.asid = m_tlb_req_asid;
    walk.bogus = 1'b0;
    walk.before_reset = 1'b0;
    walk.switch_mark = switches_before(cycle);
    walk.flush_mark = flushes;
    walk.table_read = tlb_read_at_accept;
    walk.ppn = 0;
    walk.flags = PageFault;
    if (tlb_read_at_accept)
      void'(mpf_env_walk(int'(m_tlb_req_asid), longint'(m_tlb_req_vpn), walk.ppn, walk.flags));
    walk.due = cycle + 1 + longint'(tlb_lat_min + int'(rnd(tlb_lat_max - tlb_lat_min + 1)));
    walk.issued = cycle + 1;
    tlb_walks++;
    tlb_pending.push_back(walk);
  end
  if (live && m_tlb_rsp_valid && m_tlb_rsp_ready) begin
    note_progress();
    tlb_taken = 1'b1;
    if (tlb_current.bogus) tlb_bogus_sent++;
    else tlb_answers++;
    if (m_tlb_rsp_fault && !tlb_current.bogus && !tlb_current.before_reset) tlb_faults_sent++;
    if (tlb_current.before_reset) tlb_prereset_sent++;
    // a walk from before a reset, a switch or a flush belongs to no live walk
    if (tlb_current.bogus || tlb_current.before_reset || switches_before(
            cycle
        ) > tlb_current.switch_mark || flushes > tlb_current.flush_mark)
      tlb_unmatched_due++;
    sb_walk_done(tlb_current.id, tlb_current.vpn, tlb_current.bogus);
  end
endfunction

function automatic int tlb_outstanding();
  return tlb_pending.size() + int'(tlb_presenting);
endfunction
