`include "mpf_defs.vh"

module mpf_xlat_missq #(
    parameter integer WIDTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire rst_por_n,
    input wire clear,
    input wire flush,
    input wire hold,

    input wire [`MPF_ASID_W-1:0] asid,

    // parked candidates
    input  wire                  s_push_valid,
    input  wire [`MPF_VPN_W-1:0] s_push_vpn,
    input  wire [     WIDTH-1:0] s_push_data,
    output wire                  full,
    output wire [           2:0] count,

    // oldest entry
    output wire                  m_head_valid,
    output wire                  m_head_dead,
    output wire                  m_head_done,
    output wire                  m_head_fault,
    output wire                  m_head_perm,
    output wire [`MPF_PPN_W-1:0] m_head_ppn,
    output wire [`MPF_VPN_W-1:0] m_head_vpn,
    output wire [     WIDTH-1:0] m_head_data,
    input  wire                  m_head_pop,

    // walks
    output wire                     m_tlb_req_valid,
    input  wire                     m_tlb_req_ready,
    output wire [`MPF_TLB_ID_W-1:0] m_tlb_req_id,
    output wire [   `MPF_VPN_W-1:0] m_tlb_req_vpn,
    output wire [  `MPF_ASID_W-1:0] m_tlb_req_asid,
    input  wire                     m_tlb_rsp_valid,
    input  wire [`MPF_TLB_ID_W-1:0] m_tlb_rsp_id,
    input  wire [   `MPF_VPN_W-1:0] m_tlb_rsp_vpn,
    input  wire [  `MPF_ASID_W-1:0] m_tlb_rsp_asid,
    input  wire [   `MPF_PPN_W-1:0] m_tlb_rsp_ppn,
    input  wire                     m_tlb_rsp_fault,
    input  wire                     m_tlb_rsp_perm,

    // micro-TLB fill
    output wire                  m_fill_valid,
    output wire [`MPF_VPN_W-1:0] m_fill_vpn,
    output wire [`MPF_PPN_W-1:0] m_fill_ppn,
    output wire                  m_fill_fault,
    output wire                  m_fill_perm,

    // events
    output wire walk_sent,
    output wire rsp_discard
);

  localparam integer DEPTH = `MPF_MISSQ_DEPTH;
  localparam integer WALKS = `MPF_WALKS;
  localparam [2:0] FULL = DEPTH[2:0];

  localparam [1:0] MISS_NEED = 2'd0;
  localparam [1:0] MISS_WAIT = 2'd1;
  localparam [1:0] MISS_DONE = 2'd2;

  // entries, oldest at 0
  reg  [              2:0] count_reg;
  reg  [        DEPTH-1:0] dead_reg;
  reg  [              1:0] state_reg     [0:DEPTH-1];
  reg  [`MPF_TLB_ID_W-1:0] walk_reg      [0:DEPTH-1];
  reg  [        WALKS-1:0] block_reg     [0:DEPTH-1];
  reg  [   `MPF_VPN_W-1:0] vpn_reg       [0:DEPTH-1];
  reg  [   `MPF_PPN_W-1:0] ppn_reg       [0:DEPTH-1];
  reg  [        DEPTH-1:0] fault_reg;
  reg  [        DEPTH-1:0] perm_reg;
  reg  [        WIDTH-1:0] data_reg      [0:DEPTH-1];

  // walk slots and the request register
  reg  [        WALKS-1:0] busy_reg;
  reg  [        WALKS-1:0] stale_reg;
  reg  [        WALKS-1:0] reserved_reg;
  reg  [   `MPF_VPN_W-1:0] slot_vpn_reg  [0:WALKS-1];
  reg  [  `MPF_ASID_W-1:0] slot_asid_reg [0:WALKS-1];
  reg                      req_valid_reg;
  reg                      req_fresh_reg;
  reg  [`MPF_TLB_ID_W-1:0] req_id_reg;
  reg  [   `MPF_VPN_W-1:0] req_vpn_reg;
  reg  [  `MPF_ASID_W-1:0] req_asid_reg;

  // entries after this cycle's walk events
  reg  [        DEPTH-1:0] upd_dead;
  reg  [              1:0] upd_state     [0:DEPTH-1];
  reg  [`MPF_TLB_ID_W-1:0] upd_walk      [0:DEPTH-1];
  reg  [        WALKS-1:0] upd_block     [0:DEPTH-1];
  reg  [   `MPF_PPN_W-1:0] upd_ppn       [0:DEPTH-1];
  reg  [        DEPTH-1:0] upd_fault;
  reg  [        DEPTH-1:0] upd_perm;

  // new entry
  reg  [              1:0] push_state;
  reg  [`MPF_TLB_ID_W-1:0] push_walk;
  reg  [        WALKS-1:0] push_block;
  reg  [   `MPF_PPN_W-1:0] push_ppn;
  reg                      push_fault;
  reg                      push_perm;

  reg  [        DEPTH-1:0] eligible;
  reg  [              1:0] issue_entry;
  reg  [`MPF_TLB_ID_W-1:0] issue_slot;
  wire                     any_eligible;
  wire                     any_slot;
  wire                     issue;
  wire [   `MPF_VPN_W-1:0] issue_vpn;

  wire [        WALKS-1:0] slot_sent;
  wire                     rsp_hit;
  wire                     rsp_live;
  wire [        WALKS-1:0] slot_free;
  wire [        WALKS-1:0] reserve_free;
  wire [        WALKS-1:0] slot_release;
  wire [        WALKS-1:0] slot_open;
  wire                     req_shown;
  wire                     req_accept;
  wire                     req_withdraw;
  wire                     pop;

  genvar g;

  assign pop = m_head_pop && (count_reg != 3'd0);

  // response matching
  generate
    for (g = 0; g < WALKS; g = g + 1) begin : g_slot
      assign slot_sent[g] = busy_reg[g] && !(req_valid_reg && (req_id_reg == g[`MPF_TLB_ID_W-1:0]));
      assign slot_free[g] = rsp_hit && (m_tlb_rsp_id == g[`MPF_TLB_ID_W-1:0]);
      assign reserve_free[g] = m_tlb_rsp_valid && reserved_reg[g] &&
          (m_tlb_rsp_id == g[`MPF_TLB_ID_W-1:0]) && (slot_vpn_reg[g] == m_tlb_rsp_vpn) &&
          (slot_asid_reg[g] == m_tlb_rsp_asid);
    end
  endgenerate

  assign rsp_hit = m_tlb_rsp_valid && slot_sent[m_tlb_rsp_id] &&
      (slot_vpn_reg[m_tlb_rsp_id] == m_tlb_rsp_vpn) && (slot_asid_reg[m_tlb_rsp_id] == m_tlb_rsp_asid);

  // an answer in the cycle of a flush or switch may predate the event, so it is discarded
  assign rsp_live = rsp_hit && !stale_reg[m_tlb_rsp_id] && !flush && !clear;
  assign rsp_discard = m_tlb_rsp_valid && !rsp_live;

  assign m_fill_valid = rsp_live;
  assign m_fill_vpn = m_tlb_rsp_vpn;
  assign m_fill_ppn = m_tlb_rsp_ppn;
  assign m_fill_fault = m_tlb_rsp_fault;
  assign m_fill_perm = m_tlb_rsp_perm;

  // walk issue, oldest entry that needs one
  always @* begin : p_eligible
    integer j;
    integer s;

    for (j = 0; j < DEPTH; j = j + 1) begin
      eligible[j] = (j < count_reg) && !dead_reg[j] && (state_reg[j] == MISS_NEED) &&
          (block_reg[j] == {WALKS{1'b0}});
    end
    issue_entry = 2'd0;
    for (j = DEPTH - 1; j >= 0; j = j - 1) begin
      if (eligible[j]) begin
        issue_entry = j[1:0];
      end
    end
    issue_slot = {`MPF_TLB_ID_W{1'b0}};
    for (s = WALKS - 1; s >= 0; s = s - 1) begin
      if (slot_open[s]) begin
        issue_slot = s[`MPF_TLB_ID_W-1:0];
      end
    end
  end

  assign slot_release = slot_free | reserve_free;
  assign slot_open = ~busy_reg & ~reserved_reg;
  assign any_eligible = |eligible;
  assign any_slot = |slot_open;
  assign issue = any_eligible && any_slot && !hold && !flush && (!req_valid_reg || m_tlb_req_ready);
  assign issue_vpn = vpn_reg[issue_entry];

  // entry updates
  always @* begin : p_upd_dead
    integer j;

    for (j = 0; j < DEPTH; j = j + 1) begin
      upd_dead[j]  = dead_reg[j] || flush;
      upd_state[j] = state_reg[j];
      upd_walk[j]  = walk_reg[j];
      upd_block[j] = block_reg[j] & ~slot_release;
      upd_ppn[j]   = ppn_reg[j];
      upd_fault[j] = fault_reg[j];
      upd_perm[j]  = perm_reg[j];
      if ((state_reg[j] == MISS_WAIT) && rsp_live && (walk_reg[j] == m_tlb_rsp_id)) begin
        upd_state[j] = MISS_DONE;
        upd_ppn[j]   = m_tlb_rsp_ppn;
        upd_fault[j] = m_tlb_rsp_fault;
        upd_perm[j]  = m_tlb_rsp_perm;
      end
      if ((state_reg[j] == MISS_NEED) && issue && (vpn_reg[j] == issue_vpn)) begin
        upd_state[j] = MISS_WAIT;
        upd_walk[j]  = issue_slot;
        upd_block[j] = {WALKS{1'b0}};
      end
    end
  end

  // state of a new entry
  always @* begin : p_push_state
    integer s;

    push_state = MISS_NEED;
    push_walk  = {`MPF_TLB_ID_W{1'b0}};
    push_block = {WALKS{1'b0}};
    push_ppn   = m_tlb_rsp_ppn;
    push_fault = m_tlb_rsp_fault;
    push_perm  = m_tlb_rsp_perm;
    for (s = 0; s < WALKS; s = s + 1) begin
      if (busy_reg[s] && (slot_vpn_reg[s] == s_push_vpn)) begin
        if (stale_reg[s]) begin
          push_block[s] = !slot_free[s];
        end else begin
          push_state = MISS_WAIT;
          push_walk  = s[`MPF_TLB_ID_W-1:0];
        end
      end
      if (reserved_reg[s] && (slot_vpn_reg[s] == s_push_vpn)) begin
        push_block[s] = !reserve_free[s];
      end
    end
    if (issue && (issue_vpn == s_push_vpn)) begin
      push_state = MISS_WAIT;
      push_walk  = issue_slot;
    end
    if (rsp_live && (m_tlb_rsp_vpn == s_push_vpn)) begin
      push_state = MISS_DONE;
    end
  end

  // shift, then append
  always @(posedge clk) begin : p_dead
    integer j;

    for (j = 0; j < DEPTH; j = j + 1) begin
      if (j[2:0] + {2'b00, pop} < count_reg) begin
        if (pop && (j < DEPTH - 1)) begin
          dead_reg[j]  <= upd_dead[j+1];
          state_reg[j] <= upd_state[j+1];
          walk_reg[j]  <= upd_walk[j+1];
          block_reg[j] <= upd_block[j+1];
          vpn_reg[j]   <= vpn_reg[j+1];
          ppn_reg[j]   <= upd_ppn[j+1];
          fault_reg[j] <= upd_fault[j+1];
          perm_reg[j]  <= upd_perm[j+1];
          data_reg[j]  <= data_reg[j+1];
        end else begin
          dead_reg[j]  <= upd_dead[j];
          state_reg[j] <= upd_state[j];
          walk_reg[j]  <= upd_walk[j];
          block_reg[j] <= upd_block[j];
          ppn_reg[j]   <= upd_ppn[j];
          fault_reg[j] <= upd_fault[j];
          perm_reg[j]  <= upd_perm[j];
        end
      end else if (s_push_valid && (j[2:0] + {2'b00, pop} == count_reg)) begin
        dead_reg[j]  <= flush;
        state_reg[j] <= push_state;
        walk_reg[j]  <= push_walk;
        block_reg[j] <= push_block;
        vpn_reg[j]   <= s_push_vpn;
        ppn_reg[j]   <= push_ppn;
        fault_reg[j] <= push_fault;
        perm_reg[j]  <= push_perm;
        data_reg[j]  <= s_push_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg <= 3'd0;
    end else begin
      count_reg <= count_reg + {2'b00, s_push_valid} - {2'b00, pop};
    end
  end

  // walk slots
  always @(posedge clk) begin : p_busy
    integer s;

    if (!rst_n) begin
      busy_reg  <= {WALKS{1'b0}};
      stale_reg <= {WALKS{1'b0}};
    end else begin
      for (s = 0; s < WALKS; s = s + 1) begin
        if (slot_free[s]) begin
          busy_reg[s] <= 1'b0;
        end else if (issue && (issue_slot == s[`MPF_TLB_ID_W-1:0])) begin
          busy_reg[s]  <= 1'b1;
          stale_reg[s] <= 1'b0;
        end else if (req_withdraw && (req_id_reg == s[`MPF_TLB_ID_W-1:0])) begin
          busy_reg[s] <= 1'b0;
        end else if (clear || flush) begin
          stale_reg[s] <= 1'b1;
        end
      end
    end
  end

  // The L2 TLB still answers a walk it accepted before a reset by rst_n alone, so that
  // slot is kept from reuse until the answer. Only the power-on reset clears it.
  always @(posedge clk) begin
    if (!rst_por_n) begin
      reserved_reg <= {WALKS{1'b0}};
    end else if (!rst_n) begin
      reserved_reg <= reserved_reg | slot_sent;
    end else begin
      reserved_reg <= reserved_reg & ~reserve_free;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      slot_vpn_reg[issue_slot]  <= issue_vpn;
      slot_asid_reg[issue_slot] <= asid;
    end
  end

  // request register
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_fresh_reg <= 1'b0;
    end else begin
      req_fresh_reg <= issue;
      if (issue) begin
        req_valid_reg <= 1'b1;
      end else if (req_accept || req_withdraw) begin
        req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      req_id_reg   <= issue_slot;
      req_vpn_reg  <= issue_vpn;
      req_asid_reg <= asid;
    end
  end

  // A request raised in the cycle before a switch would first be shown in the switch
  // cycle with the old ASID, so it is never shown. One shown earlier can still transfer,
  // and is withdrawn at the end of the switch cycle otherwise.
  assign req_shown = req_valid_reg && !(clear && req_fresh_reg);
  assign req_accept = req_shown && rst_n && m_tlb_req_ready;
  assign req_withdraw = clear && req_valid_reg && !req_accept;

  assign m_tlb_req_valid = req_shown && rst_n;
  assign m_tlb_req_id = req_id_reg;
  assign m_tlb_req_vpn = req_vpn_reg;
  assign m_tlb_req_asid = req_asid_reg;

  assign full = count_reg == FULL;
  assign count = count_reg;

  assign m_head_valid = count_reg != 3'd0;
  assign m_head_dead = dead_reg[0];
  assign m_head_done = state_reg[0] == MISS_DONE;
  assign m_head_fault = fault_reg[0];
  assign m_head_perm = perm_reg[0];
  assign m_head_ppn = ppn_reg[0];
  assign m_head_vpn = vpn_reg[0];
  assign m_head_data = data_reg[0];

  assign walk_sent = req_accept;

endmodule
