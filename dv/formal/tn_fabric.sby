[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -I include tn_pkg.sv tn_fifo.sv tn_rr_arb.sv tn_fabric_credit.sv tn_fabric_grant.sv tn_fabric_check.sv tn_fabric.sv tn_fabric_props.sv --top tn_fabric
prep -top tn_fabric

[files]
include/tn_assert.svh ../../rtl/include/tn_assert.svh
../../rtl/pkg/tn_pkg.sv
../../rtl/common/tn_fifo.sv
../../rtl/common/tn_rr_arb.sv
../../rtl/fabric/tn_fabric_credit.sv
../../rtl/fabric/tn_fabric_grant.sv
../../rtl/fabric/tn_fabric_check.sv
../../rtl/fabric/tn_fabric.sv
tn_fabric_props.sv
