+incdir+rtl/include
rtl/pkg/tn_pkg.sv
rtl/pkg/tn_sig_pkg.sv
rtl/data/tn_ecc_pkg.sv
rtl/lsu/tn_lsu_pkg.sv
rtl/ram/asap7/models/tn_macro_1p_model.sv
rtl/ram/asap7/models/fakeregfile_128x64.sv
rtl/ram/asap7/models/fakeram7_64x256.sv
rtl/ram/asap7/models/fakeram7_128x64.sv
rtl/ram/asap7/models/fakeram7_256x32.sv
rtl/ram/asap7/models/fakeram7_256x256.sv
rtl/ram/asap7/models/fakeram7_2048x39.sv
