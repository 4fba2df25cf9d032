+incdir+rtl/include
rtl/pkg/tn_pkg.sv
rtl/data/tn_ecc_pkg.sv
rtl/ram/tn_ram_1r1w.sv
rtl/data/tn_ecc_dec.sv
rtl/data/tn_ecc_enc.sv
rtl/data/tn_data.sv
dv/tb/unit/tn_data_tb.sv
