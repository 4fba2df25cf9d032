[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 16
timeout 600

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -D FORMAL -I include tn_pkg.sv tn_rr_arb.sv tn_mshr_fb.sv tn_mshr_fb_props.sv --top tn_mshr_fb
prep -top tn_mshr_fb

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
tn_pkg.sv ../../build/formal/tn_pkg_tables.sv
../../rtl/common/tn_rr_arb.sv
../../rtl/mshr/tn_mshr_fb.sv
tn_mshr_fb_props.sv
