-f rtl/tn_l1d.f
dv/gate/tn_gate_reset_tb.sv
