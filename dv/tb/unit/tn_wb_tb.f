+incdir+rtl/include
rtl/pkg/tn_pkg.sv
rtl/wb/tn_wb.sv
dv/tb/unit/tn_wb_tb.sv
