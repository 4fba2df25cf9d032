[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 8
timeout 600

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -D FORMAL -I include tn_pkg.sv tn_lsu_pkg.sv tn_lsu_pipe.sv tn_lsu_pipe_props.sv --top tn_lsu_pipe
prep -top tn_lsu_pipe

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
tn_pkg.sv ../../build/formal/tn_pkg_small.sv
../../rtl/lsu/tn_lsu_pkg.sv
../../rtl/lsu/tn_lsu_pipe.sv
tn_lsu_pipe_props.sv
