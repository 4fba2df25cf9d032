# Flow hook before floorplanning: from here on, the virtual clock of the port delays takes the
# arrival of the unit's own clock tree at its registers as its source latency. The router keeps
# that setting in the design database, so that every later step and report follows the tree.
# The timing modes of the corners are made again by each step that repairs.
align_virtual_clocks -follow
source [file join [file dirname [info script]] corner_modes.tcl]
