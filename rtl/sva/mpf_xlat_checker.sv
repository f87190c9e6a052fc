`include "mpf_defs.vh"

module mpf_xlat_checker #(
    parameter int NOTE_DEPTH   = 10,
    parameter int NOTE_COUNT_W = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rst_por_n,
    input logic                   s_ctx_switch,
    input logic [ `MPF_GEN_W-1:0] ctx_gen,
    input logic [`MPF_TGEN_W-1:0] tgen,
    input logic [`MPF_ASID_W-1:0] s_ctx_asid,

    // ports
    input logic                        s_vread_valid,
    input logic [`MPF_CHASE_IDX_W-1:0] s_vread_owner,
    input logic [`MPF_CHASE_GEN_W-1:0] s_vread_owner_gen,
    input logic [      `MPF_GEN_W-1:0] s_vread_gen,
    input logic                        m_tlb_req_valid,
    input logic                        m_tlb_req_ready,
    input logic [   `MPF_TLB_ID_W-1:0] m_tlb_req_id,
    input logic [      `MPF_VPN_W-1:0] m_tlb_req_vpn,
    input logic [     `MPF_ASID_W-1:0] m_tlb_req_asid,
    input logic                        m_tlb_rsp_valid,
    input logic                        m_tlb_rsp_ready,
    input logic [   `MPF_TLB_ID_W-1:0] m_tlb_rsp_id,
    input logic [      `MPF_VPN_W-1:0] m_tlb_rsp_vpn,
    input logic [     `MPF_ASID_W-1:0] m_tlb_rsp_asid,
    input logic                        m_xreq_valid,
    input logic                        m_xreq_ready,
    input logic [ `MPF_REQ_TYPE_W-1:0] m_xreq_type,
    input logic [  `MPF_PA_LINE_W-1:0] m_xreq_pa_line,
    input logic [  `MPF_VA_LINE_W-1:0] m_xreq_va_line,
    input logic [                 2:0] m_xreq_word,
    input logic [    `MPF_PF_ID_W-1:0] m_xreq_pf_id,
    input logic [      `MPF_GEN_W-1:0] m_xreq_gen,
    input logic [     `MPF_TGEN_W-1:0] m_xreq_tgen,
    input logic [`MPF_CHASE_IDX_W-1:0] m_xreq_owner,
    input logic [`MPF_CHASE_GEN_W-1:0] m_xreq_owner_gen,
    input logic                        m_xnote_valid,
    input logic [`MPF_CHASE_IDX_W-1:0] m_xnote_owner,
    input logic [`MPF_CHASE_GEN_W-1:0] m_xnote_owner_gen,

    // internal
    input logic [                  2:0] vread_count,
    input logic [                  2:0] chase_count,
    input logic [                  2:0] direct_count,
    input logic [                  2:0] stride_count,
    input logic [                  2:0] missq_count,
    input logic                         missq_full,
    input logic                         check_park,
    input logic                         check_take,
    input logic                         replay_take,
    input logic                         out_load,
    input logic                         gen_ok,
    input logic                         enable_ok,
    input logic                         canon_ok,
    input logic                         page_ok,
    input logic                         word_ok,
    input logic                         xlat_en,
    input logic                         tlb_hit,
    input logic                         tlb_fault,
    input logic                         tlb_perm,
    input logic [       `MPF_PPN_W-1:0] tlb_ppn,
    input logic [`MPF_UTLB_ENTRIES-1:0] tlb_match,
    input logic                         head_dead,
    input logic                         head_done,
    input logic                         head_fault,
    input logic                         head_perm,
    input logic [       `MPF_PPN_W-1:0] head_ppn,
    input logic [                  3:0] note_lost,
    input logic [     NOTE_COUNT_W-1:0] note_count,
    input logic [                  5:0] backlog,
    input logic                         walk_issue,
    input logic [    `MPF_TLB_ID_W-1:0] walk_issue_slot,
    input logic [       `MPF_WALKS-1:0] walk_busy,
    input logic [       `MPF_WALKS-1:0] walk_reserved
);

  localparam int PPN_LSB = `MPF_PA_LINE_W - `MPF_PPN_W;
  localparam int CANON_LSB = `MPF_CANON_MSB - `MPF_LINE_OFF_W;
  localparam int VPN_LSB = `MPF_PAGE_OFF_W - `MPF_LINE_OFF_W;
  localparam int READS = 1 << (`MPF_CHASE_IDX_W + `MPF_CHASE_GEN_W);

  logic [`MPF_VA_LINE_W-CANON_LSB-1:0] canon_bits;
  assign canon_bits = m_xreq_va_line[`MPF_VA_LINE_W-1:CANON_LSB];

  // reset
  a_outputs_low_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !m_xreq_valid && !m_tlb_req_valid && !m_tlb_rsp_ready && !m_xnote_valid);

  a_rsp_ready_outside_reset :
  assert property (@(posedge clk) rst_n |-> m_tlb_rsp_ready);

  // output handshake: the payload holds, valid falls only when the request went
  // stale or translation was turned off
  a_xreq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_xreq_valid && !m_xreq_ready |=> $stable(
      m_xreq_type
  ) && $stable(
      m_xreq_pa_line
  ) && $stable(
      m_xreq_va_line
  ) && $stable(
      m_xreq_word
  ) && $stable(
      m_xreq_pf_id
  ) && $stable(
      m_xreq_gen
  ) && $stable(
      m_xreq_tgen
  ) && $stable(
      m_xreq_owner
  ) && $stable(
      m_xreq_owner_gen
  ) && (m_xreq_valid || s_ctx_switch || m_xreq_gen != ctx_gen || m_xreq_tgen != tgen || !xlat_en));

  a_xreq_xlat_on :
  assert property (@(posedge clk) disable iff (!rst_n) m_xreq_valid |-> xlat_en);

  a_xreq_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_xreq_valid |-> m_xreq_gen == ctx_gen && m_xreq_tgen == tgen);

  a_xreq_none_in_switch :
  assert property (@(posedge clk) disable iff (!rst_n) s_ctx_switch |-> !m_xreq_valid);

  a_xreq_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_xreq_valid |-> (&canon_bits) || !(|canon_bits));

  a_xreq_not_null :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_xreq_valid |-> m_xreq_va_line[`MPF_CANON_MSB-`MPF_LINE_OFF_W:VPN_LSB] != '0);

  a_xreq_type :
  assert property (@(posedge clk) disable iff (!rst_n) m_xreq_valid |-> m_xreq_type != 2'd3);

  // translated and permitted when loaded
  a_load_translated :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_load |->
      (check_take && gen_ok && enable_ok && xlat_en && canon_ok && page_ok && word_ok &&
       tlb_hit && !tlb_fault && tlb_perm) ||
      (replay_take && xlat_en && head_done && !head_dead && !head_fault && head_perm));

  a_load_ppn_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_take && !replay_take |=> m_xreq_pa_line[`MPF_PA_LINE_W-1:PPN_LSB] == $past(
      tlb_ppn
  ));

  a_load_ppn_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_take |=> m_xreq_pa_line[`MPF_PA_LINE_W-1:PPN_LSB] == $past(
      head_ppn
  ));

  a_one_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) !(check_take && replay_take));

  a_tlb_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tlb_match));

  // queues
  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      vread_count <= 3'd4 && chase_count <= 3'd4 && direct_count <= 3'd4 &&
      stride_count <= 3'd4);

  a_missq_depth :
  assert property (@(posedge clk) disable iff (!rst_n) missq_count <= 3'd4);

  a_missq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) check_park |-> !missq_full);

  a_note_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) note_lost == 4'd0);

  a_note_depth :
  assert property (@(posedge clk) disable iff (!rst_n) note_count <= NOTE_COUNT_W'(NOTE_DEPTH));

  a_backlog_bound :
  assert property (@(posedge clk) disable iff (!rst_n) backlog < 6'd40);

  // walks
  // a walk left waiting in a switch cycle is withdrawn
  a_tlb_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tlb_req_valid && !m_tlb_req_ready && !s_ctx_switch |=>
      m_tlb_req_valid && $stable(
      m_tlb_req_id
  ) && $stable(
      m_tlb_req_vpn
  ) && $stable(
      m_tlb_req_asid
  ));

  // the ASID of the cycle in which the walk is first shown, held from then on
  a_walk_current_asid :
  assert property (@(posedge clk) disable iff (!rst_n) m_tlb_req_valid && !($past(
      rst_n && m_tlb_req_valid
  ) && !$past(
      m_tlb_req_ready
  )) |-> m_tlb_req_asid == s_ctx_asid);

  // switch cycle: no walk raised and none shown for the first time, nothing old after it
  a_walk_none_raised_in_switch :
  assert property (@(posedge clk) disable iff (!rst_n) s_ctx_switch |-> !walk_issue);

  a_walk_not_first_in_switch :
  assert property (@(posedge clk) disable iff (!rst_n) s_ctx_switch && m_tlb_req_valid |-> $past(
      rst_n && m_tlb_req_valid && !m_tlb_req_ready
  ));

  a_walk_none_after_switch :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && s_ctx_switch
  ) |-> !m_tlb_req_valid);

  // slots kept across a reset by rst_n alone
  a_walk_reserved_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_busy & walk_reserved) == '0);

  a_walk_not_on_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_issue |-> !walk_reserved[walk_issue_slot]);

  // walk shadow from the ports, kept across a reset by rst_n alone because the L2 TLB
  // still holds those walks
  logic [`MPF_WALKS-1:0] shadow_busy;
  logic [`MPF_VPN_W-1:0] shadow_vpn[`MPF_WALKS];
  logic [`MPF_ASID_W-1:0] shadow_asid[`MPF_WALKS];
  logic walk_accept;
  logic walk_free;

  assign walk_accept = m_tlb_req_valid && m_tlb_req_ready;
  assign walk_free = m_tlb_rsp_valid && m_tlb_rsp_ready && shadow_busy[m_tlb_rsp_id] &&
      shadow_vpn[m_tlb_rsp_id] == m_tlb_rsp_vpn && shadow_asid[m_tlb_rsp_id] == m_tlb_rsp_asid;

  always_ff @(posedge clk) begin
    if (!rst_por_n) begin
      shadow_busy <= '0;
    end else if (rst_n) begin
      if (walk_free) begin
        shadow_busy[m_tlb_rsp_id] <= 1'b0;
      end
      if (walk_accept) begin
        shadow_busy[m_tlb_req_id] <= 1'b1;
        shadow_vpn[m_tlb_req_id]  <= m_tlb_req_vpn;
        shadow_asid[m_tlb_req_id] <= m_tlb_req_asid;
      end
    end
  end

  a_walk_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) walk_accept |-> !shadow_busy[m_tlb_req_id]);

  a_walk_vpn_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_accept |-> !(shadow_busy[!m_tlb_req_id] && shadow_vpn[!m_tlb_req_id] == m_tlb_req_vpn));

  // exactly one request or notice per value read of the current context
  logic [READS-1:0] read_pending;
  logic [`MPF_CHASE_IDX_W+`MPF_CHASE_GEN_W-1:0] read_in;
  logic [`MPF_CHASE_IDX_W+`MPF_CHASE_GEN_W-1:0] read_out;
  logic [`MPF_CHASE_IDX_W+`MPF_CHASE_GEN_W-1:0] read_note;
  logic read_take;
  logic read_sent;

  assign read_in   = {s_vread_owner, s_vread_owner_gen};
  assign read_out  = {m_xreq_owner, m_xreq_owner_gen};
  assign read_note = {m_xnote_owner, m_xnote_owner_gen};
  assign read_take = s_vread_valid && s_vread_gen == ctx_gen && !s_ctx_switch;
  assign read_sent = m_xreq_valid && m_xreq_ready && m_xreq_type == `MPF_REQ_VREAD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= '0;
    end else begin
      if (s_ctx_switch) begin
        read_pending <= '0;
      end else begin
        if (read_sent) begin
          read_pending[read_out] <= 1'b0;
        end
        if (m_xnote_valid) begin
          read_pending[read_note] <= 1'b0;
        end
      end
      if (read_take) begin
        read_pending[read_in] <= 1'b1;
      end
    end
  end

  a_read_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_sent && !s_ctx_switch |-> read_pending[read_out]);

  a_read_noticed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_xnote_valid && !s_ctx_switch |-> read_pending[read_note]);

  a_read_not_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_sent && m_xnote_valid && read_out == read_note));

endmodule

bind mpf_xlat mpf_xlat_checker #(
    .NOTE_DEPTH  (NOTE_DEPTH),
    .NOTE_COUNT_W(NOTE_COUNT_W)
) u_mpf_xlat_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .rst_por_n        (rst_por_n),
    .s_ctx_switch     (s_ctx_switch),
    .ctx_gen          (ctx_gen),
    .tgen             (m_tgen),
    .s_ctx_asid       (s_ctx_asid),
    .s_vread_valid    (s_vread_valid),
    .s_vread_owner    (s_vread_owner),
    .s_vread_owner_gen(s_vread_owner_gen),
    .s_vread_gen      (s_vread_gen),
    .m_tlb_req_valid  (m_tlb_req_valid),
    .m_tlb_req_ready  (m_tlb_req_ready),
    .m_tlb_req_id     (m_tlb_req_id),
    .m_tlb_req_vpn    (m_tlb_req_vpn),
    .m_tlb_req_asid   (m_tlb_req_asid),
    .m_tlb_rsp_valid  (m_tlb_rsp_valid),
    .m_tlb_rsp_ready  (m_tlb_rsp_ready),
    .m_tlb_rsp_id     (m_tlb_rsp_id),
    .m_tlb_rsp_vpn    (m_tlb_rsp_vpn),
    .m_tlb_rsp_asid   (m_tlb_rsp_asid),
    .m_xreq_valid     (m_xreq_valid),
    .m_xreq_ready     (m_xreq_ready),
    .m_xreq_type      (m_xreq_type),
    .m_xreq_pa_line   (m_xreq_pa_line),
    .m_xreq_va_line   (m_xreq_va_line),
    .m_xreq_word      (m_xreq_word),
    .m_xreq_pf_id     (m_xreq_pf_id),
    .m_xreq_gen       (m_xreq_gen),
    .m_xreq_tgen      (m_xreq_tgen),
    .m_xreq_owner     (m_xreq_owner),
    .m_xreq_owner_gen (m_xreq_owner_gen),
    .m_xnote_valid    (m_xnote_valid),
    .m_xnote_owner    (m_xnote_owner),
    .m_xnote_owner_gen(m_xnote_owner_gen),
    .vread_count      (vread_count),
    .chase_count      (chase_count),
    .direct_count     (direct_count),
    .stride_count     (stride_count),
    .missq_count      (missq_count),
    .missq_full       (missq_full),
    .check_park       (check_park),
    .check_take       (check_take),
    .replay_take      (replay_take),
    .out_load         (out_load),
    .gen_ok           (u_check.gen_ok),
    .enable_ok        (u_check.enable_ok),
    .canon_ok         (u_check.canon_ok),
    .page_ok          (u_check.page_ok),
    .word_ok          (u_check.word_ok),
    .xlat_en          (s_ctx_xlat_en),
    .tlb_hit          (tlb_hit),
    .tlb_fault        (tlb_fault),
    .tlb_perm         (tlb_perm),
    .tlb_ppn          (tlb_ppn),
    .tlb_match        (tlb_match),
    .head_dead        (head_dead),
    .head_done        (head_done),
    .head_fault       (head_fault),
    .head_perm        (head_perm),
    .head_ppn         (head_ppn),
    .note_lost        (note_lost),
    .note_count       (note_count),
    .backlog          (backlog_reg),
    .walk_issue       (u_missq.issue),
    .walk_issue_slot  (u_missq.issue_slot),
    .walk_busy        (u_missq.busy_reg),
    .walk_reserved    (u_missq.reserved_reg)
);
