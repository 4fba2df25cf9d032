# Flow hook after the final report: the virtual clock stops following the unit's tree while
# syn/corners.tcl sets its latency for each corner in turn, and follows it again afterwards.
align_virtual_clocks -stop
source [file join [file dirname [info script]] .. syn corners.tcl]
align_virtual_clocks -follow
