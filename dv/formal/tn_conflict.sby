[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 6
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I include tn_pkg.sv tn_sig_pkg.sv tn_conflict_sig.sv tn_conflict.sv tn_conflict_props.sv --top tn_conflict
prep -top tn_conflict

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
../../rtl/pkg/tn_pkg.sv
../../rtl/pkg/tn_sig_pkg.sv
../../rtl/conflict/tn_conflict_sig.sv
../../rtl/conflict/tn_conflict.sv
tn_conflict_props.sv
