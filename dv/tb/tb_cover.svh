// test plan cover points

localparam int StallCycles = 4;

// retire group decode
function automatic bit writes_int_rd(bit [31:0] insn);
  case (insn[6:0])
    7'h03, 7'h13, 7'h1b, 7'h33, 7'h3b, 7'h37, 7'h17, 7'h6f, 7'h67: return insn[11:7] != 5'd0;
    default: return 1'b0;
  endcase
endfunction

function automatic bit reads_int_reg(bit [31:0] insn, bit [4:0] register);
  bit rs1_used;
  bit rs2_used;
  case (insn[6:0])
    7'h03, 7'h07, 7'h13, 7'h1b, 7'h67, 7'h27: rs1_used = 1'b1;
    7'h23, 7'h2f, 7'h33, 7'h3b, 7'h63: rs1_used = 1'b1;
    default: rs1_used = 1'b0;
  endcase
  case (insn[6:0])
    7'h23, 7'h2f, 7'h33, 7'h3b, 7'h63: rs2_used = 1'b1;
    default: rs2_used = 1'b0;
  endcase
  return (rs1_used && insn[19:15] == register) || (rs2_used && insn[24:20] == register);
endfunction

function automatic bit user_load_lane(int lane);
  return s_ret_valid[lane] && s_ret_priv[lane*2+:2] == 2'b00 &&
      is_load_insn(s_ret_insn[lane*32+:32]);
endfunction

function automatic int group_user_loads();
  int loads = 0;
  for (int lane = 0; lane < 4; lane++) loads += int'(user_load_lane(lane));
  return loads;
endfunction

function automatic bit group_same_cycle_raw();
  for (int i = 0; i < 3; i++) begin
    bit [31:0] older = s_ret_insn[i*32+:32];
    if (!s_ret_valid[i] || !writes_int_rd(older)) continue;
    for (int j = i + 1; j < 4; j++)
    if (s_ret_valid[j] && reads_int_reg(s_ret_insn[j*32+:32], older[11:7])) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bit group_one_pc_two_loads();
  for (int i = 0; i < 3; i++)
  for (int j = i + 1; j < 4; j++)
  if (user_load_lane(i) && user_load_lane(j) && s_ret_pc[i*64+:64] == s_ret_pc[j*64+:64])
    return 1'b1;
  return 1'b0;
endfunction

// environment state
function automatic bit walk_in_flight();
  foreach (tlb_pending[i]) if (!tlb_pending[i].bogus && !tlb_pending[i].before_reset) return 1'b1;
  return tlb_presenting && !tlb_current.bogus && !tlb_current.before_reset;
endfunction

function automatic bit real_walk_answer();
  return m_tlb_rsp_valid && m_tlb_rsp_ready && !tlb_current.bogus && !tlb_current.before_reset;
endfunction

function automatic bit l2_answer_taken();
  return m_l2_rsp_valid && m_l2_rsp_ready;
endfunction

// Reads accepted in the cycle of the switch belong to the old context, so issued may be
// one past switch_cycle.
function automatic bit l2_answer_after_switch();
  return l2_answer_taken() && !l2_current.bogus && !l2_current.before_reset &&
      l2_current.issued <= switch_cycle + 1 && cycle > switch_cycle;
endfunction

function automatic bit l2_req_taken(bit [1:0] req_type);
  return m_l2_req_valid && m_l2_req_ready && m_l2_req_type == req_type;
endfunction

// producer pages by link index
longint producer_page[512];

initial foreach (producer_page[i]) producer_page[i] = -1;

function automatic bit [8:0] link_index(longint unsigned pc);
  bit [15:0] hash = pc[17:2] ^ pc[33:18] ^ {pc[1], 1'b0, pc[47:34]};
  return hash[8:0];
endfunction

// The producer is taken as the last user load whose PC hash has the link index, which is
// exact unless two load PCs of a test share an index.
always @(posedge clk) begin
  longint ppn;
  int flags;
  if (rst_n) begin
    for (int lane = 0; lane < 4; lane++) begin
      if (user_load_lane(lane)) begin
        if (mpf_env_walk(int'(s_ctx_asid), longint'(s_ret_va[lane*64+47-:36]), ppn, flags) == 0)
          ppn = -1;
        producer_page[link_index(s_ret_pc[lane*64+:64])] <= ppn;
      end
    end
  end
end

function automatic bit direct_page_cross_taken();
  longint page;
  if (!l2_req_taken(`MPF_REQ_PF_L1) || !m_l2_req_pf_id[11]) return 1'b0;
  page = producer_page[m_l2_req_pf_id[10:2]];
  return page >= 0 && page != longint'(m_l2_req_line[49:6]);
endfunction

// retire
same_cycle_raw :
cover property (@(posedge clk) disable iff (!rst_n) group_same_cycle_raw());

four_loads_in_group :
cover property (@(posedge clk) disable iff (!rst_n) group_user_loads() == 4);

one_pc_two_loads :
cover property (@(posedge clk) disable iff (!rst_n) group_one_pc_two_loads());

// context events
switch_with_retire :
cover property (@(posedge clk) disable iff (!rst_n) s_ctx_switch && s_ret_valid != '0);

switch_read_answered_late :
cover property (@(posedge clk) disable iff (!rst_n) l2_answer_after_switch());

flush_walk_in_flight :
cover property (@(posedge clk) disable iff (!rst_n) s_ctx_flush && walk_in_flight());

// walk answers
walk_fault :
cover property (@(posedge clk) disable iff (!rst_n) real_walk_answer() && m_tlb_rsp_fault);

walk_no_user :
cover property (@(posedge clk) disable iff (!rst_n)
    real_walk_answer() && !m_tlb_rsp_fault && !m_tlb_rsp_u);

// l2 channel
l2_req_withdrawn :
cover property (@(posedge clk) disable iff (!rst_n)
    m_l2_req_valid && !m_l2_req_ready ##1 !m_l2_req_valid);

l2_req_stalled :
cover property (@(posedge clk) disable iff (!rst_n)
    (m_l2_req_valid && !m_l2_req_ready) [* StallCycles]);

l2_rsp_error :
cover property (@(posedge clk) disable iff (!rst_n) l2_answer_taken() && m_l2_rsp_error);

l2_rsp_unmatched :
cover property (@(posedge clk) disable iff (!rst_n)
    l2_answer_taken() && (l2_current.bogus || l2_current.before_reset));

issue_pf_l2 :
cover property (@(posedge clk) disable iff (!rst_n) l2_req_taken(`MPF_REQ_PF_L2));

issue_pf_l1 :
cover property (@(posedge clk) disable iff (!rst_n) l2_req_taken(`MPF_REQ_PF_L1));

issue_vread :
cover property (@(posedge clk) disable iff (!rst_n) l2_req_taken(`MPF_REQ_VREAD));

direct_page_cross :
cover property (@(posedge clk) disable iff (!rst_n) direct_page_cross_taken());

// apb
apb_slverr :
cover property (@(posedge clk) disable iff (!rst_n)
    s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr);

// first cycle after reset
first_cycle_retire :
cover property (@(posedge clk) rst_n && !$past(rst_n) && s_ret_valid != '0);

first_cycle_switch :
cover property (@(posedge clk) rst_n && !$past(rst_n) && s_ctx_switch);

first_cycle_flush :
cover property (@(posedge clk) rst_n && !$past(rst_n) && s_ctx_flush);

first_cycle_feedback :
cover property (@(posedge clk) rst_n && !$past(rst_n) && (s_fb_l1_valid || s_fb_l2_valid));

first_cycle_l2_rsp :
cover property (@(posedge clk) rst_n && !$past(rst_n) && m_l2_rsp_valid);

first_cycle_tlb_rsp :
cover property (@(posedge clk) rst_n && !$past(rst_n) && m_tlb_rsp_valid);

first_cycle_apb :
cover property (@(posedge clk) rst_n && !$past(rst_n) && s_apb_psel);

// Sampled at the falling edge, where rst_n is driven. The valid output is gated by rst_n,
// so the request killed by a reset is only visible in the half cycle before it.
reset_with_l2_req :
cover property (@(negedge clk) rst_n && m_l2_req_valid ##1 !rst_n);
