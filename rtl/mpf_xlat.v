`include "mpf_defs.vh"

module mpf_xlat (
    input wire clk,
    input wire rst_n,
    input wire rst_por_n,

    // control
    input wire ctrl_en,
    input wire ctrl_stride_en,
    input wire ctrl_direct_en,
    input wire ctrl_chase_en,
    input wire ctrl_l1_en,

    // context
    input  wire                   s_ctx_switch,
    input  wire [ `MPF_GEN_W-1:0] ctx_gen,
    input  wire [`MPF_ASID_W-1:0] s_ctx_asid,
    input  wire                   s_ctx_xlat_en,
    input  wire                   s_ctx_flush,
    output wire                   m_flush,
    output wire [`MPF_TGEN_W-1:0] m_tgen,

    // value read candidates from the chain tracker
    input wire                        s_vread_valid,
    input wire [       `MPF_VA_W-1:0] s_vread_va,
    input wire                        s_vread_va_ok,
    input wire [   `MPF_FUNCT3_W-1:0] s_vread_funct3,
    input wire [`MPF_CHASE_IDX_W-1:0] s_vread_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_vread_owner_gen,
    input wire [      `MPF_GEN_W-1:0] s_vread_gen,

    // chase consumer candidates
    input wire                    s_chase_valid,
    input wire [   `MPF_VA_W-1:0] s_chase_va,
    input wire                    s_chase_va_ok,
    input wire [`MPF_PF_ID_W-1:0] s_chase_pf_id,
    input wire [  `MPF_GEN_W-1:0] s_chase_gen,

    // direct candidates, one lane per link bank
    input wire [             `MPF_REC_LANES-1:0] s_direct_valid,
    input wire [   `MPF_REC_LANES*`MPF_VA_W-1:0] s_direct_va,
    input wire [             `MPF_REC_LANES-1:0] s_direct_va_ok,
    input wire [             `MPF_REC_LANES-1:0] s_direct_canon,
    input wire [             `MPF_REC_LANES-1:0] s_direct_null,
    input wire [`MPF_REC_LANES*`MPF_PF_ID_W-1:0] s_direct_pf_id,
    input wire [  `MPF_REC_LANES*`MPF_GEN_W-1:0] s_direct_gen,

    // stride candidates
    input wire                    s_stride_valid,
    input wire [   `MPF_VA_W-1:0] s_stride_va,
    input wire                    s_stride_va_ok,
    input wire [`MPF_PF_ID_W-1:0] s_stride_pf_id,
    input wire [  `MPF_GEN_W-1:0] s_stride_gen,

    // link disable lookup in the accuracy monitor, answered in the same cycle
    output wire [`MPF_PF_ID_W-1:0] m_dis_pf_id,
    input  wire                    s_dis_disabled,

    // walks toward the L2 TLB
    output wire                     m_tlb_req_valid,
    input  wire                     m_tlb_req_ready,
    output wire [`MPF_TLB_ID_W-1:0] m_tlb_req_id,
    output wire [   `MPF_VPN_W-1:0] m_tlb_req_vpn,
    output wire [  `MPF_ASID_W-1:0] m_tlb_req_asid,
    input  wire                     m_tlb_rsp_valid,
    output wire                     m_tlb_rsp_ready,
    input  wire [`MPF_TLB_ID_W-1:0] m_tlb_rsp_id,
    input  wire [   `MPF_VPN_W-1:0] m_tlb_rsp_vpn,
    input  wire [  `MPF_ASID_W-1:0] m_tlb_rsp_asid,
    input  wire [   `MPF_PPN_W-1:0] m_tlb_rsp_ppn,
    input  wire                     m_tlb_rsp_fault,
    input  wire                     m_tlb_rsp_r,
    input  wire                     m_tlb_rsp_x,
    input  wire                     m_tlb_rsp_u,
    input  wire                     m_tlb_rsp_cacheable,

    // translated requests
    output wire                        m_xreq_valid,
    input  wire                        m_xreq_ready,
    output wire [ `MPF_REQ_TYPE_W-1:0] m_xreq_type,
    output wire [  `MPF_PA_LINE_W-1:0] m_xreq_pa_line,
    output wire [  `MPF_VA_LINE_W-1:0] m_xreq_va_line,
    output wire [                 2:0] m_xreq_word,
    output wire [    `MPF_PF_ID_W-1:0] m_xreq_pf_id,
    output wire [      `MPF_GEN_W-1:0] m_xreq_gen,
    output wire [     `MPF_TGEN_W-1:0] m_xreq_tgen,
    output wire [`MPF_CHASE_IDX_W-1:0] m_xreq_owner,
    output wire [`MPF_CHASE_GEN_W-1:0] m_xreq_owner_gen,

    // drop notices for value reads
    output wire                        m_xnote_valid,
    output wire [`MPF_CHASE_IDX_W-1:0] m_xnote_owner,
    output wire [`MPF_CHASE_GEN_W-1:0] m_xnote_owner_gen,
    output wire [     `MPF_NOTE_W-1:0] m_xnote_reason,

    // event counts
    output wire [`MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] m_cnt_inc
);

  // parked word in the miss queue, page number kept beside it
  localparam integer OFFSET_W = `MPF_PAGE_OFF_W - 3;
  localparam integer MISS_TYPE = OFFSET_W;
  localparam integer MISS_PF_ID = MISS_TYPE + `MPF_REQ_TYPE_W;
  localparam integer MISS_OWNER = MISS_PF_ID + `MPF_PF_ID_W;
  localparam integer MISS_OWNER_GEN = MISS_OWNER + `MPF_CHASE_IDX_W;
  localparam integer MISS_GEN = MISS_OWNER_GEN + `MPF_CHASE_GEN_W;
  localparam integer MISS_W = MISS_GEN + `MPF_GEN_W;

  // drop notice word
  localparam integer NOTE_OWNER_GEN = `MPF_NOTE_W;
  localparam integer NOTE_OWNER = NOTE_OWNER_GEN + `MPF_CHASE_GEN_W;
  localparam integer NOTE_W = NOTE_OWNER + `MPF_CHASE_IDX_W;

  // every notice belongs to a value read held here (queue, miss queue, output) or arriving
  // in that cycle, and one notice leaves per cycle, so this depth can never overflow.
  localparam integer NOTE_DEPTH = `MPF_CAND_QUEUE_DEPTH + `MPF_MISSQ_DEPTH + 2;
  localparam integer NOTE_LANES = 4;

  localparam integer QUEUE_COUNT_W = $clog2(`MPF_CAND_QUEUE_DEPTH + 1);
  localparam integer NOTE_COUNT_W = $clog2(NOTE_DEPTH + 1);
  localparam integer BACKLOG_W = 6;
  localparam [BACKLOG_W-1:0] BACKLOG_EMIT_MAX = 6'd5;

  // context and tgen
  reg [`MPF_TGEN_W-1:0] tgen_reg;
  reg flush_reg;
  reg xlat_en_reg;
  reg xlat_off_reg;

  // candidates and checks
  wire vread_drop;
  wire chase_drop;
  wire [`MPF_REC_LANES-1:0] direct_drop;
  wire stride_drop;
  wire [QUEUE_COUNT_W-1:0] vread_count;
  wire [QUEUE_COUNT_W-1:0] chase_count;
  wire [QUEUE_COUNT_W-1:0] direct_count;
  wire [QUEUE_COUNT_W-1:0] stride_count;
  wire cand_valid;
  wire pick_vread;
  wire pick_chase;
  wire pick_direct;
  wire pick_stride;
  wire [`MPF_REQ_TYPE_W-1:0] cand_type;
  wire [`MPF_VPN_W-1:0] cand_vpn;
  wire [OFFSET_W-1:0] cand_offset;
  wire cand_canon;
  wire cand_null;
  wire cand_cross;
  wire [`MPF_PF_ID_W-1:0] cand_pf_id;
  wire [`MPF_CHASE_IDX_W-1:0] cand_owner;
  wire [`MPF_CHASE_GEN_W-1:0] cand_owner_gen;
  wire [`MPF_GEN_W-1:0] cand_gen;
  wire check_stale;
  wire check_disabled;
  wire check_xlat_off;
  wire check_noncanon;
  wire check_null;
  wire check_cross;
  wire check_fault;
  wire check_perm;
  wire check_missq;
  wire check_park;
  wire check_drop;
  wire check_take;
  wire check_pop;
  wire [`MPF_NOTE_W-1:0] check_reason;

  // micro-TLB
  wire tlb_hit;
  wire [`MPF_PPN_W-1:0] tlb_ppn;
  wire tlb_fault;
  wire tlb_perm;
  wire tlb_clear;
  wire fill_valid;
  wire [`MPF_VPN_W-1:0] fill_vpn;
  wire [`MPF_PPN_W-1:0] fill_ppn;
  wire fill_fault;
  wire fill_perm;

  // miss queue
  wire missq_full;
  wire [2:0] missq_count;
  wire head_valid;
  wire head_dead;
  wire head_done;
  wire head_fault;
  wire head_perm;
  wire [`MPF_PPN_W-1:0] head_ppn;
  wire [`MPF_VPN_W-1:0] head_vpn;
  wire [MISS_W-1:0] head_word;
  wire head_pop;
  wire head_vread;
  wire head_ready;
  wire replay_stale;
  wire replay_xlat_off;
  wire replay_fault;
  wire replay_perm;
  wire replay_drop;
  wire replay_take;
  reg [`MPF_NOTE_W-1:0] replay_reason;
  wire walk_sent;
  wire rsp_discard;

  // output register
  reg out_valid_reg;
  reg [`MPF_REQ_TYPE_W-1:0] out_type_reg;
  reg [`MPF_PPN_W-1:0] out_ppn_reg;
  reg [`MPF_VPN_W-1:0] out_vpn_reg;
  reg [OFFSET_W-1:0] out_offset_reg;
  reg [`MPF_PF_ID_W-1:0] out_pf_id_reg;
  reg [`MPF_GEN_W-1:0] out_gen_reg;
  reg [`MPF_TGEN_W-1:0] out_tgen_reg;
  reg [`MPF_CHASE_IDX_W-1:0] out_owner_reg;
  reg [`MPF_CHASE_GEN_W-1:0] out_owner_gen_reg;
  wire out_gen_ok;
  wire out_current;
  wire out_tgen_ok;
  wire out_accept;
  wire out_stale;
  wire out_free;
  wire out_load;
  wire out_drop_stale;
  wire out_drop_tlb_stale;
  wire out_drop_xlat_off;

  // notices
  wire [NOTE_LANES-1:0] note_valid;
  wire [NOTE_LANES*NOTE_W-1:0] note_word;
  wire [NOTE_W-1:0] note_head;
  wire note_head_valid;

  // counts
  reg [BACKLOG_W-1:0] backlog_reg;
  wire [BACKLOG_W-1:0] backlog_emit;
  wire [BACKLOG_W-1:0] cleared;
  reg [`MPF_CNT_INC_W-1:0] cnt[0:`MPF_NUM_CNT-1];

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MPF_UTLB_ENTRIES-1:0] tlb_match;
  wire [NOTE_LANES-1:0] note_lost;
  wire [NOTE_COUNT_W-1:0] note_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // execute permission does not matter to a data prefetch
  /* verilator lint_off UNUSEDSIGNAL */
  wire rsp_x_unused = m_tlb_rsp_x;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;

  // translation generation
  always @(posedge clk) begin
    if (!rst_n) begin
      tgen_reg     <= {`MPF_TGEN_W{1'b0}};
      flush_reg    <= 1'b0;
      xlat_en_reg  <= 1'b0;
      xlat_off_reg <= 1'b0;
    end else begin
      tgen_reg     <= tgen_reg + {{(`MPF_TGEN_W - 1) {1'b0}}, s_ctx_flush};
      flush_reg    <= s_ctx_flush;
      xlat_en_reg  <= s_ctx_xlat_en;
      xlat_off_reg <= xlat_en_reg && !s_ctx_xlat_en;
    end
  end

  // A fall of the translation enable withdraws the mpf_req output queue on the flush
  // line without a new generation, which is how mpf_req tells the two events apart.
  assign m_flush = flush_reg || xlat_off_reg;
  assign m_tgen  = tgen_reg;

  // candidates, arbitration and checks
  mpf_xlat_arb u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (s_ctx_switch),
      .hold             (s_ctx_switch),
      .ctrl_l1_en       (ctrl_l1_en),
      .s_vread_valid    (s_vread_valid),
      .s_vread_va       (s_vread_va),
      .s_vread_va_ok    (s_vread_va_ok),
      .s_vread_funct3   (s_vread_funct3),
      .s_vread_owner    (s_vread_owner),
      .s_vread_owner_gen(s_vread_owner_gen),
      .s_vread_gen      (s_vread_gen),
      .s_chase_valid    (s_chase_valid),
      .s_chase_va       (s_chase_va),
      .s_chase_va_ok    (s_chase_va_ok),
      .s_chase_pf_id    (s_chase_pf_id),
      .s_chase_gen      (s_chase_gen),
      .s_direct_valid   (s_direct_valid),
      .s_direct_va      (s_direct_va),
      .s_direct_va_ok   (s_direct_va_ok),
      .s_direct_canon   (s_direct_canon),
      .s_direct_null    (s_direct_null),
      .s_direct_pf_id   (s_direct_pf_id),
      .s_direct_gen     (s_direct_gen),
      .s_stride_valid   (s_stride_valid),
      .s_stride_va      (s_stride_va),
      .s_stride_va_ok   (s_stride_va_ok),
      .s_stride_pf_id   (s_stride_pf_id),
      .s_stride_gen     (s_stride_gen),
      .m_valid          (cand_valid),
      .m_pop            (check_pop),
      .m_pick_vread     (pick_vread),
      .m_pick_chase     (pick_chase),
      .m_pick_direct    (pick_direct),
      .m_pick_stride    (pick_stride),
      .m_type           (cand_type),
      .m_vpn            (cand_vpn),
      .m_offset         (cand_offset),
      .m_canon          (cand_canon),
      .m_null           (cand_null),
      .m_cross          (cand_cross),
      .m_pf_id          (cand_pf_id),
      .m_owner          (cand_owner),
      .m_owner_gen      (cand_owner_gen),
      .m_gen            (cand_gen),
      .vread_drop       (vread_drop),
      .chase_drop       (chase_drop),
      .direct_drop      (direct_drop),
      .stride_drop      (stride_drop),
      .vread_count      (vread_count),
      .chase_count      (chase_count),
      .direct_count     (direct_count),
      .stride_count     (stride_count)
  );

  assign m_dis_pf_id = cand_pf_id;

  mpf_xlat_check u_check (
      .ctrl_en       (ctrl_en),
      .ctrl_stride_en(ctrl_stride_en),
      .ctrl_direct_en(ctrl_direct_en),
      .ctrl_chase_en (ctrl_chase_en),
      .ctx_gen       (ctx_gen),
      .xlat_en       (s_ctx_xlat_en),
      .cand_valid    (cand_valid),
      .pick_vread    (pick_vread),
      .pick_chase    (pick_chase),
      .pick_direct   (pick_direct),
      .pick_stride   (pick_stride),
      .cand_gen      (cand_gen),
      .cand_link     (cand_pf_id[`MPF_PF_ID_LINK_BIT]),
      .cand_canon    (cand_canon),
      .cand_null     (cand_null),
      .cand_cross    (cand_cross),
      .s_dis_disabled(s_dis_disabled),
      .tlb_hit       (tlb_hit),
      .tlb_fault     (tlb_fault),
      .tlb_perm      (tlb_perm),
      .missq_full    (missq_full),
      .out_free      (out_free),
      .replay_take   (replay_take),
      .check_stale   (check_stale),
      .check_disabled(check_disabled),
      .check_xlat_off(check_xlat_off),
      .check_noncanon(check_noncanon),
      .check_null    (check_null),
      .check_cross   (check_cross),
      .check_fault   (check_fault),
      .check_perm    (check_perm),
      .check_missq   (check_missq),
      .check_park    (check_park),
      .check_drop    (check_drop),
      .check_take    (check_take),
      .check_pop     (check_pop),
      .check_reason  (check_reason)
  );


  // micro-TLB
  assign tlb_clear = s_ctx_switch || s_ctx_flush;

  mpf_xlat_utlb u_utlb (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (tlb_clear),
      .lookup_vpn  (cand_vpn),
      .lookup_hit  (tlb_hit),
      .lookup_match(tlb_match),
      .lookup_ppn  (tlb_ppn),
      .lookup_fault(tlb_fault),
      .lookup_perm (tlb_perm),
      .fill_valid  (fill_valid),
      .fill_vpn    (fill_vpn),
      .fill_ppn    (fill_ppn),
      .fill_fault  (fill_fault),
      .fill_perm   (fill_perm)
  );

  // miss queue and walks
  mpf_xlat_missq #(
      .WIDTH(MISS_W)
  ) u_missq (
      .clk(clk),
      .rst_n(rst_n),
      .rst_por_n(rst_por_n),
      .clear(s_ctx_switch),
      .flush(s_ctx_flush),
      .hold(s_ctx_switch),
      .asid(s_ctx_asid),
      .s_push_valid(check_park),
      .s_push_vpn(cand_vpn),
      .s_push_data({cand_gen, cand_owner_gen, cand_owner, cand_pf_id, cand_type, cand_offset}),
      .full(missq_full),
      .count(missq_count),
      .m_head_valid(head_valid),
      .m_head_dead(head_dead),
      .m_head_done(head_done),
      .m_head_fault(head_fault),
      .m_head_perm(head_perm),
      .m_head_ppn(head_ppn),
      .m_head_vpn(head_vpn),
      .m_head_data(head_word),
      .m_head_pop(head_pop),
      .m_tlb_req_valid(m_tlb_req_valid),
      .m_tlb_req_ready(m_tlb_req_ready),
      .m_tlb_req_id(m_tlb_req_id),
      .m_tlb_req_vpn(m_tlb_req_vpn),
      .m_tlb_req_asid(m_tlb_req_asid),
      .m_tlb_rsp_valid(m_tlb_rsp_valid),
      .m_tlb_rsp_id(m_tlb_rsp_id),
      .m_tlb_rsp_vpn(m_tlb_rsp_vpn),
      .m_tlb_rsp_asid(m_tlb_rsp_asid),
      .m_tlb_rsp_ppn(m_tlb_rsp_ppn),
      .m_tlb_rsp_fault(m_tlb_rsp_fault),
      .m_tlb_rsp_perm(m_tlb_rsp_r && m_tlb_rsp_u && m_tlb_rsp_cacheable),
      .m_fill_valid(fill_valid),
      .m_fill_vpn(fill_vpn),
      .m_fill_ppn(fill_ppn),
      .m_fill_fault(fill_fault),
      .m_fill_perm(fill_perm),
      .walk_sent(walk_sent),
      .rsp_discard(rsp_discard)
  );

  assign m_tlb_rsp_ready = rst_n;

  // replay in arrival order
  assign head_ready = head_valid && !s_ctx_switch;
  assign head_vread = head_word[MISS_TYPE+:`MPF_REQ_TYPE_W] == `MPF_REQ_VREAD;
  assign replay_stale = head_ready && head_dead;
  assign replay_xlat_off = head_ready && !head_dead && head_done && !s_ctx_xlat_en;
  assign replay_fault = head_ready && !head_dead && head_done && s_ctx_xlat_en && head_fault;
  assign replay_perm = head_ready && !head_dead && head_done && s_ctx_xlat_en && !head_fault &&
      !head_perm;
  assign replay_drop = replay_stale || replay_xlat_off || replay_fault || replay_perm;
  assign replay_take = head_ready && !head_dead && head_done && s_ctx_xlat_en && !head_fault &&
      head_perm && out_free;
  assign head_pop = replay_drop || replay_take;

  always @* begin
    replay_reason = `MPF_NOTE_OTHER;
    if (replay_fault) begin
      replay_reason = `MPF_NOTE_FAULT;
    end else if (replay_perm) begin
      replay_reason = `MPF_NOTE_PERM;
    end
  end

  // output register, whose request is of the old context in a switch cycle
  assign out_gen_ok = out_gen_reg == ctx_gen;
  assign out_current = out_gen_ok && !s_ctx_switch;
  assign out_tgen_ok = out_tgen_reg == tgen_reg;
  assign m_xreq_valid = out_valid_reg && out_current && out_tgen_ok && s_ctx_xlat_en && rst_n;
  assign out_accept = m_xreq_valid && m_xreq_ready;
  assign out_stale = out_valid_reg && !(out_current && out_tgen_ok && s_ctx_xlat_en);
  assign out_free = !out_valid_reg || out_accept || out_stale;
  assign out_load = replay_take || check_take;
  assign out_drop_stale = out_stale && !out_current;
  assign out_drop_tlb_stale = out_stale && out_current && !out_tgen_ok;
  assign out_drop_xlat_off = out_stale && out_current && out_tgen_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_load || (out_valid_reg && !out_accept && !out_stale);
    end
  end

  always @(posedge clk) begin
    if (replay_take) begin
      out_type_reg      <= head_word[MISS_TYPE+:`MPF_REQ_TYPE_W];
      out_ppn_reg       <= head_ppn;
      out_vpn_reg       <= head_vpn;
      out_offset_reg    <= head_word[OFFSET_W-1:0];
      out_pf_id_reg     <= head_word[MISS_PF_ID+:`MPF_PF_ID_W];
      out_gen_reg       <= head_word[MISS_GEN+:`MPF_GEN_W];
      out_tgen_reg      <= tgen_reg;
      out_owner_reg     <= head_word[MISS_OWNER+:`MPF_CHASE_IDX_W];
      out_owner_gen_reg <= head_word[MISS_OWNER_GEN+:`MPF_CHASE_GEN_W];
    end else if (check_take) begin
      out_type_reg      <= cand_type;
      out_ppn_reg       <= tlb_ppn;
      out_vpn_reg       <= cand_vpn;
      out_offset_reg    <= cand_offset;
      out_pf_id_reg     <= cand_pf_id;
      out_gen_reg       <= cand_gen;
      out_tgen_reg      <= tgen_reg;
      out_owner_reg     <= cand_owner;
      out_owner_gen_reg <= cand_owner_gen;
    end
  end

  assign m_xreq_type = out_type_reg;
  assign m_xreq_pa_line = {out_ppn_reg, out_offset_reg[OFFSET_W-1:3]};
  assign m_xreq_va_line = {
    {(`MPF_VA_W - `MPF_CANON_MSB - 1) {out_vpn_reg[`MPF_VPN_W-1]}},
    out_vpn_reg,
    out_offset_reg[OFFSET_W-1:3]
  };
  assign m_xreq_word = out_offset_reg[2:0];
  assign m_xreq_pf_id = out_pf_id_reg;
  assign m_xreq_gen = out_gen_reg;
  assign m_xreq_tgen = out_tgen_reg;
  assign m_xreq_owner = out_owner_reg;
  assign m_xreq_owner_gen = out_owner_gen_reg;

  // drop notices, only for value reads of the current context
  assign note_valid[0] = vread_drop && (s_vread_gen == ctx_gen) && !s_ctx_switch;
  assign note_word[0*NOTE_W+:NOTE_W] = {s_vread_owner, s_vread_owner_gen, `MPF_NOTE_OTHER};

  assign note_valid[1] = check_drop && pick_vread && !check_stale;
  assign note_word[1*NOTE_W+:NOTE_W] = {cand_owner, cand_owner_gen, check_reason};

  assign note_valid[2] = replay_drop && head_vread && (head_word[MISS_GEN+:`MPF_GEN_W] == ctx_gen);
  assign note_word[2*NOTE_W+:NOTE_W] = {
    head_word[MISS_OWNER+:`MPF_CHASE_IDX_W],
    head_word[MISS_OWNER_GEN+:`MPF_CHASE_GEN_W],
    replay_reason
  };

  assign note_valid[3] = (out_drop_tlb_stale || out_drop_xlat_off) &&
      (out_type_reg == `MPF_REQ_VREAD);
  assign note_word[3*NOTE_W+:NOTE_W] = {out_owner_reg, out_owner_gen_reg, `MPF_NOTE_OTHER};

  mpf_xlat_queue #(
      .DEPTH  (NOTE_DEPTH),
      .WIDTH  (NOTE_W),
      .LANES  (NOTE_LANES),
      .BYPASS (0),
      .COUNT_W(NOTE_COUNT_W)
  ) u_notes (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (s_ctx_switch),
      .s_valid(note_valid),
      .s_data (note_word),
      .s_drop (note_lost),
      .m_valid(note_head_valid),
      .m_ready(1'b1),
      .m_data (note_head),
      .count  (note_count)
  );

  assign m_xnote_valid = note_head_valid && rst_n;
  assign m_xnote_owner = note_head[NOTE_OWNER+:`MPF_CHASE_IDX_W];
  assign m_xnote_owner_gen = note_head[NOTE_OWNER_GEN+:`MPF_CHASE_GEN_W];
  assign m_xnote_reason = note_head[`MPF_NOTE_W-1:0];

  // entries cleared by a switch can outnumber one counter increment, so they are
  // counted as stale from a backlog over the following cycles.
  assign cleared = s_ctx_switch ? ({{(BACKLOG_W - QUEUE_COUNT_W) {1'b0}}, vread_count} +
                                 {{(BACKLOG_W - QUEUE_COUNT_W) {1'b0}}, chase_count} +
                                 {{(BACKLOG_W - QUEUE_COUNT_W) {1'b0}}, direct_count} +
                                 {{(BACKLOG_W - QUEUE_COUNT_W) {1'b0}}, stride_count} +
                                 {{(BACKLOG_W - 3) {1'b0}}, missq_count}) : {BACKLOG_W{1'b0}};
  assign backlog_emit = (backlog_reg > BACKLOG_EMIT_MAX) ? BACKLOG_EMIT_MAX : backlog_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      backlog_reg <= {BACKLOG_W{1'b0}};
    end else begin
      backlog_reg <= backlog_reg - backlog_emit + cleared;
    end
  end

  // event counts
  always @* begin : p_cnt
    integer c;

    for (c = 0; c < `MPF_NUM_CNT; c = c + 1) begin
      cnt[c] = {`MPF_CNT_INC_W{1'b0}};
    end
    cnt[`MPF_CNT_DROP_QUEUE_VREAD] = {2'b00, vread_drop};
    cnt[`MPF_CNT_DROP_QUEUE_CHASE] = {2'b00, chase_drop};
    cnt[`MPF_CNT_DROP_QUEUE_DIRECT] = {2'b00, direct_drop[0]} + {2'b00, direct_drop[1]};
    cnt[`MPF_CNT_DROP_QUEUE_STRIDE] = {2'b00, stride_drop};
    cnt[`MPF_CNT_DROP_STALE] = backlog_emit[`MPF_CNT_INC_W-1:0] + {2'b00, check_stale} +
        {2'b00, out_drop_stale};
    cnt[`MPF_CNT_DROP_DISABLED] = {2'b00, check_disabled};
    cnt[`MPF_CNT_DROP_XLAT_OFF] = {2'b00, check_xlat_off} + {2'b00, replay_xlat_off} +
        {2'b00, out_drop_xlat_off};
    cnt[`MPF_CNT_DROP_NONCANON] = {2'b00, check_noncanon};
    cnt[`MPF_CNT_DROP_NULL] = {2'b00, check_null};
    cnt[`MPF_CNT_DROP_CROSS] = {2'b00, check_cross};
    cnt[`MPF_CNT_DROP_FAULT] = {2'b00, check_fault} + {2'b00, replay_fault};
    cnt[`MPF_CNT_DROP_PERM] = {2'b00, check_perm} + {2'b00, replay_perm};
    cnt[`MPF_CNT_DROP_MISSQ] = {2'b00, check_missq};
    cnt[`MPF_CNT_DROP_TLB_STALE] = {2'b00, replay_stale} + {2'b00, out_drop_tlb_stale};
    cnt[`MPF_CNT_DROP_TLB_UNMATCHED] = {2'b00, rsp_discard};
    cnt[`MPF_CNT_WALKS] = {2'b00, walk_sent};
  end

  generate
    for (g = 0; g < `MPF_NUM_CNT; g = g + 1) begin : g_cnt
      assign m_cnt_inc[g*`MPF_CNT_INC_W+:`MPF_CNT_INC_W] = cnt[g];
    end
  endgenerate

endmodule
