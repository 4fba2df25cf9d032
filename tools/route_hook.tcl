# Flow hook before global routing: the routing obstructions of syn/macro_blockages.tcl, then a
# timing mode for each corner for the repairs of this step.
source [file join [file dirname [info script]] .. syn macro_blockages.tcl]
source [file join [file dirname [info script]] corner_modes.tcl]
