# Flow hook before floorplanning: from here on, the virtual clock of the port delays takes the
# arrival of the unit's own clock tree at its registers as its source latency. The router keeps
# that setting in the design database, so that every later step and report follows the tree.
align_virtual_clocks -follow
