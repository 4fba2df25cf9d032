+incdir+rtl/include
rtl/pkg/tn_pkg.sv
rtl/common/tn_rst_sync.sv
rtl/common/tn_fifo.sv
rtl/common/tn_rr_arb.sv
rtl/ram/tn_ram_1r1w.sv
rtl/ram/tn_ram_1p.sv
rtl/mshr/tn_mshr_cam.sv
rtl/mshr/tn_mshr_fb.sv
rtl/mshr/tn_mshr_issue.sv
rtl/mshr/tn_mshr.sv
dv/tb/unit/tn_mshr_tb.sv
