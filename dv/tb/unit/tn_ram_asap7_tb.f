+incdir+rtl/include
rtl/ram/asap7/models/tn_macro_1p_model.sv
rtl/ram/asap7/models/fakeregfile_128x64.sv
rtl/ram/asap7/models/fakeram7_64x256.sv
rtl/ram/asap7/models/fakeram7_128x64.sv
rtl/ram/asap7/models/fakeram7_256x32.sv
rtl/ram/asap7/models/fakeram7_256x256.sv
rtl/ram/asap7/models/fakeram7_2048x39.sv
rtl/ram/asap7/tn_ram_1r1w.sv
rtl/ram/asap7/tn_ram_1p.sv
dv/tb/unit/tn_ram_1r1w_check.sv
dv/tb/unit/tn_ram_1p_check.sv
dv/tb/unit/tn_ram_tb.sv
