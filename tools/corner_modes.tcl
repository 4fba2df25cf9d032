# Flow hook at the start of a step that times or repairs: every corner of CORNERS gets a timing
# mode of its own, so that the virtual clock of the port delays takes that corner's register
# clock arrival. With one mode the virtual clock has one latency that spans both corners, early
# from the fast tree and late from the slow one, and hold repair then pads every port path for
# a skew that no neighbour has. The flow's own corners stay behind in a first mode without
# constraints, which times nothing, and the new scenes take their names.
set corner_constraints [file join $::env(OBJECTS_DIR) corner_modes.sdc]
write_sdc $corner_constraints
set_mode flow_corners
foreach corner $::env(CORNERS) {
  set_mode corner_$corner
  read_sdc $corner_constraints
  define_scene $corner -mode corner_$corner -liberty $::env([string toupper $corner]_LIB_FILES)
  align_virtual_clocks -follow -late_arrivals
}

# Layer and via resistance and capacitance for the new scenes
source $::env(PLATFORM_DIR)/setRC.tcl
