`include "mpf_defs.vh"

module mpf_link_checker #(
    parameter integer SLOT_W  = 217,
    parameter integer E_SLOTS = 80 + `MPF_LINK_TAG_W,
    parameter integer ENTRY_W = E_SLOTS + `MPF_LINK_SLOTS * SLOT_W
) (
    input wire clk,
    input wire rst_n,
    input wire [`MPF_GEN_W-1:0] ctx_gen,

    input wire [`MPF_LINK_QUEUE_PTR_W:0] queue_count_0,
    input wire [`MPF_LINK_QUEUE_PTR_W:0] queue_count_1,
    input wire [1:0] queue_pop,
    input wire [1:0] queue_head_valid,
    input wire [1:0] queue_push_0,
    input wire [1:0] queue_push_1,
    input wire [1:0] bypass,

    input wire [1:0] s3_op,
    input wire [1:0] s3_forward,
    input wire [1:0] wb_valid,
    input wire [1:0] index_match,
    input wire [1:0] write_en,
    input wire [1:0] hit,
    input wire [ENTRY_W-1:0] read_entry_0,
    input wire [ENTRY_W-1:0] read_entry_1,
    input wire [ENTRY_W-1:0] write_entry_0,
    input wire [ENTRY_W-1:0] write_entry_1,

    input wire [`MPF_REC_LANES-1:0] m_cand_valid,
    input wire [`MPF_REC_LANES*`MPF_GEN_W-1:0] m_cand_gen,

    input wire [1:0] queue_accept_0,
    input wire [1:0] queue_accept_1,

    input wire [1:0] fast_ok_equal,
    input wire [1:0] fast_compare_equal,
    input wire [1:0] low_sum_equal,

    input wire [`MPF_OB_ENTRIES-1:0] ob_valid,
    input wire [`MPF_OB_ENTRIES-1:0] ob_stale,
    input wire [`MPF_OB_ENTRIES*`MPF_OB_ENTRIES-1:0] ob_older,

    input wire [1:0] s2_op,
    input wire [2*(`MPF_OB_ENTRIES+1)-1:0] ob_cand,
    input wire [2*(`MPF_OB_ENTRIES+1)-1:0] ob_remove
);

  localparam integer BW = `MPF_BETA_W;
  localparam [BW-1:0] UNUSABLE = {1'b1, {(BW - 1) {1'b0}}};

  // the marker is stored on a mismatch, which leaves Q at 2 or below, and it
  // never matches, so a marker beta never carries Q = 3
  function automatic logic unusable_ok(input logic [ENTRY_W-1:0] entry);
    unusable_ok = 1'b1;
    for (int s = 0; s < `MPF_LINK_SLOTS; s++) begin
      for (int a = 0; a < `MPF_ALPHAS; a++) begin
        if (entry[E_SLOTS+s*SLOT_W+1+`MPF_HASH_W+a*(BW+2)+:BW] == UNUSABLE &&
            entry[E_SLOTS+s*SLOT_W+1+`MPF_HASH_W+a*(BW+2)+BW+:2] == 2'd3) begin
          unusable_ok = 1'b0;
        end
      end
    end
  endfunction

  // an update moves Q by one step at most; only a slot taken for a new
  // consumer starts again at Q = 0
  function automatic logic q_step_ok(input logic [ENTRY_W-1:0] entry_old,
                                     input logic [ENTRY_W-1:0] entry_new);
    logic [1:0] q_old;
    logic [1:0] q_new;
    logic kept;
    logic taken;
    q_step_ok = 1'b1;
    for (int s = 0; s < `MPF_LINK_SLOTS; s++) begin
      kept = entry_old[E_SLOTS+s*SLOT_W] &&
          entry_old[E_SLOTS+s*SLOT_W+1+:`MPF_HASH_W] == entry_new[E_SLOTS+s*SLOT_W+1+:`MPF_HASH_W];
      taken = entry_new[E_SLOTS+s*SLOT_W] && !kept;
      for (int a = 0; a < `MPF_ALPHAS; a++) begin
        q_old = entry_old[E_SLOTS+s*SLOT_W+1+`MPF_HASH_W+a*(BW+2)+BW+:2];
        q_new = entry_new[E_SLOTS+s*SLOT_W+1+`MPF_HASH_W+a*(BW+2)+BW+:2];
        if (kept && (int'(q_new) > int'(q_old) + 1 || int'(q_new) < int'(q_old) - 1)) begin
          q_step_ok = 1'b0;
        end
        if (taken && q_new != 2'd0) begin
          q_step_ok = 1'b0;
        end
      end
    end
  endfunction

  // age order is a strict order among live entries; it is stored once per
  // pair, so it is antisymmetric by construction and must be transitive
  function automatic logic age_ok(input logic [`MPF_OB_ENTRIES-1:0] valid,
                                  input logic [`MPF_OB_ENTRIES*`MPF_OB_ENTRIES-1:0] older);
    age_ok = 1'b1;
    for (int i = 0; i < `MPF_OB_ENTRIES; i++) begin
      for (int j = 0; j < `MPF_OB_ENTRIES; j++) begin
        if (valid[i] && valid[j] && older[i*`MPF_OB_ENTRIES+j]) begin
          for (int k = 0; k < `MPF_OB_ENTRIES; k++) begin
            if (valid[k] && older[j*`MPF_OB_ENTRIES+k] && !older[i*`MPF_OB_ENTRIES+k]) begin
              age_ok = 1'b0;
            end
          end
        end
      end
    end
  endfunction

  // entries left stale by a switch are older than every other entry, so the
  // oldest entry is stale whenever one is
  function automatic logic stale_oldest_ok(input logic [`MPF_OB_ENTRIES-1:0] valid,
                                           input logic [`MPF_OB_ENTRIES-1:0] stale,
                                           input logic [`MPF_OB_ENTRIES*`MPF_OB_ENTRIES-1:0] older);
    stale_oldest_ok = 1'b1;
    for (int i = 0; i < `MPF_OB_ENTRIES; i++) begin
      for (int j = 0; j < `MPF_OB_ENTRIES; j++) begin
        if (valid[i] && valid[j] && stale[i] && !stale[j] && !older[i*`MPF_OB_ENTRIES+j]) begin
          stale_oldest_ok = 1'b0;
        end
      end
    end
  endfunction

  // bank queues
  a_queue_0_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_0 <= `MPF_LINK_QUEUE_DEPTH);
  a_queue_1_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_1 <= `MPF_LINK_QUEUE_DEPTH);
  a_queue_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_pop & ~queue_head_valid) == 2'b00);

  // the queues are never cleared, so a push is lost only when the queue is full
  a_queue_0_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_push_0 != 2'b00 && queue_count_0 + 2 <= `MPF_LINK_QUEUE_DEPTH |->
                   queue_accept_0 == queue_push_0);
  a_queue_1_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_push_1 != 2'b00 && queue_count_1 + 2 <= `MPF_LINK_QUEUE_DEPTH |->
                   queue_accept_1 == queue_push_1);

  // one table op per bank and cycle
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_pop & bypass) == 2'b00);

  // forwarding picks the op that wrote last cycle
  a_forward_0 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[0] && s3_forward[0] |->
                   wb_valid[0] && index_match[0]);
  a_forward_1 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[1] && s3_forward[1] |->
                   wb_valid[1] && index_match[1]);

  // stored Q and beta
  a_unusable_0 :
  assert property (@(posedge clk) disable iff (!rst_n) write_en[0] |-> unusable_ok(write_entry_0));
  a_unusable_1 :
  assert property (@(posedge clk) disable iff (!rst_n) write_en[1] |-> unusable_ok(write_entry_1));

  a_q_step_0 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[0] && hit[0] |-> q_step_ok(
      read_entry_0, write_entry_0
  ));
  a_q_step_1 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[1] && hit[1] |-> q_step_ok(
      read_entry_1, write_entry_1
  ));

  // nothing of an old context leaves
  a_cand_gen_0 :
  assert property (@(posedge clk) disable iff (!rst_n) m_cand_valid[0] |->
                   m_cand_gen[0+:`MPF_GEN_W] == ctx_gen);
  a_cand_gen_1 :
  assert property (@(posedge clk) disable iff (!rst_n) m_cand_valid[1] |->
                   m_cand_gen[`MPF_GEN_W+:`MPF_GEN_W] == ctx_gen);

  // the range and marker test, the sum-addressed compare and beta_i of the
  // third stage equal the same results made from the full beta_i sums
  a_fast_ok_0 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[0] |-> fast_ok_equal[0]);
  a_fast_ok_1 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[1] |-> fast_ok_equal[1]);
  a_fast_compare_0 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[0] |-> fast_compare_equal[0]);
  a_fast_compare_1 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[1] |-> fast_compare_equal[1]);
  a_low_sum_0 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[0] |-> low_sum_equal[0]);
  a_low_sum_1 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_op[1] |-> low_sum_equal[1]);

  // observation buffer order
  a_ob_order :
  assert property (@(posedge clk) disable iff (!rst_n) age_ok(ob_valid, ob_older));
  a_ob_stale_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) stale_oldest_ok(
      ob_valid, ob_stale, ob_older
  ));

  // an op frees every observation it sees, whether its tag matches or not
  a_ob_free_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ob_remove[0+:`MPF_OB_ENTRIES+1] == (s2_op[0] ? ob_cand[0+:`MPF_OB_ENTRIES+1] : '0));
  a_ob_free_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ob_remove[`MPF_OB_ENTRIES+1+:`MPF_OB_ENTRIES+1] ==
                   (s2_op[1] ? ob_cand[`MPF_OB_ENTRIES+1+:`MPF_OB_ENTRIES+1] : '0));

endmodule

bind mpf_link mpf_link_checker u_link_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_gen(ctx_gen),
    .queue_count_0(g_bank[0].u_queue.count_reg),
    .queue_count_1(g_bank[1].u_queue.count_reg),
    .queue_pop(q_pop),
    .queue_head_valid(q_head_valid),
    .queue_push_0(q_push_valid[0]),
    .queue_push_1(q_push_valid[1]),
    .bypass(bypass),
    .s3_op({g_bank[1].u_bank.s3_op_reg, g_bank[0].u_bank.s3_op_reg}),
    .s3_forward({g_bank[1].u_bank.s3_forward_reg, g_bank[0].u_bank.s3_forward_reg}),
    .wb_valid({g_bank[1].u_bank.wb_valid_reg, g_bank[0].u_bank.wb_valid_reg}),
    .index_match({
      g_bank[1].u_bank.wb_index_reg == g_bank[1].u_bank.s3_index,
      g_bank[0].u_bank.wb_index_reg == g_bank[0].u_bank.s3_index
    }),
    .write_en({g_bank[1].u_bank.write_en, g_bank[0].u_bank.write_en}),
    .hit({g_bank[1].u_bank.s3_hit_reg, g_bank[0].u_bank.s3_hit_reg}),
    .read_entry_0(g_bank[0].u_bank.s3_entry),
    .read_entry_1(g_bank[1].u_bank.s3_entry),
    .write_entry_0(g_bank[0].u_bank.write_entry),
    .write_entry_1(g_bank[1].u_bank.write_entry),
    .m_cand_valid(m_cand_valid),
    .m_cand_gen(m_cand_gen),
    .queue_accept_0(q_push_accept[0]),
    .queue_accept_1(q_push_accept[1]),
    .fast_ok_equal({
      g_bank[1].u_bank.s3_obs_ok == g_bank[1].u_bank.u_beta.obs_ok_ref,
      g_bank[0].u_bank.s3_obs_ok == g_bank[0].u_bank.u_beta.obs_ok_ref
    }),
    .fast_compare_equal({
      g_bank[1].u_bank.u_update.fast_equal_ok, g_bank[0].u_bank.u_update.fast_equal_ok
    }),
    .low_sum_equal({g_bank[1].u_bank.u_beta.beta_i_equal, g_bank[0].u_bank.u_beta.beta_i_equal}),
    .ob_valid(u_ob.valid_reg),
    .ob_stale(u_ob.stale_reg),
    .ob_older(u_ob.older_flat),
    .s2_op({g_bank[1].u_bank.s2_op, g_bank[0].u_bank.s2_op}),
    .ob_cand(ob_cand),
    .ob_remove(ob_remove)
);
