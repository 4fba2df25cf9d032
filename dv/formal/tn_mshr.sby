[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 8
reach: mode cover
reach: depth 12
timeout 600

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_slang -D FORMAL -I include tn_pkg.sv tn_fifo.sv tn_rr_arb.sv tn_mshr_cam.sv tn_mshr_fb.sv tn_mshr_issue.sv tn_mshr.sv tn_mshr_props.sv --top tn_mshr
prep -top tn_mshr

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
tn_pkg.sv ../../build/formal/tn_pkg_tables.sv
../../rtl/common/tn_fifo.sv
../../rtl/common/tn_rr_arb.sv
../../rtl/mshr/tn_mshr_cam.sv
../../rtl/mshr/tn_mshr_fb.sv
../../rtl/mshr/tn_mshr_issue.sv
../../rtl/mshr/tn_mshr.sv
tn_mshr_props.sv
