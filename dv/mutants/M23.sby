# Row M23 against the design, with the load tracking table's contract assumed by its checker,
# at the sizes of tn_pkg_tables.sed. MUTANT is the planted copy, renamed tn_lsu_ltt_mutant.
[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -I include tn_pkg.sv tn_lsu_pkg.sv tn_lsu_ltt.sv tn_lsu_ltt_mutant.sv tn_lsu_ltt_props.sv M23_miter.sv --top tn_m23_miter
prep -top tn_m23_miter

[files]
include/tn_assert.svh ROOT/rtl/include/tn_assert.svh
tn_pkg.sv ROOT/build/formal/tn_pkg_tables.sv
ROOT/rtl/lsu/tn_lsu_pkg.sv
ROOT/rtl/lsu/tn_lsu_ltt.sv
tn_lsu_ltt_mutant.sv MUTANT
ROOT/dv/formal/tn_lsu_ltt_props.sv
ROOT/dv/mutants/M23_miter.sv
