# Reads the register block as drawn and with row M42 planted by util/mutants/prove.sh. The
# first report's thread is a combinational default that only the planted row changes, so it is
# kept out of the matched points, and so are the flag of any report (err_any) and irq_set. As a
# free input of the log's partition that flag could be high with no report.
[gold]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/tn_pkg.sv rtl/regs/tn_regs.sv --top tn_regs
prep -top tn_regs

[gate]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/tn_pkg.sv MUTANT --top tn_regs
prep -top tn_regs

[match tn_regs]
gold-nomatch err_first_thread
gate-nomatch err_first_thread
gold-nomatch err_any
gate-nomatch err_any
gold-nomatch irq_set
gate-nomatch irq_set

[strategy sby]
use sby
engine smtbmc yices
