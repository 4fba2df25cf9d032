# Reads the miss CAM as drawn and with row M24 planted by util/mutants/prove.sh. Undefined bits
# are set to zero on both sides, because without that eqy leaves them free and fails. A pass
# therefore holds only where the out-of-range read of rec_q gives zero, as in the simulator,
# and is no equivalence for a netlist. The sby strategy is also bounded, at depth 4.
[gold]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/tn_pkg.sv rtl/mshr/tn_mshr_cam.sv --top tn_mshr_cam
prep -top tn_mshr_cam
setundef -zero

[gate]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/tn_pkg.sv MUTANT --top tn_mshr_cam
prep -top tn_mshr_cam
setundef -zero

[strategy sby]
use sby
depth 4
engine smtbmc yices
