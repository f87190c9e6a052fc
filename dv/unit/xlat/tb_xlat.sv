`include "mpf_defs.vh"

module tb_xlat;

  localparam int LANES = `MPF_REC_LANES;
  localparam int NUM_CNT = `MPF_NUM_CNT;
  localparam int READS = 256;

  // outcome of the reference checks
  typedef enum int {
    OUT_FWD,
    OUT_STALE,
    OUT_DISABLED,
    OUT_XLAT_OFF,
    OUT_NONCANON,
    OUT_NULL,
    OUT_CROSS,
    OUT_FAULT,
    OUT_PERM
  } outcome_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_por_n = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic ctrl_en, ctrl_stride_en, ctrl_direct_en, ctrl_chase_en, ctrl_l1_en;
  logic s_ctx_switch;
  logic [`MPF_GEN_W-1:0] ctx_gen;
  logic [`MPF_ASID_W-1:0] s_ctx_asid;
  logic s_ctx_xlat_en, s_ctx_flush;
  logic m_flush;
  logic [`MPF_TGEN_W-1:0] m_tgen;

  logic s_vread_valid;
  logic [`MPF_VA_W-1:0] s_vread_va;
  logic s_vread_va_ok;
  logic [2:0] s_vread_funct3;
  logic [`MPF_CHASE_IDX_W-1:0] s_vread_owner;
  logic [`MPF_CHASE_GEN_W-1:0] s_vread_owner_gen;
  logic [`MPF_GEN_W-1:0] s_vread_gen;

  logic s_chase_valid;
  logic [`MPF_VA_W-1:0] s_chase_va;
  logic s_chase_va_ok;
  logic [`MPF_PF_ID_W-1:0] s_chase_pf_id;
  logic [`MPF_GEN_W-1:0] s_chase_gen;

  logic [LANES-1:0] s_direct_valid;
  logic [LANES*`MPF_VA_W-1:0] s_direct_va;
  logic [LANES-1:0] s_direct_va_ok;
  logic [LANES-1:0] s_direct_canon;
  logic [LANES-1:0] s_direct_null;
  logic [LANES*`MPF_PF_ID_W-1:0] s_direct_pf_id;
  logic [LANES*`MPF_GEN_W-1:0] s_direct_gen;

  logic s_stride_valid;
  logic [`MPF_VA_W-1:0] s_stride_va;
  logic s_stride_va_ok;
  logic [`MPF_PF_ID_W-1:0] s_stride_pf_id;
  logic [`MPF_GEN_W-1:0] s_stride_gen;

  logic [`MPF_PF_ID_W-1:0] m_dis_pf_id;
  logic s_dis_disabled;

  logic m_tlb_req_valid, m_tlb_req_ready;
  logic [`MPF_TLB_ID_W-1:0] m_tlb_req_id;
  logic [`MPF_VPN_W-1:0] m_tlb_req_vpn;
  logic [`MPF_ASID_W-1:0] m_tlb_req_asid;
  logic m_tlb_rsp_valid, m_tlb_rsp_ready;
  logic [`MPF_TLB_ID_W-1:0] m_tlb_rsp_id;
  logic [`MPF_VPN_W-1:0] m_tlb_rsp_vpn;
  logic [`MPF_ASID_W-1:0] m_tlb_rsp_asid;
  logic [`MPF_PPN_W-1:0] m_tlb_rsp_ppn;
  logic m_tlb_rsp_fault, m_tlb_rsp_r, m_tlb_rsp_x, m_tlb_rsp_u, m_tlb_rsp_cacheable;

  logic m_xreq_valid, m_xreq_ready;
  logic [`MPF_REQ_TYPE_W-1:0] m_xreq_type;
  logic [`MPF_PA_LINE_W-1:0] m_xreq_pa_line;
  logic [`MPF_VA_LINE_W-1:0] m_xreq_va_line;
  logic [2:0] m_xreq_word;
  logic [`MPF_PF_ID_W-1:0] m_xreq_pf_id;
  logic [`MPF_GEN_W-1:0] m_xreq_gen;
  logic [`MPF_TGEN_W-1:0] m_xreq_tgen;
  logic [`MPF_CHASE_IDX_W-1:0] m_xreq_owner;
  logic [`MPF_CHASE_GEN_W-1:0] m_xreq_owner_gen;

  logic m_xnote_valid;
  logic [`MPF_CHASE_IDX_W-1:0] m_xnote_owner;
  logic [`MPF_CHASE_GEN_W-1:0] m_xnote_owner_gen;
  logic [`MPF_NOTE_W-1:0] m_xnote_reason;

  logic [NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc;

  mpf_xlat u_dut (.*);

  // link disable answer of the accuracy monitor
  assign s_dis_disabled = m_dis_pf_id[`MPF_PF_ID_LINK_BIT] && (m_dis_pf_id[3:0] == 4'ha);

  // reference page tables: one per ASID and TLB epoch
  function automatic logic [63:0] mix(input logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [63:0] pte(input int asid, input int epoch, input logic [35:0] vpn);
    return mix({asid[15:0], epoch[11:0], vpn});
  endfunction

  function automatic logic pt_fault(input int asid, input int epoch, input logic [35:0] vpn);
    logic [63:0] h = pte(asid, epoch, vpn);
    return h[63:60] == 4'd0;
  endfunction

  function automatic logic [3:0] pt_rxuc(input int asid, input int epoch, input logic [35:0] vpn);
    logic [63:0] h = pte(asid, epoch, vpn);
    case (h[59:56])
      4'd1: return 4'b0111;  // no R
      4'd2: return 4'b1101;  // no U
      4'd3: return 4'b1110;  // not cacheable
      4'd4: return 4'b1011;  // no X, still permitted
      default: return 4'b1111;
    endcase
  endfunction

  function automatic logic [43:0] pt_ppn(input int asid, input int epoch, input logic [35:0] vpn);
    logic [63:0] h = pte(asid, epoch, vpn);
    return h[43:0];
  endfunction

  // test state
  int cur_asid;
  int epoch;
  int asid_of_gen[1<<`MPF_GEN_W];
  longint cnt_total[NUM_CNT];
  int errors;
  int passed;
  int failed;
  int cycle;

  // candidate bookkeeping
  int injected[string];
  int expect_fwd[string];
  int expect_reason[outcome_t];
  int n_injected;
  int n_forwarded;
  int n_expect_fwd;
  bit strict;
  bit overload;
  bit vread_pending[READS];
  outcome_t vread_expect[READS];
  int n_vread_switched;
  string fwd_order[$];
  bit record_order;

  // stimulus knobs
  int rate_vread, rate_chase, rate_direct, rate_stride;
  int xreq_ready_pct, tlb_ready_pct;
  int tlb_lat_min, tlb_lat_span;
  int garbage_pct;
  int bad_pct;
  int n_vpns;
  int vpn_base;
  logic [35:0] vpn_pool[32];

  // tlb model
  typedef struct {
    logic [`MPF_TLB_ID_W-1:0] id;
    logic [35:0] vpn;
    logic [15:0] asid;
    int epoch;
    int due;
  } walk_t;
  walk_t walks[$];
  int walks_accepted;
  bit last_req_valid;
  bit last_req_ready;
  bit last_switch;
  int garbage_sent;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  function automatic outcome_t reference(input int src, input logic [63:0] va, input logic va_ok,
                                         input logic [2:0] funct3, input logic [11:0] pf_id,
                                         input logic [`MPF_GEN_W-1:0] gen);
    logic [35:0] vpn;
    logic [3:0] rxuc;
    logic canon;
    int size;
    vpn = va[47:12];
    if (gen != ctx_gen || s_ctx_switch) return OUT_STALE;
    if (!ctrl_en) return OUT_DISABLED;
    if ((src <= 1) && !ctrl_chase_en) return OUT_DISABLED;
    if ((src == 2) && !ctrl_direct_en) return OUT_DISABLED;
    if ((src == 3) && !ctrl_stride_en) return OUT_DISABLED;
    if ((src == 1 || src == 2) && pf_id[11] && pf_id[3:0] == 4'ha) return OUT_DISABLED;
    if (!s_ctx_xlat_en) return OUT_XLAT_OFF;
    canon = va_ok && (va[63:47] == '0 || va[63:47] == '1);
    if (!canon) return OUT_NONCANON;
    if (vpn == 0) return OUT_NULL;
    size = 1 << funct3[1:0];
    if (src == 0 && int'(va[2:0]) + size > 8) return OUT_CROSS;
    if (pt_fault(cur_asid, epoch, vpn)) return OUT_FAULT;
    rxuc = pt_rxuc(cur_asid, epoch, vpn);
    if (!(rxuc[3] && rxuc[1] && rxuc[0])) return OUT_PERM;
    return OUT_FWD;
  endfunction

  function automatic string key(input logic [1:0] rtype, input logic [63:0] va,
                                input logic [11:0] pf_id, input logic [7:0] read_id,
                                input logic [`MPF_GEN_W-1:0] gen);
    return $sformatf("%0d:%h:%h:%h:%h", rtype, va[63:3], pf_id, read_id, gen);
  endfunction

  // random address: pool page, null page, non-canonical, high half
  function automatic void random_va(output logic [63:0] va, output logic va_ok);
    int r = $urandom_range(99);
    logic [35:0] vpn = vpn_pool[$urandom_range(n_vpns-1)];
    va = {{16{vpn[35]}}, vpn, 12'($urandom)};
    va_ok = 1'b1;
    if (r < bad_pct / 3) begin
      va[47:12] = '0;
    end else if (r < 2 * bad_pct / 3) begin
      va[63:48] = 16'($urandom) | 16'h0100;
      va[63] = ~va[47];
    end else if (r < bad_pct) begin
      va_ok = 1'b0;
    end
  endfunction

  function automatic int free_read_id();
    int start = $urandom_range(READS - 1);
    for (int i = 0; i < READS; i++) begin
      if (!vread_pending[(start+i)%READS]) return (start + i) % READS;
    end
    return -1;
  endfunction

  task automatic note_injection(input int src, input logic [63:0] va, input logic va_ok,
                                input logic [2:0] funct3, input logic [11:0] pf_id,
                                input logic [7:0] read_id, input logic [`MPF_GEN_W-1:0] gen);
    outcome_t o;
    logic [1:0] rtype;
    string k;
    o = reference(src, va, va_ok, funct3, pf_id, gen);
    rtype = (src == 0) ? `MPF_REQ_VREAD : (src == 2 && ctrl_l1_en) ? `MPF_REQ_PF_L1 :
        `MPF_REQ_PF_L2;
    k = key(rtype, va, (src == 0) ? 12'd0 : pf_id, (src == 0) ? read_id : 8'd0, gen);
    n_injected++;
    if (!injected.exists(k)) injected[k] = 0;
    injected[k]++;
    if (o == OUT_FWD) begin
      if (!expect_fwd.exists(k)) expect_fwd[k] = 0;
      expect_fwd[k]++;
      n_expect_fwd++;
    end else begin
      if (!expect_reason.exists(o)) expect_reason[o] = 0;
      expect_reason[o]++;
    end
    if (src == 0 && gen == ctx_gen && !s_ctx_switch) begin
      vread_pending[read_id] = 1'b1;
      vread_expect[read_id]  = o;
    end
  endtask

  task automatic idle_inputs();
    s_vread_valid  = 1'b0;
    s_chase_valid  = 1'b0;
    s_direct_valid = '0;
    s_stride_valid = 1'b0;
  endtask

  // one cycle of random candidates
  task automatic drive_random(input int stale_pct);
    logic [63:0] va;
    logic ok;
    logic [`MPF_GEN_W-1:0] gen;
    int id;
    idle_inputs();
    gen = ($urandom_range(99) < stale_pct) ? ctx_gen - 1'b1 : ctx_gen;
    if ($urandom_range(99) < rate_vread) begin
      id = free_read_id();
      if (id >= 0) begin
        random_va(va, ok);
        s_vread_valid = 1'b1;
        s_vread_va = va;
        s_vread_va_ok = ok;
        s_vread_funct3 = 3'($urandom_range(6));
        s_vread_owner = id[7:3];
        s_vread_owner_gen = id[2:0];
        s_vread_gen = gen;
        note_injection(0, va, ok, s_vread_funct3, 12'd0, id[7:0], gen);
      end
    end
    if ($urandom_range(99) < rate_chase) begin
      random_va(va, ok);
      s_chase_valid = 1'b1;
      s_chase_va = va;
      s_chase_va_ok = ok;
      s_chase_pf_id = 12'($urandom);
      s_chase_gen = gen;
      note_injection(1, va, ok, 3'd0, s_chase_pf_id, 8'd0, gen);
    end
    for (int l = 0; l < LANES; l++) begin
      if ($urandom_range(99) < rate_direct) begin
        random_va(va, ok);
        s_direct_valid[l] = 1'b1;
        s_direct_va[l*64+:64] = va;
        s_direct_va_ok[l] = ok;
        s_direct_canon[l] = va[63:47] == '0 || va[63:47] == '1;
        s_direct_null[l] = va[47:12] == '0;
        s_direct_pf_id[l*12+:12] = {1'b1, 11'($urandom)};
        s_direct_gen[l*`MPF_GEN_W+:`MPF_GEN_W] = gen;
        note_injection(2, va, ok, 3'd0, s_direct_pf_id[l*12+:12], 8'd0, gen);
      end
    end
    if ($urandom_range(99) < rate_stride) begin
      random_va(va, ok);
      s_stride_valid = 1'b1;
      s_stride_va = va;
      s_stride_va_ok = ok;
      s_stride_pf_id = {1'b0, 11'($urandom)};
      s_stride_gen = gen;
      note_injection(3, va, ok, 3'd0, s_stride_pf_id, 8'd0, gen);
    end
  endtask

  // tlb model: answers every accepted walk after a random delay, in any order
  task automatic drive_tlb();
    int pick;
    m_tlb_rsp_valid = 1'b0;
    m_tlb_req_ready = ($urandom_range(99) < tlb_ready_pct);
    pick = -1;
    for (int i = 0; i < walks.size(); i++) begin
      if (rst_n && walks[i].due <= cycle && (pick < 0 || $urandom_range(1) == 0)) pick = i;
    end
    if (pick >= 0) begin
      walk_t w = walks[pick];
      logic [3:0] rxuc = pt_rxuc(w.asid, w.epoch, w.vpn);
      walks.delete(pick);
      m_tlb_rsp_valid = 1'b1;
      m_tlb_rsp_id = w.id;
      m_tlb_rsp_vpn = w.vpn;
      m_tlb_rsp_asid = w.asid;
      m_tlb_rsp_fault = pt_fault(w.asid, w.epoch, w.vpn);
      m_tlb_rsp_ppn = pt_ppn(w.asid, w.epoch, w.vpn);
      {m_tlb_rsp_r, m_tlb_rsp_x, m_tlb_rsp_u, m_tlb_rsp_cacheable} = rxuc;
    end else if (rst_n && $urandom_range(999) < garbage_pct) begin
      m_tlb_rsp_valid = 1'b1;
      m_tlb_rsp_id = 1'($urandom);
      m_tlb_rsp_vpn = 36'($urandom);
      m_tlb_rsp_asid = 16'(cur_asid);
      m_tlb_rsp_fault = 1'b0;
      m_tlb_rsp_ppn = 44'($urandom);
      {m_tlb_rsp_r, m_tlb_rsp_x, m_tlb_rsp_u, m_tlb_rsp_cacheable} = 4'b1111;
      garbage_sent++;
    end
  endtask

  // observe everything that happens at the coming edge
  task automatic observe();
    string k;
    logic [63:0] va;
    logic [35:0] vpn;
    logic [3:0] rxuc;
    int id;
    int asid;
    for (int c = 0; c < NUM_CNT; c++) cnt_total[c] += m_cnt_inc[c*3+:3];
    if (m_tlb_req_valid && m_tlb_req_ready) begin
      walk_t w;
      foreach (walks[i]) begin
        if (walks[i].id == m_tlb_req_id)
          fail($sformatf("walk sent on id %0d, still held", m_tlb_req_id));
        if (walks[i].vpn == m_tlb_req_vpn) fail("two walks to one page outstanding");
      end
      w.id = m_tlb_req_id;
      w.vpn = m_tlb_req_vpn;
      w.asid = m_tlb_req_asid;
      w.epoch = epoch;
      w.due = cycle + tlb_lat_min + $urandom_range(tlb_lat_span);
      walks.push_back(w);
      walks_accepted++;
    end
    // a walk carries the ASID of the cycle in which it is first shown, and none is first
    // shown in a switch cycle or shown at all in the cycle after it
    if (m_tlb_req_valid && !(last_req_valid && !last_req_ready)) begin
      if (m_tlb_req_asid != 16'(cur_asid)) fail("walk shown with another ASID");
      if (s_ctx_switch) fail("walk first shown in a switch cycle");
    end
    if (m_tlb_req_valid && last_switch) fail("walk shown in the cycle after a switch");
    if (m_xreq_valid && s_ctx_switch) fail("request offered in a switch cycle");
    last_req_valid = m_tlb_req_valid;
    last_req_ready = m_tlb_req_ready;
    last_switch = s_ctx_switch;
    if (m_xreq_valid && m_xreq_ready) begin
      n_forwarded++;
      va = {m_xreq_va_line, m_xreq_word, 3'b000};
      vpn = va[47:12];
      id = {m_xreq_owner, m_xreq_owner_gen};
      k = key(
          m_xreq_type,
          va,
          m_xreq_pf_id,
          (m_xreq_type == `MPF_REQ_VREAD) ? id[7:0] : 8'd0,
          m_xreq_gen
      );
      if (record_order) fwd_order.push_back(k);
      if (!injected.exists(k) || injected[k] == 0) fail($sformatf("request never injected %s", k));
      else injected[k]--;
      if (strict) begin
        if (!expect_fwd.exists(k) || expect_fwd[k] == 0)
          fail($sformatf("request the reference drops %s", k));
        else expect_fwd[k]--;
      end
      if (m_xreq_gen != ctx_gen) fail("old generation forwarded");
      asid = asid_of_gen[m_xreq_gen];
      if (pt_fault(asid, epoch, vpn)) fail("forwarded a faulting page");
      rxuc = pt_rxuc(asid, epoch, vpn);
      if (!(rxuc[3] && rxuc[1] && rxuc[0])) fail("forwarded a page without permission");
      if (m_xreq_pa_line != {pt_ppn(asid, epoch, vpn), va[11:6]})
        fail($sformatf("wrong physical line for vpn %h", vpn));
      if (m_xreq_type == `MPF_REQ_VREAD) begin
        if (!vread_pending[id]) fail("value read forwarded twice");
        vread_pending[id] = 1'b0;
      end
    end
    // a notice leaving in the switch cycle belongs to the old context
    if (m_xnote_valid && !s_ctx_switch) begin
      id = {m_xnote_owner, m_xnote_owner_gen};
      if (!vread_pending[id]) fail($sformatf("notice for a read not pending %0d", id));
      else if (strict && !(overload && m_xnote_reason == `MPF_NOTE_OTHER)) begin
        case (vread_expect[id])
          OUT_NONCANON: if (m_xnote_reason != `MPF_NOTE_NONCANON) fail("notice reason noncanon");
          OUT_NULL: if (m_xnote_reason != `MPF_NOTE_NULL) fail("notice reason null");
          OUT_CROSS: if (m_xnote_reason != `MPF_NOTE_CROSS) fail("notice reason cross");
          OUT_FAULT: if (m_xnote_reason != `MPF_NOTE_FAULT) fail("notice reason fault");
          OUT_PERM: if (m_xnote_reason != `MPF_NOTE_PERM) fail("notice reason perm");
          OUT_FWD: fail("notice for a read the reference forwards");
          default: if (m_xnote_reason != `MPF_NOTE_OTHER) fail("notice reason other");
        endcase
      end
      vread_pending[id] = 1'b0;
    end
  endtask

  // one clock: drive at +1, observe before the edge
  task automatic step();
    #4;
    observe();
    @(posedge clk);
    cycle++;
    if (s_ctx_flush) epoch++;
    if (s_ctx_switch) ctx_gen++;
    #1;
  endtask

  // the port event: the new ASID from this cycle, the new generation from the next
  task automatic context_switch();
    cur_asid = (cur_asid + 7) & 16'hffff;
    s_ctx_asid = 16'(cur_asid);
    asid_of_gen[ctx_gen+1'b1] = cur_asid;
    s_ctx_switch = 1'b1;
    for (int i = 0; i < READS; i++) begin
      if (vread_pending[i]) n_vread_switched++;
      vread_pending[i] = 1'b0;
    end
  endtask

  task automatic reset_counts();
    foreach (cnt_total[c]) cnt_total[c] = 0;
    injected.delete();
    expect_fwd.delete();
    expect_reason.delete();
    n_injected = 0;
    n_forwarded = 0;
    n_expect_fwd = 0;
    n_vread_switched = 0;
    walks_accepted = 0;
    garbage_sent = 0;
    fwd_order.delete();
    record_order = 0;
    errors = 0;
  endtask

  task automatic drain(input int cycles);
    idle_inputs();
    m_xreq_ready = 1'b1;
    repeat (cycles) begin
      s_ctx_switch  = 1'b0;
      s_ctx_flush   = 1'b0;
      tlb_ready_pct = 100;
      drive_tlb();
      step();
    end
  endtask

  function automatic longint drops();
    longint sum = 0;
    for (int c = `MPF_CNT_DROP_QUEUE_VREAD; c <= `MPF_CNT_DROP_TLB_STALE; c++) begin
      if (c != `MPF_CNT_DROP_TLB_UNMATCHED && c != `MPF_CNT_DROP_FILTER &&
          c != `MPF_CNT_DROP_L2_ERR && c != `MPF_CNT_DROP_TIMEOUT &&
          c != `MPF_CNT_DROP_RSP_UNMATCHED)
        sum += cnt_total[c];
    end
    return sum;
  endfunction

  function automatic int reason_count(input outcome_t o);
    return expect_reason.exists(o) ? expect_reason[o] : 0;
  endfunction

  // every candidate is forwarded or counted once, and every read is answered
  task automatic check_balance();
    if (longint'(n_injected) != longint'(n_forwarded) + drops())
      fail($sformatf(
           "balance: %0d injected, %0d forwarded, %0d dropped", n_injected, n_forwarded, drops()));
    for (int i = 0; i < READS; i++) begin
      if (vread_pending[i]) fail($sformatf("value read %0d never answered", i));
    end
    if (walks.size() != 0) fail("walks left in the model");
    if (cnt_total[`MPF_CNT_WALKS] != walks_accepted) fail("walk count");
    if (cnt_total[`MPF_CNT_DROP_TLB_UNMATCHED] < garbage_sent) fail("unmatched walk answers");
  endtask

  // without events or overload, the counters equal the reference reasons
  task automatic check_exact();
    int timing;
    timing = int'(cnt_total[`MPF_CNT_DROP_QUEUE_VREAD] + cnt_total[`MPF_CNT_DROP_QUEUE_CHASE] +
                  cnt_total[`MPF_CNT_DROP_QUEUE_DIRECT] + cnt_total[`MPF_CNT_DROP_QUEUE_STRIDE] +
                  cnt_total[`MPF_CNT_DROP_MISSQ]);
    if (timing != 0)
      fail($sformatf(
           "unexpected drops: queues %0d %0d %0d %0d, miss queue %0d",
           cnt_total[`MPF_CNT_DROP_QUEUE_VREAD],
           cnt_total[`MPF_CNT_DROP_QUEUE_CHASE],
           cnt_total[`MPF_CNT_DROP_QUEUE_DIRECT],
           cnt_total[`MPF_CNT_DROP_QUEUE_STRIDE],
           cnt_total[`MPF_CNT_DROP_MISSQ]
           ));
    if (n_forwarded != n_expect_fwd)
      fail($sformatf("forwarded %0d, reference %0d", n_forwarded, n_expect_fwd));
    if (cnt_total[`MPF_CNT_DROP_STALE] != reason_count(OUT_STALE)) fail("DROP_STALE");
    if (cnt_total[`MPF_CNT_DROP_DISABLED] != reason_count(OUT_DISABLED)) fail("DROP_DISABLED");
    if (cnt_total[`MPF_CNT_DROP_XLAT_OFF] != reason_count(OUT_XLAT_OFF)) fail("DROP_XLAT_OFF");
    if (cnt_total[`MPF_CNT_DROP_NONCANON] != reason_count(OUT_NONCANON)) fail("DROP_NONCANON");
    if (cnt_total[`MPF_CNT_DROP_NULL] != reason_count(OUT_NULL)) fail("DROP_NULL");
    if (cnt_total[`MPF_CNT_DROP_CROSS] != reason_count(OUT_CROSS)) fail("DROP_CROSS");
    if (cnt_total[`MPF_CNT_DROP_FAULT] != reason_count(OUT_FAULT)) fail("DROP_FAULT");
    if (cnt_total[`MPF_CNT_DROP_PERM] != reason_count(OUT_PERM)) fail("DROP_PERM");
  endtask

  // with overload, reference reasons only bound the counters
  task automatic check_bounded();
    longint slack;
    slack = cnt_total[`MPF_CNT_DROP_QUEUE_VREAD] + cnt_total[`MPF_CNT_DROP_QUEUE_CHASE] +
        cnt_total[`MPF_CNT_DROP_QUEUE_DIRECT] + cnt_total[`MPF_CNT_DROP_QUEUE_STRIDE] +
        cnt_total[`MPF_CNT_DROP_MISSQ] + cnt_total[`MPF_CNT_DROP_TLB_STALE] +
        cnt_total[`MPF_CNT_DROP_STALE];
    if (cnt_total[`MPF_CNT_DROP_NONCANON] > reason_count(OUT_NONCANON)) fail("NONCANON bound");
    if (cnt_total[`MPF_CNT_DROP_NULL] > reason_count(OUT_NULL)) fail("NULL bound");
    if (cnt_total[`MPF_CNT_DROP_CROSS] > reason_count(OUT_CROSS)) fail("CROSS bound");
    if (cnt_total[`MPF_CNT_DROP_DISABLED] > reason_count(OUT_DISABLED)) fail("DISABLED bound");
    if (longint'(n_forwarded) > longint'(n_expect_fwd) + slack + cnt_total[`MPF_CNT_DROP_FAULT] +
        cnt_total[`MPF_CNT_DROP_PERM])
      fail("forward bound");
  endtask

  task automatic report(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d candidates, %0d forwarded, %0d walks)", name, n_injected, n_forwarded,
               walks_accepted);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  task automatic setup_pool(input int count, input int high_half);
    n_vpns = count;
    for (int i = 0; i < count; i++) begin
      vpn_pool[i] = 36'(vpn_base + i * 3 + 1);
      if (high_half != 0 && i % 4 == 3) vpn_pool[i] = {1'b1, 35'(vpn_base + i)};
    end
    vpn_base += 4096;
  endtask

  task automatic defaults();
    ctrl_en = 1'b1;
    ctrl_stride_en = 1'b1;
    ctrl_direct_en = 1'b1;
    ctrl_chase_en = 1'b1;
    ctrl_l1_en = 1'b1;
    s_ctx_xlat_en = 1'b1;
    s_ctx_flush = 1'b0;
    s_ctx_switch = 1'b0;
    xreq_ready_pct = 100;
    tlb_ready_pct = 100;
    tlb_lat_min = 4;
    tlb_lat_span = 12;
    garbage_pct = 0;
    bad_pct = 0;
    strict = 1'b1;
    overload = 1'b0;
  endtask

  // random traffic for a number of cycles
  task automatic run_random(input int cycles, input int stale_pct, input int flush_pct,
                            input int switch_pct);
    repeat (cycles) begin
      s_ctx_switch = 1'b0;
      s_ctx_flush  = 1'b0;
      if ($urandom_range(999) < switch_pct) context_switch();
      if ($urandom_range(999) < flush_pct) s_ctx_flush = 1'b1;
      drive_random(stale_pct);
      m_xreq_ready = ($urandom_range(99) < xreq_ready_pct);
      drive_tlb();
      step();
    end
  endtask

  // directed single candidate on the direct lane 0
  task automatic send_direct(input logic [35:0] vpn, input logic [11:0] offset);
    logic [63:0] va;
    idle_inputs();
    va = {{16{vpn[35]}}, vpn, offset};
    s_direct_valid[0] = 1'b1;
    s_direct_va[63:0] = va;
    s_direct_va_ok[0] = 1'b1;
    s_direct_canon[0] = va[63:47] == '0 || va[63:47] == '1;
    s_direct_null[0] = va[47:12] == '0;
    s_direct_pf_id[11:0] = 12'h801;
    s_direct_gen[`MPF_GEN_W-1:0] = ctx_gen;
    note_injection(2, va, 1'b1, 3'd0, 12'h801, 8'd0, ctx_gen);
  endtask

  // a first candidate that walks and is forwarded, then a hit to its page that the
  // output register holds with m_xreq_ready low
  task automatic hit_behind_output(input logic [35:0] vpn);
    send_direct(vpn, 12'h040);
    drive_tlb();
    step();
    drain(40);
    if (n_forwarded != 1) fail("first candidate not forwarded after its walk");
    send_direct(vpn, 12'h0c0);
    m_xreq_ready = 1'b0;
    drive_tlb();
    step();
    idle_inputs();
  endtask

  // misses to two new pages walk at once when both slots are free
  task automatic expect_two_walks(input logic [35:0] first, input logic [35:0] second,
                                  input string after);
    bit both = 1'b0;
    send_direct(first, 12'h000);
    drive_tlb();
    step();
    send_direct(second, 12'h000);
    drive_tlb();
    step();
    repeat (10) begin
      idle_step();
      if (walks.size() == 2) both = 1'b1;
    end
    if (!both) fail($sformatf("two walks not outstanding after %s", after));
  endtask

  function automatic logic [35:0] good_vpn(input int seed);
    logic [35:0] vpn;
    for (int i = 0; i < 4096; i++) begin
      vpn = 36'(vpn_base + seed * 4096 + i + 1);
      if (reference(2, {16'd0, vpn, 12'd0}, 1'b1, 3'd0, 12'h801, ctx_gen) == OUT_FWD) return vpn;
    end
    return '0;
  endfunction

  task automatic test_latency();
    logic [35:0] vpn;
    int seen;
    reset_counts();
    defaults();
    vpn = good_vpn(1);
    // first touch walks
    send_direct(vpn, 12'h040);
    drive_tlb();
    step();
    drain(40);
    if (n_forwarded != 1) fail("first candidate not forwarded after its walk");
    // second touch hits: valid in cycle N, request in cycle N+1
    send_direct(vpn, 12'h080);
    drive_tlb();
    m_xreq_ready = 1'b1;
    #4;
    observe();
    @(posedge clk);
    cycle++;
    #1;
    idle_inputs();
    seen = m_xreq_valid;
    if (!seen) fail("hit not presented in the next cycle");
    drain(10);
    check_balance();
    check_exact();
    report("latency_hit_next_cycle");
  endtask

  task automatic test_one_walk_per_page();
    logic [35:0] vpn_a, vpn_b;
    reset_counts();
    defaults();
    tlb_lat_min = 30;
    tlb_lat_span = 0;
    vpn_a = good_vpn(2);
    vpn_b = good_vpn(3);
    record_order = 1;
    for (int i = 0; i < 3; i++) begin
      send_direct(vpn_a, 12'(i * 64));
      drive_tlb();
      step();
    end
    idle_inputs();
    repeat (5) begin
      drive_tlb();
      step();
    end
    // a hit on a warm page goes ahead of the parked misses
    tlb_lat_min = 2;
    send_direct(vpn_b, 12'h100);
    drive_tlb();
    step();
    drain(20);
    send_direct(vpn_b, 12'h140);
    drive_tlb();
    step();
    drain(60);
    if (walks_accepted != 2) fail($sformatf("%0d walks for two pages", walks_accepted));
    if (fwd_order.size() != 5) fail("five requests expected");
    else if (fwd_order[0] != key(`MPF_REQ_PF_L1, {16'd0, vpn_b, 12'h140}, 12'h801, 8'd0, ctx_gen))
      fail("hit did not pass the parked misses");
    check_balance();
    check_exact();
    report("one_walk_per_page_hit_under_miss");
  endtask

  task automatic test_flush_walk_stale();
    logic [35:0] vpn;
    int fwd_before;
    reset_counts();
    defaults();
    strict = 1'b0;
    tlb_lat_min = 10;
    tlb_lat_span = 0;
    vpn = good_vpn(4);
    send_direct(vpn, 12'h000);
    drive_tlb();
    step();
    idle_inputs();
    repeat (4) begin
      drive_tlb();
      step();
    end
    s_ctx_flush = 1'b1;
    drive_tlb();
    step();
    s_ctx_flush = 1'b0;
    drain(30);
    if (n_forwarded != 0) fail("candidate forwarded from a walk older than the flush");
    if (cnt_total[`MPF_CNT_DROP_TLB_STALE] != 1) fail("parked candidate not dropped as stale");
    if (cnt_total[`MPF_CNT_DROP_TLB_UNMATCHED] != 1) fail("stale walk answer not discarded");
    fwd_before = n_forwarded;
    send_direct(vpn, 12'h040);
    drive_tlb();
    step();
    drain(30);
    if (n_forwarded != fwd_before + 1 && reference(
            2, {16'd0, vpn, 12'd0}, 1, 0, 12'h801, ctx_gen
        ) == OUT_FWD)
      fail("page not walked again after the flush");
    check_balance();
    report("flush_marks_walk_stale");
  endtask

  task automatic test_random_clean(input string name, input int high_half);
    int warm_errors;
    reset_counts();
    defaults();
    bad_pct = 30;
    setup_pool(14, high_half);
    tlb_lat_min  = 2;
    tlb_lat_span = 3;
    // touch every page at a low rate first, so the counted phase has no miss bursts
    rate_vread   = 0;
    rate_chase   = 0;
    rate_direct  = 0;
    rate_stride  = 4;
    run_random(1500, 0, 0, 0);
    drain(100);
    check_balance();
    warm_errors = errors;
    reset_counts();
    errors = warm_errors;
    rate_vread = 10;
    rate_chase = 8;
    rate_direct = 6;
    rate_stride = 6;
    run_random(3000, 10, 0, 0);
    drain(200);
    check_balance();
    check_exact();
    report(name);
  endtask

  task automatic test_random_enables();
    reset_counts();
    defaults();
    bad_pct = 20;
    setup_pool(12, 1);
    rate_vread   = 8;
    rate_chase   = 8;
    rate_direct  = 6;
    rate_stride  = 8;
    tlb_lat_min  = 2;
    tlb_lat_span = 2;
    for (int phase = 0; phase < 8; phase++) begin
      ctrl_en = phase != 1;
      ctrl_chase_en = phase != 2;
      ctrl_direct_en = phase != 3;
      ctrl_stride_en = phase != 4;
      ctrl_l1_en = phase != 5;
      s_ctx_xlat_en = phase != 6;
      run_random(600, 5, 0, 0);
      drain(100);
    end
    check_balance();
    check_exact();
    report("random_enables_and_xlat_off");
  endtask

  task automatic test_random_stress(input string name, input int flush_pct, input int switch_pct);
    reset_counts();
    defaults();
    strict   = (flush_pct == 0 && switch_pct == 0);
    overload = 1'b1;
    bad_pct  = 20;
    setup_pool(32, 1);
    rate_vread = 60;
    rate_chase = 50;
    rate_direct = 50;
    rate_stride = 50;
    xreq_ready_pct = 40;
    tlb_ready_pct = 50;
    tlb_lat_min = 3;
    tlb_lat_span = 40;
    garbage_pct = 5;
    run_random(6000, 5, flush_pct, switch_pct);
    drain(400);
    check_balance();
    check_bounded();
    if (switch_pct == 0 && n_vread_switched != 0) fail("reads lost");
    report(name);
  endtask

  // a hit waiting in the output register when translation turns off is withdrawn
  task automatic test_xlat_off_withdraw();
    logic [35:0] vpn;
    logic [`MPF_TGEN_W-1:0] tgen_before;
    int flush_seen;
    reset_counts();
    defaults();
    vpn = good_vpn(4);
    hit_behind_output(vpn);
    m_xreq_ready = 1'b0;
    repeat (2) begin
      drive_tlb();
      step();
      if (!m_xreq_valid) fail("hit not held in the output register");
    end
    tgen_before   = m_tgen;
    s_ctx_xlat_en = 1'b0;
    #1;
    if (m_xreq_valid) fail("request valid with translation off");
    drive_tlb();
    step();
    s_ctx_xlat_en = 1'b1;
    m_xreq_ready = 1'b1;
    flush_seen = 0;
    repeat (10) begin
      if (m_flush) flush_seen++;
      if (m_xreq_valid) fail("withdrawn request offered again");
      drive_tlb();
      step();
    end
    if (flush_seen != 1) fail($sformatf("flush line high for %0d cycles, expected 1", flush_seen));
    if (m_tgen != tgen_before) fail("translation generation moved with translation off");
    if (n_forwarded != 1) fail("withdrawn request was forwarded");
    if (cnt_total[`MPF_CNT_DROP_XLAT_OFF] != 1)
      fail($sformatf("DROP_XLAT_OFF %0d, expected 1", cnt_total[`MPF_CNT_DROP_XLAT_OFF]));
    check_balance();
    report("xlat_off_withdraws_output");
  endtask

  task automatic test_reset_midtraffic();
    reset_counts();
    defaults();
    strict  = 1'b0;
    bad_pct = 10;
    setup_pool(20, 0);
    rate_vread = 50;
    rate_chase = 50;
    rate_direct = 50;
    rate_stride = 50;
    xreq_ready_pct = 50;
    tlb_lat_min = 5;
    tlb_lat_span = 10;
    run_random(500, 0, 0, 0);
    // reset alone with a non-zero ASID; old walks are still answered
    rst_n = 1'b0;
    idle_inputs();
    last_req_valid = 1'b0;
    last_switch = 1'b0;
    repeat (3) begin
      drive_tlb();
      #4;
      if (m_xreq_valid || m_tlb_req_valid || m_xnote_valid || m_tlb_rsp_ready)
        fail("output high in reset");
      @(posedge clk);
      cycle++;
      #1;
    end
    rst_n = 1'b1;
    reset_counts();
    for (int i = 0; i < READS; i++) vread_pending[i] = 1'b0;
    run_random(800, 0, 0, 0);
    drain(200);
    check_balance();
    report("reset_in_mid_traffic");
  endtask

  // a page that every check passes before and after the next flush
  function automatic logic [35:0] good_vpn_two_epochs(input int seed);
    logic [35:0] vpn;
    for (int i = 0; i < 64; i++) begin
      vpn = good_vpn(seed + i);
      epoch++;
      if (reference(2, {16'd0, vpn, 12'd0}, 1'b1, 3'd0, 12'h801, ctx_gen) == OUT_FWD) begin
        epoch--;
        return vpn;
      end
      epoch--;
    end
    return '0;
  endfunction

  task automatic idle_step();
    idle_inputs();
    drive_tlb();
    step();
  endtask

  // rst_n low for some cycles, with the L2 TLB still holding its walks
  task automatic block_reset(input int cycles, input bit power_on);
    rst_n = 1'b0;
    rst_por_n = !power_on;
    idle_inputs();
    repeat (cycles) begin
      drive_tlb();
      #4;
      if (m_xreq_valid || m_tlb_req_valid || m_xnote_valid || m_tlb_rsp_ready)
        fail("output high in reset");
      @(posedge clk);
      cycle++;
      #1;
    end
    rst_n = 1'b1;
    rst_por_n = 1'b1;
    last_req_valid = 1'b0;
    last_switch = 1'b0;
  endtask

  // A walk raised in the cycle before a switch is never shown. A walk shown earlier and
  // still waiting at the end of the switch cycle is withdrawn and frees its slot.
  task automatic test_switch_walks();
    logic [35:0] vpn_a, vpn_b, vpn_c, vpn_d, vpn_e;
    reset_counts();
    defaults();
    strict = 1'b0;
    tlb_lat_min = 6;
    tlb_lat_span = 0;
    vpn_a = good_vpn(5);
    vpn_b = good_vpn(6);
    vpn_c = good_vpn(7);
    // a miss in cycle N raises its walk in N+1, shown in N+2
    send_direct(vpn_a, 12'h000);
    drive_tlb();
    step();
    idle_step();
    if (!m_tlb_req_valid) fail("walk not shown two cycles after its miss");
    drain(30);
    if (n_forwarded != 1) fail("first candidate not forwarded");
    // the same with a switch in N+2
    send_direct(vpn_b, 12'h000);
    drive_tlb();
    step();
    idle_step();
    context_switch();
    drive_tlb();
    step();
    drain(30);
    if (walks_accepted != 1)
      fail($sformatf("%0d walks, the one raised before the switch sent", walks_accepted));
    if (cnt_total[`MPF_CNT_DROP_STALE] != 1) fail("parked candidate not counted as stale");
    // a walk left waiting through the switch cycle
    send_direct(vpn_c, 12'h000);
    tlb_ready_pct = 0;
    drive_tlb();
    step();
    repeat (4) idle_step();
    if (!m_tlb_req_valid) fail("walk not waiting");
    context_switch();
    drive_tlb();
    step();
    s_ctx_switch  = 1'b0;
    tlb_ready_pct = 100;
    drain(30);
    if (walks_accepted != 1) fail("walk left waiting at the switch was sent");
    if (cnt_total[`MPF_CNT_DROP_STALE] != 2) fail("second parked candidate not counted as stale");
    // both slots are free again
    tlb_lat_min = 20;
    vpn_d = good_vpn(8);
    vpn_e = good_vpn(9);
    expect_two_walks(vpn_d, vpn_e, "the withdrawal");
    drain(60);
    if (n_forwarded != 3) fail($sformatf("forwarded %0d, expected 3", n_forwarded));
    check_balance();
    report("switch_walk_raised_or_waiting");
  endtask

  // a hit waiting in the output register is not offered in the switch cycle
  task automatic test_switch_output();
    logic [35:0] vpn;
    reset_counts();
    defaults();
    strict = 1'b0;
    vpn = good_vpn(10);
    hit_behind_output(vpn);
    drive_tlb();
    step();
    if (!m_xreq_valid) fail("hit not held in the output register");
    context_switch();
    m_xreq_ready = 1'b1;
    drive_tlb();
    step();
    drain(10);
    if (n_forwarded != 1) fail("held request forwarded in the switch cycle");
    if (cnt_total[`MPF_CNT_DROP_STALE] != 1)
      fail($sformatf("DROP_STALE %0d, expected 1", cnt_total[`MPF_CNT_DROP_STALE]));
    check_balance();
    report("switch_withholds_output");
  endtask

  // A walk the L2 TLB holds across a reset by rst_n alone keeps its slot until its
  // answer, which is discarded. The page is walked again after that answer.
  task automatic test_reset_keeps_walk();
    logic [35:0] vpn_a, vpn_b;
    int held;
    reset_counts();
    defaults();
    strict = 1'b0;
    tlb_lat_min = 100000;
    tlb_lat_span = 0;
    vpn_a = good_vpn_two_epochs(11);
    send_direct(vpn_a, 12'h000);
    drive_tlb();
    step();
    repeat (4) idle_step();
    if (walks.size() != 1) fail("walk not accepted");
    held = walks.size() > 0 ? int'(walks[0].id) : 0;
    // the page table changes, then the block alone is reset
    s_ctx_flush = 1'b1;
    drive_tlb();
    step();
    s_ctx_flush = 1'b0;
    idle_step();
    block_reset(3, 1'b0);
    reset_counts();
    for (int i = 0; i < READS; i++) vread_pending[i] = 1'b0;
    tlb_lat_min = 4;
    vpn_b = good_vpn(90);
    send_direct(vpn_b, 12'h000);
    drive_tlb();
    step();
    repeat (12) idle_step();
    if (walks_accepted != 1 || n_forwarded != 1)
      fail($sformatf(
           "other page not walked beside the held one: %0d walks, %0d forwarded",
           walks_accepted,
           n_forwarded
           ));
    // the held page waits for its old walk's answer
    send_direct(vpn_a, 12'h040);
    drive_tlb();
    step();
    repeat (12) idle_step();
    foreach (walks[i]) if (walks[i].id == held[0]) walks[i].due = cycle;
    drain(40);
    if (cnt_total[`MPF_CNT_DROP_TLB_UNMATCHED] != 1)
      fail($sformatf("DROP_TLB_UNMATCHED %0d, expected 1", cnt_total[`MPF_CNT_DROP_TLB_UNMATCHED]));
    if (n_forwarded != 2) fail($sformatf("forwarded %0d, expected 2", n_forwarded));
    check_balance();
    report("reset_keeps_walk_reserved");
  endtask

  // the power-on reset, with the L2 TLB empty, frees every slot
  task automatic test_power_on_reset();
    logic [35:0] vpn_a, vpn_b, vpn_c;
    reset_counts();
    defaults();
    strict = 1'b0;
    tlb_lat_min = 100000;
    tlb_lat_span = 0;
    vpn_a = good_vpn(13);
    send_direct(vpn_a, 12'h000);
    drive_tlb();
    step();
    repeat (4) idle_step();
    block_reset(2, 1'b0);
    walks.delete();
    block_reset(2, 1'b1);
    reset_counts();
    for (int i = 0; i < READS; i++) vread_pending[i] = 1'b0;
    tlb_lat_min = 20;
    vpn_b = good_vpn(14);
    vpn_c = good_vpn(15);
    expect_two_walks(vpn_b, vpn_c, "the power-on reset");
    drain(60);
    if (n_forwarded != 2) fail($sformatf("forwarded %0d, expected 2", n_forwarded));
    check_balance();
    report("power_on_reset_frees_slots");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    epoch = 0;
    vpn_base = 32'h100;
    cur_asid = 16'h0123;
    s_ctx_asid = 16'h0123;
    ctx_gen = `MPF_GEN_W'd3;
    asid_of_gen[3] = cur_asid;
    defaults();
    idle_inputs();
    m_xreq_ready = 1'b1;
    m_tlb_rsp_valid = 1'b0;
    m_tlb_req_ready = 1'b1;
    for (int i = 0; i < READS; i++) vread_pending[i] = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    rst_por_n = 1'b1;

    test_latency();
    test_one_walk_per_page();
    test_flush_walk_stale();
    test_random_clean("random_clean", 0);
    test_random_clean("random_clean_high_half", 1);
    test_random_enables();
    test_random_stress("random_overload", 0, 0);
    test_random_stress("random_overload_flush", 3, 0);
    test_random_stress("random_overload_switch", 0, 2);
    test_random_stress("random_overload_flush_switch", 4, 3);
    test_reset_midtraffic();
    test_xlat_off_withdraw();
    test_switch_walks();
    test_switch_output();
    test_reset_keeps_walk();
    test_power_on_reset();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
