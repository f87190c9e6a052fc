// L1D and L2 demand-hit feedback

typedef struct {
  bit [11:0] pf_id;
  bit l1;
} prefetched_t;

prefetched_t prefetched[bit [49:0]];
bit [11:0] fb_l1_q[$];
bit [11:0] fb_l2_q[$];
longint fb_l1_sent = 0;
longint fb_l2_sent = 0;

function automatic void feedback_track(bit [1:0] req_type, bit [49:0] line, bit [11:0] pf_id);
  prefetched_t entry;
  if (req_type == `MPF_REQ_VREAD) return;
  entry.pf_id = pf_id;
  entry.l1 = req_type == `MPF_REQ_PF_L1;
  prefetched[line] = entry;
endfunction

// the demand stream is the retired user loads, translated as the core would
function automatic void feedback_demand(longint unsigned va);
  longint ppn;
  int flags;
  bit [49:0] line;
  if (!fb_enable || !cur_xlat_en) return;
  if (mpf_env_walk(cur_asid, longint'(va[47:12]), ppn, flags) == 0) return;
  line = {ppn[43:0], va[11:6]};
  if (!prefetched.exists(line)) return;
  if (prefetched[line].l1) fb_l1_q.push_back(prefetched[line].pf_id);
  else fb_l2_q.push_back(prefetched[line].pf_id);
  prefetched.delete(line);
endfunction

function automatic void drive_feedback(bit in_reset);
  s_fb_l1_valid = 1'b0;
  s_fb_l2_valid = 1'b0;
  s_fb_l1_pf_id = '0;
  s_fb_l2_pf_id = '0;
  if (fb_l1_q.size() > 0) begin
    s_fb_l1_valid = 1'b1;
    s_fb_l1_pf_id = fb_l1_q.pop_front();
    if (!in_reset) begin
      fb_l1_sent++;
      mpf_acc_feedback(cycle, int'(s_fb_l1_pf_id));
    end
  end
  if (fb_l2_q.size() > 0) begin
    s_fb_l2_valid = 1'b1;
    s_fb_l2_pf_id = fb_l2_q.pop_front();
    if (!in_reset) begin
      fb_l2_sent++;
      mpf_acc_feedback(cycle, int'(s_fb_l2_pf_id));
    end
  end
endfunction
