-f dv/gate/tn_gate.f
dv/gate/tn_gate_reset_tb.sv
