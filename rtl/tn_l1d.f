+incdir+rtl/include
rtl/pkg/tn_pkg.sv
rtl/pkg/tn_sig_pkg.sv
rtl/data/tn_ecc_pkg.sv
rtl/lsu/tn_lsu_pkg.sv
rtl/common/tn_rst_sync.sv
rtl/common/tn_fifo.sv
rtl/common/tn_rr_arb.sv
rtl/ram/tn_ram_1r1w.sv
rtl/ram/tn_ram_1p.sv
rtl/lsu/tn_lsu_ltt.sv
rtl/lsu/tn_lsu_pipe.sv
rtl/lsu/tn_lsu_smb.sv
rtl/lsu/tn_lsu.sv
rtl/tag/tn_tag_pkg.sv
rtl/tag/tn_tag_cmp.sv
rtl/tag/tn_tag_copies.sv
rtl/tag/tn_tag_state.sv
rtl/tag/tn_tag_victim.sv
rtl/tag/tn_tag_mdata.sv
rtl/tag/tn_tag_plru.sv
rtl/tag/tn_tag_repq.sv
rtl/tag/tn_tag_spipe.sv
rtl/tag/tn_tag_rwtrack.sv
rtl/tag/tn_tag_mevict.sv
rtl/tag/tn_tag_mpipe.sv
rtl/tag/tn_tag.sv
rtl/data/tn_ecc_dec.sv
rtl/data/tn_ecc_enc.sv
rtl/data/tn_data.sv
rtl/mshr/tn_mshr_cam.sv
rtl/mshr/tn_mshr_fb.sv
rtl/mshr/tn_mshr_issue.sv
rtl/mshr/tn_mshr.sv
rtl/pf/tn_pf_queue.sv
rtl/pf/tn_pf_stride.sv
rtl/pf/tn_pf.sv
rtl/txn/tn_txn_thread.sv
rtl/txn/tn_txn.sv
rtl/conflict/tn_conflict_sig.sv
rtl/conflict/tn_conflict.sv
rtl/wb/tn_wb.sv
rtl/snoop/tn_snoop.sv
rtl/fabric/tn_fabric_check.sv
rtl/fabric/tn_fabric_credit.sv
rtl/fabric/tn_fabric_grant.sv
rtl/fabric/tn_fabric.sv
rtl/regs/tn_regs.sv
rtl/top/tn_l1d.sv
