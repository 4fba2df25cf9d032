[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 24
timeout 120

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -D FORMAL -I include tn_pkg.sv tn_wb.sv tn_wb_props.sv --top tn_wb
prep -top tn_wb

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
tn_pkg.sv ../../build/formal/tn_pkg_small.sv
../../rtl/wb/tn_wb.sv
tn_wb_props.sv
