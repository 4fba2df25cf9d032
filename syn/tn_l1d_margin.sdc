# Setup margin of the whole block
# Synthesis trades any slack it finds for smaller cells, so the slack of its layout estimate
# stays near zero whatever the RTL leaves. The whole block is therefore timed with 5% of the
# period as setup uncertainty on top of tn_l1d.sdc, which it reads first. The units' layouts
# take tn_l1d.sdc alone.
set_clock_uncertainty -setup [expr {$clk_period * 0.05}] [all_clocks]
