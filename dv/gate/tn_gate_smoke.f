-f dv/gate/tn_gate.f
+define+TN_GATE_NETLIST
-f dv/tb/tn_bench.f
