+incdir+rtl/include
rtl/pkg/tn_pkg.sv
rtl/pkg/tn_sig_pkg.sv
rtl/conflict/tn_conflict_sig.sv
rtl/conflict/tn_conflict.sv
dv/formal/tn_conflict_props.sv
dv/tb/unit/tn_conflict_tb.sv
