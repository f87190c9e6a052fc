+incdir+rtl
rtl/mpf_pc_hash.v
rtl/mpf_ram_1r1w.v
rtl/mpf_dep_decode.v
rtl/mpf_dep_order.v
rtl/mpf_dep_select.v
rtl/mpf_dep.v
rtl/mpf_stride_diff.v
rtl/mpf_stride_read.v
rtl/mpf_stride_match.v
rtl/mpf_stride_update.v
rtl/mpf_stride_cand.v
rtl/mpf_stride.v
rtl/mpf_link_queue.v
rtl/mpf_link_ob.v
rtl/mpf_link_add.v
rtl/mpf_link_sumeq.v
rtl/mpf_link_update.v
rtl/mpf_link_count.v
rtl/mpf_link_direct.v
rtl/mpf_link_select.v
rtl/mpf_link_beta.v
rtl/mpf_link_out.v
rtl/mpf_link_flip.v
rtl/mpf_link_bank.v
rtl/mpf_link.v
rtl/mpf_chase_pick.v
rtl/mpf_chase_engine.v
rtl/mpf_chase_event.v
rtl/mpf_chase_alloc.v
rtl/mpf_chase_walk.v
rtl/mpf_chase_report.v
rtl/mpf_chase.v
rtl/mpf_xlat_queue.v
rtl/mpf_xlat_utlb.v
rtl/mpf_xlat_missq.v
rtl/mpf_xlat_arb.v
rtl/mpf_xlat_check.v
rtl/mpf_xlat.v
rtl/mpf_req_filter.v
rtl/mpf_req.v
rtl/mpf_acc.v
rtl/mpf_regs.v
rtl/mpf_top.v
