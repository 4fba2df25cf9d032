# Reads the miss CAM as drawn and with row M24 planted by util/mutants/prove.sh. Undefined bits
# are set to zero on both sides, which is how the simulator takes the X of the out-of-range
# read of rec_q: the if that tests it falls through.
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
