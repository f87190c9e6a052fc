`include "mpf_defs.vh"

module mpf_top (
    input wire clk,
    input wire rst_n,
    input wire rst_por_n,

    // retire tap, lane 0 oldest
    input wire [            `MPF_LANES-1:0] s_ret_valid,
    input wire [  `MPF_LANES*`MPF_VA_W-1:0] s_ret_pc,
    input wire [`MPF_LANES*`MPF_INSN_W-1:0] s_ret_insn,
    input wire [`MPF_LANES*`MPF_PRIV_W-1:0] s_ret_priv,
    input wire [  `MPF_LANES*`MPF_VA_W-1:0] s_ret_va,
    input wire [  `MPF_LANES*`MPF_XLEN-1:0] s_ret_value,

    // context
    input wire [`MPF_ASID_W-1:0] s_ctx_asid,
    input wire                   s_ctx_xlat_en,
    input wire                   s_ctx_switch,
    input wire                   s_ctx_flush,

    // L2 request channel
    output wire                       m_l2_req_valid,
    input  wire                       m_l2_req_ready,
    output wire [`MPF_REQ_TYPE_W-1:0] m_l2_req_type,
    output wire [ `MPF_PA_LINE_W-1:0] m_l2_req_line,
    output wire [  `MPF_L2_TAG_W-1:0] m_l2_req_tag,
    output wire [   `MPF_PF_ID_W-1:0] m_l2_req_pf_id,
    input  wire                       m_l2_rsp_valid,
    output wire                       m_l2_rsp_ready,
    input  wire [  `MPF_L2_TAG_W-1:0] m_l2_rsp_tag,
    input  wire [ `MPF_PA_LINE_W-1:0] m_l2_rsp_line,
    input  wire [    `MPF_LINE_W-1:0] m_l2_rsp_data,
    input  wire                       m_l2_rsp_error,

    // L2 TLB walks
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

    // demand-hit feedback
    input wire                    s_fb_l1_valid,
    input wire [`MPF_PF_ID_W-1:0] s_fb_l1_pf_id,
    input wire                    s_fb_l2_valid,
    input wire [`MPF_PF_ID_W-1:0] s_fb_l2_pf_id,

    // apb4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`MPF_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pslverr
);

  // control
  wire                                                   ctrl_en;
  wire                                                   ctrl_stride_en;
  wire                                                   ctrl_direct_en;
  wire                                                   ctrl_runahead_en;
  wire                                                   ctrl_hop_en;
  wire                                                   ctrl_l1_en;
  wire [                                   `MPF_K_W-1:0] ctrl_k_max;
  wire [                                   `MPF_D_W-1:0] ctrl_d;
  wire [                                 `MPF_HOP_W-1:0] ctrl_hop_limit;
  wire [                     `MPF_ACC_LINK_THRESH_W-1:0] ctrl_link_thresh;
  wire [                          `MPF_ACC_THRESH_W-1:0] ctrl_low_thresh;
  wire [                          `MPF_ACC_THRESH_W-1:0] ctrl_high_thresh;
  wire [                        `MPF_ACC_REENABLE_W-1:0] ctrl_reenable;
  wire [                                   `MPF_K_W-1:0] k_limit;
  wire [                                   `MPF_D_W-1:0] d_limit;

  // context
  wire                                                   ctx_switch;
  wire [                                 `MPF_GEN_W-1:0] ctx_gen;
  wire                                                   xlat_flush;
  wire [                                `MPF_TGEN_W-1:0] xlat_tgen;

  // records
  wire [                             `MPF_REC_LANES-1:0] rec_valid;
  wire [                 `MPF_REC_LANES*`MPF_HASH_W-1:0] rec_hash;
  wire [                   `MPF_REC_LANES*`MPF_VA_W-1:0] rec_va;
  wire [                   `MPF_REC_LANES*`MPF_XLEN-1:0] rec_value;
  wire [               `MPF_REC_LANES*`MPF_FUNCT3_W-1:0] rec_funct3;
  wire [                             `MPF_REC_LANES-1:0] rec_int;
  wire [                `MPF_REC_LANES*`MPF_STAMP_W-1:0] rec_stamp;
  wire [                  `MPF_REC_LANES*`MPF_GEN_W-1:0] rec_gen;
  wire [                             `MPF_REC_LANES-1:0] rec_obs_valid;
  wire [                 `MPF_REC_LANES*`MPF_HASH_W-1:0] rec_obs_hash;
  wire [                `MPF_REC_LANES*`MPF_STAMP_W-1:0] rec_obs_stamp;

  // link to dependence and stride tables
  wire [                             `MPF_REC_LANES-1:0] csel_flip_valid;
  wire [             `MPF_REC_LANES*`MPF_CSEL_IDX_W-1:0] csel_flip_index;
  wire [                             `MPF_REC_LANES-1:0] verdict_valid;
  wire [                             `MPF_REC_LANES-1:0] verdict_conf;
  wire [               `MPF_REC_LANES*`MPF_STRIDE_W-1:0] verdict_stride;
  wire [                             `MPF_REC_LANES-1:0] ra_valid;
  wire [                 `MPF_REC_LANES*`MPF_HASH_W-1:0] ra_hash;
  wire [                             `MPF_REC_LANES-1:0] ra_on;

  // candidates
  wire                                                   stride_cand_valid;
  wire [                                  `MPF_VA_W-1:0] stride_cand_va;
  wire                                                   stride_cand_va_ok;
  wire [                               `MPF_PF_ID_W-1:0] stride_cand_pf_id;
  wire [                                 `MPF_GEN_W-1:0] stride_cand_gen;
  wire [                             `MPF_REC_LANES-1:0] direct_valid;
  wire [                   `MPF_REC_LANES*`MPF_VA_W-1:0] direct_va;
  wire [                             `MPF_REC_LANES-1:0] direct_va_ok;
  wire [                             `MPF_REC_LANES-1:0] direct_canon;
  wire [                             `MPF_REC_LANES-1:0] direct_null;
  wire [                `MPF_REC_LANES*`MPF_PF_ID_W-1:0] direct_pf_id;
  wire [                  `MPF_REC_LANES*`MPF_GEN_W-1:0] direct_gen;
  wire                                                   chase_cand_valid;
  wire [                                  `MPF_VA_W-1:0] chase_cand_va;
  wire                                                   chase_cand_va_ok;
  wire [                               `MPF_PF_ID_W-1:0] chase_cand_pf_id;
  wire [                                 `MPF_GEN_W-1:0] chase_cand_gen;
  wire                                                   vread_valid;
  wire [                                  `MPF_VA_W-1:0] vread_va;
  wire                                                   vread_va_ok;
  wire [                              `MPF_FUNCT3_W-1:0] vread_funct3;
  wire [                           `MPF_CHASE_IDX_W-1:0] vread_owner;
  wire [                           `MPF_CHASE_GEN_W-1:0] vread_owner_gen;
  wire [                                 `MPF_GEN_W-1:0] vread_gen;

  // link to chain tracker
  wire [                             `MPF_REC_LANES-1:0] alloc_valid;
  wire [           `MPF_REC_LANES*`MPF_ALLOC_KIND_W-1:0] alloc_kind;
  wire [             `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] alloc_index;
  wire [                  `MPF_REC_LANES*`MPF_GEN_W-1:0] alloc_gen;
  wire [                   `MPF_REC_LANES*`MPF_VA_W-1:0] alloc_va;
  wire [                             `MPF_REC_LANES-1:0] alloc_va_ok;
  wire [               `MPF_REC_LANES*`MPF_FUNCT3_W-1:0] alloc_funct3;
  wire [             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] alloc_slot_valid;
  wire [             `MPF_REC_LANES*`MPF_LINK_SLOTS-1:0] alloc_slot_self;
  wire [`MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_ALPHA_W-1:0] alloc_slot_alpha;
  wire [ `MPF_REC_LANES*`MPF_LINK_SLOTS*`MPF_BETA_W-1:0] alloc_slot_beta;
  wire [                             `MPF_REC_LANES-1:0] probe_valid;
  wire [             `MPF_REC_LANES*`MPF_LINK_IDX_W-1:0] probe_index;
  wire [              `MPF_REC_LANES*`MPF_VA_LINE_W-1:0] probe_line;
  wire [             `MPF_REC_LANES*`MPF_LINE_OFF_W-1:0] probe_offset;
  wire [                  `MPF_REC_LANES*`MPF_GEN_W-1:0] probe_gen;
  wire [                         `MPF_CHASE_ENTRIES-1:0] hop_valid;
  wire [         `MPF_CHASE_ENTRIES*`MPF_LINK_IDX_W-1:0] hop_index;
  wire                                                   cevt_valid;
  wire [                            `MPF_LINK_IDX_W-1:0] cevt_index;
  wire [                                `MPF_CEVT_W-1:0] cevt_kind;

  // translated requests, local reads, words and notices
  wire                                                   xreq_valid;
  wire                                                   xreq_ready;
  wire [                            `MPF_REQ_TYPE_W-1:0] xreq_type;
  wire [                             `MPF_PA_LINE_W-1:0] xreq_pa_line;
  wire [                             `MPF_VA_LINE_W-1:0] xreq_va_line;
  wire [                                            2:0] xreq_word;
  wire [                               `MPF_PF_ID_W-1:0] xreq_pf_id;
  wire [                                 `MPF_GEN_W-1:0] xreq_gen;
  wire [                                `MPF_TGEN_W-1:0] xreq_tgen;
  wire [                           `MPF_CHASE_IDX_W-1:0] xreq_owner;
  wire [                           `MPF_CHASE_GEN_W-1:0] xreq_owner_gen;
  wire                                                   lread_valid;
  wire                                                   lread_ready;
  wire [                             `MPF_VA_LINE_W-1:0] lread_line;
  wire [                                            2:0] lread_word;
  wire [                           `MPF_CHASE_IDX_W-1:0] lread_owner;
  wire [                           `MPF_CHASE_GEN_W-1:0] lread_owner_gen;
  wire [                                 `MPF_GEN_W-1:0] lread_gen;
  wire                                                   word_valid;
  wire [                           `MPF_CHASE_IDX_W-1:0] word_owner;
  wire [                           `MPF_CHASE_GEN_W-1:0] word_owner_gen;
  wire [                                `MPF_WORD_W-1:0] word_data;
  wire                                                   xnote_valid;
  wire [                           `MPF_CHASE_IDX_W-1:0] xnote_owner;
  wire [                           `MPF_CHASE_GEN_W-1:0] xnote_owner_gen;
  wire [                                `MPF_NOTE_W-1:0] xnote_reason;
  wire                                                   rnote_valid;
  wire [                           `MPF_CHASE_IDX_W-1:0] rnote_owner;
  wire [                           `MPF_CHASE_GEN_W-1:0] rnote_owner_gen;
  wire [                                `MPF_NOTE_W-1:0] rnote_reason;

  // accuracy
  wire                                                   issue_valid;
  wire [                            `MPF_REQ_TYPE_W-1:0] issue_type;
  wire [                               `MPF_PF_ID_W-1:0] issue_pf_id;
  wire [                               `MPF_PF_ID_W-1:0] dis_pf_id;
  wire                                                   dis_disabled;

  // event counts
  wire [                `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_dep;
  wire [                `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_stride;
  wire [                `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_link;
  wire [                `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_chase;
  wire [                `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_xlat;
  wire [                `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_req;
  wire [                `MPF_NUM_CNT*`MPF_CNT_INC_W-1:0] cnt_acc;

  mpf_dep u_dep (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_ret_valid      (s_ret_valid),
      .s_ret_pc         (s_ret_pc),
      .s_ret_insn       (s_ret_insn),
      .s_ret_priv       (s_ret_priv),
      .s_ret_va         (s_ret_va),
      .s_ret_value      (s_ret_value),
      .s_ctx_switch     (s_ctx_switch),
      .m_ctx_switch     (ctx_switch),
      .m_ctx_gen        (ctx_gen),
      .m_rec_valid      (rec_valid),
      .m_rec_hash       (rec_hash),
      .m_rec_va         (rec_va),
      .m_rec_value      (rec_value),
      .m_rec_funct3     (rec_funct3),
      .m_rec_int        (rec_int),
      .m_rec_stamp      (rec_stamp),
      .m_rec_gen        (rec_gen),
      .m_rec_obs_valid  (rec_obs_valid),
      .m_rec_obs_hash   (rec_obs_hash),
      .m_rec_obs_stamp  (rec_obs_stamp),
      .s_csel_flip_valid(csel_flip_valid),
      .s_csel_flip_index(csel_flip_index),
      .m_cnt_inc        (cnt_dep)
  );

  mpf_stride u_stride (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_stride_en  (ctrl_stride_en),
      .ctrl_d          (d_limit),
      .ctx_switch      (ctx_switch),
      .ctx_gen         (ctx_gen),
      .s_rec_valid     (rec_valid),
      .s_rec_hash      (rec_hash),
      .s_rec_va        (rec_va),
      .s_rec_int       (rec_int),
      .s_rec_gen       (rec_gen),
      .m_verdict_valid (verdict_valid),
      .m_verdict_conf  (verdict_conf),
      .m_verdict_stride(verdict_stride),
      .m_cand_valid    (stride_cand_valid),
      .m_cand_va       (stride_cand_va),
      .m_cand_va_ok    (stride_cand_va_ok),
      .m_cand_pf_id    (stride_cand_pf_id),
      .m_cand_gen      (stride_cand_gen),
      .s_ra_valid      (ra_valid),
      .s_ra_hash       (ra_hash),
      .s_ra_on         (ra_on),
      .m_cnt_inc       (cnt_stride)
  );

  mpf_link u_link (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_direct_en    (ctrl_direct_en),
      .ctrl_runahead_en  (ctrl_runahead_en),
      .ctrl_hop_en       (ctrl_hop_en),
      .ctrl_k_limit      (k_limit),
      .ctx_switch        (ctx_switch),
      .ctx_gen           (ctx_gen),
      .s_rec_valid       (rec_valid),
      .s_rec_hash        (rec_hash),
      .s_rec_va          (rec_va),
      .s_rec_value       (rec_value),
      .s_rec_funct3      (rec_funct3),
      .s_rec_int         (rec_int),
      .s_rec_stamp       (rec_stamp),
      .s_rec_gen         (rec_gen),
      .s_rec_obs_valid   (rec_obs_valid),
      .s_rec_obs_hash    (rec_obs_hash),
      .s_rec_obs_stamp   (rec_obs_stamp),
      .s_verdict_valid   (verdict_valid),
      .s_verdict_conf    (verdict_conf),
      .s_verdict_stride  (verdict_stride),
      .m_csel_flip_valid (csel_flip_valid),
      .m_csel_flip_index (csel_flip_index),
      .m_ra_valid        (ra_valid),
      .m_ra_hash         (ra_hash),
      .m_ra_on           (ra_on),
      .m_cand_valid      (direct_valid),
      .m_cand_va         (direct_va),
      .m_cand_va_ok      (direct_va_ok),
      .m_cand_canon      (direct_canon),
      .m_cand_null       (direct_null),
      .m_cand_pf_id      (direct_pf_id),
      .m_cand_gen        (direct_gen),
      .m_alloc_valid     (alloc_valid),
      .m_alloc_kind      (alloc_kind),
      .m_alloc_index     (alloc_index),
      .m_alloc_gen       (alloc_gen),
      .m_alloc_va        (alloc_va),
      .m_alloc_va_ok     (alloc_va_ok),
      .m_alloc_funct3    (alloc_funct3),
      .m_alloc_slot_valid(alloc_slot_valid),
      .m_alloc_slot_self (alloc_slot_self),
      .m_alloc_slot_alpha(alloc_slot_alpha),
      .m_alloc_slot_beta (alloc_slot_beta),
      .m_probe_valid     (probe_valid),
      .m_probe_index     (probe_index),
      .m_probe_line      (probe_line),
      .m_probe_offset    (probe_offset),
      .m_probe_gen       (probe_gen),
      .s_hop_valid       (hop_valid),
      .s_hop_index       (hop_index),
      .s_cevt_valid      (cevt_valid),
      .s_cevt_index      (cevt_index),
      .s_cevt_kind       (cevt_kind),
      .m_cnt_inc         (cnt_link)
  );

  mpf_chase u_chase (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_hop_limit    (ctrl_hop_limit),
      .ctx_switch        (ctx_switch),
      .ctx_gen           (ctx_gen),
      .s_alloc_valid     (alloc_valid),
      .s_alloc_kind      (alloc_kind),
      .s_alloc_index     (alloc_index),
      .s_alloc_gen       (alloc_gen),
      .s_alloc_va        (alloc_va),
      .s_alloc_va_ok     (alloc_va_ok),
      .s_alloc_funct3    (alloc_funct3),
      .s_alloc_slot_valid(alloc_slot_valid),
      .s_alloc_slot_self (alloc_slot_self),
      .s_alloc_slot_alpha(alloc_slot_alpha),
      .s_alloc_slot_beta (alloc_slot_beta),
      .s_probe_valid     (probe_valid),
      .s_probe_index     (probe_index),
      .s_probe_line      (probe_line),
      .s_probe_offset    (probe_offset),
      .s_probe_gen       (probe_gen),
      .m_hop_valid       (hop_valid),
      .m_hop_index       (hop_index),
      .m_cevt_valid      (cevt_valid),
      .m_cevt_index      (cevt_index),
      .m_cevt_kind       (cevt_kind),
      .m_vread_valid     (vread_valid),
      .m_vread_va        (vread_va),
      .m_vread_va_ok     (vread_va_ok),
      .m_vread_funct3    (vread_funct3),
      .m_vread_owner     (vread_owner),
      .m_vread_owner_gen (vread_owner_gen),
      .m_vread_gen       (vread_gen),
      .m_cand_valid      (chase_cand_valid),
      .m_cand_va         (chase_cand_va),
      .m_cand_va_ok      (chase_cand_va_ok),
      .m_cand_pf_id      (chase_cand_pf_id),
      .m_cand_gen        (chase_cand_gen),
      .m_lread_valid     (lread_valid),
      .m_lread_ready     (lread_ready),
      .m_lread_line      (lread_line),
      .m_lread_word      (lread_word),
      .m_lread_owner     (lread_owner),
      .m_lread_owner_gen (lread_owner_gen),
      .m_lread_gen       (lread_gen),
      .s_word_valid      (word_valid),
      .s_word_owner      (word_owner),
      .s_word_owner_gen  (word_owner_gen),
      .s_word_data       (word_data),
      .s_xnote_valid     (xnote_valid),
      .s_xnote_owner     (xnote_owner),
      .s_xnote_owner_gen (xnote_owner_gen),
      .s_xnote_reason    (xnote_reason),
      .s_rnote_valid     (rnote_valid),
      .s_rnote_owner     (rnote_owner),
      .s_rnote_owner_gen (rnote_owner_gen),
      .s_rnote_reason    (rnote_reason),
      .m_cnt_inc         (cnt_chase)
  );

  mpf_xlat u_xlat (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_por_n          (rst_por_n),
      .ctrl_en            (ctrl_en),
      .ctrl_stride_en     (ctrl_stride_en),
      .ctrl_direct_en     (ctrl_direct_en),
      .ctrl_chase_en      (ctrl_runahead_en | ctrl_hop_en),
      .ctrl_l1_en         (ctrl_l1_en),
      .s_ctx_switch       (s_ctx_switch),
      .ctx_gen            (ctx_gen),
      .s_ctx_asid         (s_ctx_asid),
      .s_ctx_xlat_en      (s_ctx_xlat_en),
      .s_ctx_flush        (s_ctx_flush),
      .m_flush            (xlat_flush),
      .m_tgen             (xlat_tgen),
      .s_vread_valid      (vread_valid),
      .s_vread_va         (vread_va),
      .s_vread_va_ok      (vread_va_ok),
      .s_vread_funct3     (vread_funct3),
      .s_vread_owner      (vread_owner),
      .s_vread_owner_gen  (vread_owner_gen),
      .s_vread_gen        (vread_gen),
      .s_chase_valid      (chase_cand_valid),
      .s_chase_va         (chase_cand_va),
      .s_chase_va_ok      (chase_cand_va_ok),
      .s_chase_pf_id      (chase_cand_pf_id),
      .s_chase_gen        (chase_cand_gen),
      .s_direct_valid     (direct_valid),
      .s_direct_va        (direct_va),
      .s_direct_va_ok     (direct_va_ok),
      .s_direct_canon     (direct_canon),
      .s_direct_null      (direct_null),
      .s_direct_pf_id     (direct_pf_id),
      .s_direct_gen       (direct_gen),
      .s_stride_valid     (stride_cand_valid),
      .s_stride_va        (stride_cand_va),
      .s_stride_va_ok     (stride_cand_va_ok),
      .s_stride_pf_id     (stride_cand_pf_id),
      .s_stride_gen       (stride_cand_gen),
      .m_dis_pf_id        (dis_pf_id),
      .s_dis_disabled     (dis_disabled),
      .m_tlb_req_valid    (m_tlb_req_valid),
      .m_tlb_req_ready    (m_tlb_req_ready),
      .m_tlb_req_id       (m_tlb_req_id),
      .m_tlb_req_vpn      (m_tlb_req_vpn),
      .m_tlb_req_asid     (m_tlb_req_asid),
      .m_tlb_rsp_valid    (m_tlb_rsp_valid),
      .m_tlb_rsp_ready    (m_tlb_rsp_ready),
      .m_tlb_rsp_id       (m_tlb_rsp_id),
      .m_tlb_rsp_vpn      (m_tlb_rsp_vpn),
      .m_tlb_rsp_asid     (m_tlb_rsp_asid),
      .m_tlb_rsp_ppn      (m_tlb_rsp_ppn),
      .m_tlb_rsp_fault    (m_tlb_rsp_fault),
      .m_tlb_rsp_r        (m_tlb_rsp_r),
      .m_tlb_rsp_x        (m_tlb_rsp_x),
      .m_tlb_rsp_u        (m_tlb_rsp_u),
      .m_tlb_rsp_cacheable(m_tlb_rsp_cacheable),
      .m_xreq_valid       (xreq_valid),
      .m_xreq_ready       (xreq_ready),
      .m_xreq_type        (xreq_type),
      .m_xreq_pa_line     (xreq_pa_line),
      .m_xreq_va_line     (xreq_va_line),
      .m_xreq_word        (xreq_word),
      .m_xreq_pf_id       (xreq_pf_id),
      .m_xreq_gen         (xreq_gen),
      .m_xreq_tgen        (xreq_tgen),
      .m_xreq_owner       (xreq_owner),
      .m_xreq_owner_gen   (xreq_owner_gen),
      .m_xnote_valid      (xnote_valid),
      .m_xnote_owner      (xnote_owner),
      .m_xnote_owner_gen  (xnote_owner_gen),
      .m_xnote_reason     (xnote_reason),
      .m_cnt_inc          (cnt_xlat)
  );

  mpf_req u_req (
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_por_n        (rst_por_n),
      .s_ctx_switch     (s_ctx_switch),
      .ctx_gen          (ctx_gen),
      .xlat_flush       (xlat_flush),
      .xlat_tgen        (xlat_tgen),
      .s_xreq_valid     (xreq_valid),
      .s_xreq_ready     (xreq_ready),
      .s_xreq_type      (xreq_type),
      .s_xreq_pa_line   (xreq_pa_line),
      .s_xreq_va_line   (xreq_va_line),
      .s_xreq_word      (xreq_word),
      .s_xreq_pf_id     (xreq_pf_id),
      .s_xreq_gen       (xreq_gen),
      .s_xreq_tgen      (xreq_tgen),
      .s_xreq_owner     (xreq_owner),
      .s_xreq_owner_gen (xreq_owner_gen),
      .s_lread_valid    (lread_valid),
      .s_lread_ready    (lread_ready),
      .s_lread_line     (lread_line),
      .s_lread_word     (lread_word),
      .s_lread_owner    (lread_owner),
      .s_lread_owner_gen(lread_owner_gen),
      .s_lread_gen      (lread_gen),
      .m_word_valid     (word_valid),
      .m_word_owner     (word_owner),
      .m_word_owner_gen (word_owner_gen),
      .m_word_data      (word_data),
      .m_rnote_valid    (rnote_valid),
      .m_rnote_owner    (rnote_owner),
      .m_rnote_owner_gen(rnote_owner_gen),
      .m_rnote_reason   (rnote_reason),
      .m_l2_req_valid   (m_l2_req_valid),
      .m_l2_req_ready   (m_l2_req_ready),
      .m_l2_req_type    (m_l2_req_type),
      .m_l2_req_line    (m_l2_req_line),
      .m_l2_req_tag     (m_l2_req_tag),
      .m_l2_req_pf_id   (m_l2_req_pf_id),
      .m_l2_rsp_valid   (m_l2_rsp_valid),
      .m_l2_rsp_ready   (m_l2_rsp_ready),
      .m_l2_rsp_tag     (m_l2_rsp_tag),
      .m_l2_rsp_line    (m_l2_rsp_line),
      .m_l2_rsp_data    (m_l2_rsp_data),
      .m_l2_rsp_error   (m_l2_rsp_error),
      .m_issue_valid    (issue_valid),
      .m_issue_type     (issue_type),
      .m_issue_pf_id    (issue_pf_id),
      .m_cnt_inc        (cnt_req)
  );

  mpf_acc u_acc (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_k_max      (ctrl_k_max),
      .ctrl_d          (ctrl_d),
      .ctrl_link_thresh(ctrl_link_thresh),
      .ctrl_low_thresh (ctrl_low_thresh),
      .ctrl_high_thresh(ctrl_high_thresh),
      .ctrl_reenable   (ctrl_reenable),
      .s_issue_valid   (issue_valid),
      .s_issue_type    (issue_type),
      .s_issue_pf_id   (issue_pf_id),
      .s_fb_l1_valid   (s_fb_l1_valid),
      .s_fb_l1_pf_id   (s_fb_l1_pf_id),
      .s_fb_l2_valid   (s_fb_l2_valid),
      .s_fb_l2_pf_id   (s_fb_l2_pf_id),
      .s_dis_pf_id     (dis_pf_id),
      .s_dis_disabled  (dis_disabled),
      .m_k_limit       (k_limit),
      .m_d_limit       (d_limit),
      .m_cnt_inc       (cnt_acc)
  );

  mpf_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_pready    (s_apb_pready),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pslverr   (s_apb_pslverr),
      .ctrl_en         (ctrl_en),
      .ctrl_stride_en  (ctrl_stride_en),
      .ctrl_direct_en  (ctrl_direct_en),
      .ctrl_runahead_en(ctrl_runahead_en),
      .ctrl_hop_en     (ctrl_hop_en),
      .ctrl_l1_en      (ctrl_l1_en),
      .ctrl_k_max      (ctrl_k_max),
      .ctrl_d          (ctrl_d),
      .ctrl_hop_limit  (ctrl_hop_limit),
      .ctrl_link_thresh(ctrl_link_thresh),
      .ctrl_low_thresh (ctrl_low_thresh),
      .ctrl_high_thresh(ctrl_high_thresh),
      .ctrl_reenable   (ctrl_reenable),
      .status_k_limit  (k_limit),
      .status_d_limit  (d_limit),
      .status_gen      (ctx_gen),
      .status_tgen     (xlat_tgen),
      .s_cnt_dep       (cnt_dep),
      .s_cnt_stride    (cnt_stride),
      .s_cnt_link      (cnt_link),
      .s_cnt_chase     (cnt_chase),
      .s_cnt_xlat      (cnt_xlat),
      .s_cnt_req       (cnt_req),
      .s_cnt_acc       (cnt_acc)
  );

endmodule
