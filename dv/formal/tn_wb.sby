[tasks]
prove
next
reach

[options]
prove: mode prove
next: mode prove
next: depth 2
reach: mode cover
reach: depth 24
timeout 120

[engines]
prove: abc pdr
next: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D FORMAL -I include tn_pkg.sv tn_wb.sv tn_wb_props.sv --top tn_wb
prep -top tn_wb
# The S and M search checks run past the time limit under pdr with the other properties. They
# need only the two free flags to be inductive, so the next task proves them alone by induction
# and assumes those flags, which the prove task proves without them.
prove: chformal -assert -remove tn_wb/u_props.m_hit_of_next_cycle tn_wb/u_props.s_hit_of_next_cycle
next: chformal -assert2assume tn_wb/u_props.wb_free_right tn_wb/u_props.ntc_free_right
next: chformal -assert -remove tn_wb/u_props.* tn_wb/u_props.m_hit_of_next_cycle %d tn_wb/u_props.s_hit_of_next_cycle %d

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
tn_pkg.sv ../../build/formal/tn_pkg_small.sv
../../rtl/wb/tn_wb.sv
tn_wb_props.sv
