rtl/pkg/dorl_pkg.sv
rtl/ecc/dorl_ecc_tbl_pkg.sv
rtl/ecc/dorl_secded_pkg.sv
rtl/lib/dorl_fifo.sv
rtl/lib/dorl_ram_queue.sv
rtl/lib/dorl_ram_1r1w.sv
rtl/lib/dorl_ram_sp.sv
rtl/lib/dorl_rr_arb.sv
rtl/lib/dorl_rst_sync.sv
rtl/ecc/dorl_ecc_enc.sv
rtl/ecc/dorl_ecc_syn.sv
rtl/ecc/dorl_ecc_cor.sv
rtl/ecc/dorl_secded_enc.sv
rtl/ecc/dorl_secded_dec.sv
rtl/ecc/dorl_secded_fix.sv
rtl/slice/dorl_part_count.sv
rtl/slice/dorl_part.sv
rtl/slice/dorl_tagpipe_cmp.sv
rtl/slice/dorl_tagpipe_repair.sv
rtl/slice/dorl_tagpipe_in.sv
rtl/slice/dorl_tagpipe_scan.sv
rtl/slice/dorl_tagpipe_out.sv
rtl/slice/dorl_tagpipe.sv
rtl/slice/dorl_trk_pick.sv
rtl/slice/dorl_trk_entry_pkg.sv
rtl/slice/dorl_trk_adm.sv
rtl/slice/dorl_trk_entry_decide.sv
rtl/slice/dorl_trk_entry_progress.sv
rtl/slice/dorl_trk_entry.sv
rtl/slice/dorl_trk_ent.sv
rtl/slice/dorl_trk_count.sv
rtl/slice/dorl_trk_rsv.sv
rtl/slice/dorl_trk_grant.sv
rtl/slice/dorl_trk_ctrlq.sv
rtl/slice/dorl_trk_retry.sv
rtl/slice/dorl_trk_req.sv
rtl/slice/dorl_trk_rsp.sv
rtl/slice/dorl_trk.sv
rtl/slice/dorl_data_skid.sv
rtl/slice/dorl_data_in.sv
rtl/slice/dorl_data_evt.sv
rtl/slice/dorl_data_wr.sv
rtl/slice/dorl_data.sv
rtl/slice/dorl_rspq_in.sv
rtl/slice/dorl_rspq.sv
rtl/slice/dorl_ras_ce.sv
rtl/slice/dorl_ras_walk.sv
rtl/slice/dorl_ras.sv
rtl/slice/dorl_sop_rel.sv
rtl/slice/dorl_sop_queue.sv
rtl/slice/dorl_sop_dop.sv
rtl/slice/dorl_sop.sv
rtl/slice/dorl_lbuf.sv
rtl/slice/dorl_mem.sv
rtl/slice/dorl_evict_mark.sv
rtl/slice/dorl_evict_w.sv
rtl/slice/dorl_evict_aw.sv
rtl/slice/dorl_evict.sv
rtl/slice/dorl_stash.sv
rtl/slice/dorl_slice.sv
rtl/front/dorl_egress_tbl_pkg.sv
rtl/front/dorl_egress_chk.sv
rtl/front/dorl_hash.sv
rtl/front/dorl_xbar_req.sv
rtl/front/dorl_xbar_rsp.sv
rtl/front/dorl_cfg_maint.sv
rtl/front/dorl_cfg_link.sv
rtl/front/dorl_cfg.sv
rtl/front/dorl_notice_arb.sv
rtl/core/dorl_core.sv
