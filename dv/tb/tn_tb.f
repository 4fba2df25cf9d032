-f rtl/tn_l1d.f
dv/formal/tn_conflict_props.sv
dv/formal/tn_fabric_props.sv
dv/formal/tn_lsu_ltt_props.sv
dv/formal/tn_lsu_pipe_props.sv
dv/formal/tn_mshr_fb_props.sv
dv/formal/tn_mshr_props.sv
dv/formal/tn_tag_props.sv
dv/formal/tn_txn_props.sv
dv/formal/tn_wb_props.sv
dv/formal/tn_lsu_smb_props.sv
-f dv/tb/tn_bench.f
