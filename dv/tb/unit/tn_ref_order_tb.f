+incdir+rtl/include
rtl/pkg/tn_pkg.sv
rtl/pkg/tn_sig_pkg.sv
dv/tb/tn_tb_pkg.sv
dv/tb/tn_ref_model.sv
dv/tb/unit/tn_ref_order_tb.sv
