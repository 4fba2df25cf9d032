# Reads the writeback buffer as drawn and with row M51 planted by util/mutants/prove.sh. The
# planted loop reads one entry past the end of the snoop mark search, and nothing but
# snp_mark_rsp_o reads that search, so both sides keep only that output and its cone. The read
# past the end is undefined, so the planted side takes it as zero, as Verilator does. Its line
# then matches only line 0, and its marks add nothing to the OR. Synthesis may resolve the read
# otherwise, so the proof holds for that resolution only and the row is a waiver.
[gold]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/tn_pkg.sv rtl/wb/tn_wb.sv --top tn_wb
prep -top tn_wb
delete -output o:* o:snp_mark_rsp_o %d
opt_clean

[gate]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/tn_pkg.sv MUTANT --top tn_wb
prep -top tn_wb
delete -output o:* o:snp_mark_rsp_o %d
setundef -zero
opt_clean

[strategy sby]
use sby
engine smtbmc yices
