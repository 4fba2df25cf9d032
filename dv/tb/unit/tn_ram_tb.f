+incdir+rtl/include
rtl/ram/tn_ram_1r1w.sv
rtl/ram/tn_ram_1p.sv
dv/tb/unit/tn_ram_1r1w_check.sv
dv/tb/unit/tn_ram_1p_check.sv
dv/tb/unit/tn_ram_tb.sv
