[tasks]
prove
reach
order
order_reach

[options]
prove: mode prove
reach: mode cover
reach: depth 16
order: mode prove
order_reach: mode cover
order_reach: depth 20
timeout 900

[engines]
prove: abc pdr
reach: smtbmc yices
order: abc pdr
order_reach: smtbmc yices

[script]
prove: read_slang -D FORMAL -I include tn_pkg.sv tn_lsu_pkg.sv tn_lsu_ltt.sv tn_lsu_ltt_props.sv --top tn_lsu_ltt
reach: read_slang -D FORMAL -I include tn_pkg.sv tn_lsu_pkg.sv tn_lsu_ltt.sv tn_lsu_ltt_props.sv --top tn_lsu_ltt
order: read_slang -D FORMAL -D TN_LTT_UNC_ORDER -I include tn_pkg.sv tn_lsu_pkg.sv tn_lsu_ltt.sv tn_lsu_ltt_props.sv --top tn_lsu_ltt
order_reach: read_slang -D FORMAL -D TN_LTT_UNC_ORDER -I include tn_pkg.sv tn_lsu_pkg.sv tn_lsu_ltt.sv tn_lsu_ltt_props.sv --top tn_lsu_ltt
prep -top tn_lsu_ltt

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
tn_pkg.sv ../../build/formal/tn_pkg_tables.sv
../../rtl/lsu/tn_lsu_pkg.sv
../../rtl/lsu/tn_lsu_ltt.sv
tn_lsu_ltt_props.sv
