[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 10
timeout 300

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -D FORMAL -I include tn_pkg.sv tn_txn_thread.sv tn_txn.sv tn_txn_props.sv --top tn_txn
prep -top tn_txn

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
../../rtl/pkg/tn_pkg.sv
../../rtl/txn/tn_txn_thread.sv
../../rtl/txn/tn_txn.sv
tn_txn_props.sv
