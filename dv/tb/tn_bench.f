+incdir+dv/tb
dv/tb/tn_tb_pkg.sv
dv/tb/tn_ram_inject.sv
dv/tb/tn_ref_model.sv
dv/tb/tn_core_bfm.sv
dv/tb/tn_l2_bfm.sv
dv/tb/tn_peer_agent.sv
dv/tb/tn_apb_bfm.sv
dv/tb/tn_tb_cover.sv
dv/tb/tn_tb_txn_tests.sv
dv/tb/tn_tb_err_tests.sv
dv/tb/tn_tb_tests.sv
dv/tb/tn_tb_store_tests.sv
dv/tb/tn_tb_susp_tests.sv
dv/tb/tn_tb_install_tests.sv
dv/tb/tn_tb_repair_tests.sv
dv/tb/tn_tb_smt_tests.sv
dv/tb/tn_tb_cover_tests.sv
dv/tb/tn_tb_rsx_tests.sv
dv/tb/tn_tb_mutant_tests.sv
dv/tb/tn_tb_ltt_tests.sv
dv/tb/tn_tb_miss_tests.sv
dv/tb/tn_tb_rate_tests.sv
dv/tb/tn_tb_uncached_tests.sv
dv/tb/tn_tb_wake_tests.sv
dv/tb/tn_tb_woken_tests.sv
dv/tb/tn_tb_errcount_tests.sv
dv/tb/tn_tb_mshrpf_tests.sv
dv/tb/tn_tb_judge_tests.sv
dv/tb/tn_tb_notice_tests.sv
dv/tb/tn_tb_cycle_tests.sv
dv/tb/tn_tb_waiting_tests.sv
dv/tb/tn_tb_race_tests.sv
dv/tb/tn_rsx_monitor.sv
dv/tb/tn_tb_top.sv
