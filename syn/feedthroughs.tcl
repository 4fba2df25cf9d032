# OpenROAD script: lists the ports of the unit UNIT in the netlist NETLIST, the input bits that
# reach each output bit through logic alone, and the time that the unit needs on each port,
# appended to FEEDTHROUGH_FILE. Runs of bits are written as name[high:low], and bits with the
# same inputs or the same time share a line.

proc bit_of {name} {
  if {[regexp {^(.*)\[([0-9]+)\]$} $name -> bus index]} {
    return [list $bus $index]
  }
  return [list $name 0]
}

proc ranges {names} {
  set indexes [dict create]
  foreach name $names {
    lassign [bit_of $name] bus index
    dict lappend indexes $bus $index
  }
  set result {}
  dict for {bus list} $indexes {
    set list [lsort -integer -unique $list]
    set low [lindex $list 0]
    set high $low
    foreach index [lrange $list 1 end] {
      if {$index == $high + 1} {
        set high $index
        continue
      }
      lappend result "$bus\[$high:$low\]"
      set low $index
      set high $index
    }
    lappend result "$bus\[$high:$low\]"
  }
  return $result
}

# Times are rounded up to 5 ps, so that bits of one bus mostly share a line.
proc step {time} {
  return [expr {int(ceil($time / 5.0)) * 5}]
}

# LIBRARIES AND NETLIST
# Slow corner, RVT cells, then every macro of the platform.
set platform $::env(PLATFORM_DIR)
set lib_dir $platform/lib/NLDM
foreach pattern {AO_RVT_SS INVBUF_RVT_SS OA_RVT_SS SEQ_RVT_SS SIMPLE_RVT_SS} {
  foreach file [glob $lib_dir/asap7sc7p5t_${pattern}_*.lib*] {
    read_liberty $file
  }
}
foreach file [glob $lib_dir/fake*.lib] {
  read_liberty $file
}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach file [glob $platform/lef/fake*.lef] {
  read_lef $file
}
set unit $::env(UNIT)
read_verilog $::env(NETLIST)
link_design $unit
set out [open $::env(FEEDTHROUGH_FILE) a]

# PORTS
foreach port [get_ports *] {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} bus
  set direction [get_property $port direction]
  if {![info exists width($bus)]} {
    set width($bus) 0
    set dir($bus) $direction
    lappend buses $bus
  }
  incr width($bus)
  if {$direction eq "input" && $name ne "clk_i"} {
    set is_input($name) 1
    lappend members($bus) $port
  }
}
foreach bus $buses {
  puts $out "port $unit $dir($bus) $bus $width($bus)"
}

# INPUT TO OUTPUT PATHS
# get_fanin stops at registers, whose clock pins and the clock port are dropped with them.
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {[get_property $port direction] ne "output"} {
    continue
  }
  set starts {}
  foreach start [get_fanin -to $port -startpoints_only -flat] {
    set start_name [get_full_name $start]
    if {[info exists is_input($start_name)]} {
      lappend starts $start_name
    }
  }
  if {[llength $starts]} {
    dict lappend outputs [ranges $starts] $name
  }
}
if {[info exists outputs]} {
  dict for {starts names} $outputs {
    foreach output [ranges $names] {
      puts $out "path $unit $output [join $starts]"
    }
  }
}

# TIMES
# Every input arrives at the edge and every output is needed by the next one, with the drivers
# and loads of the budgets. The netlist first gets the port buffers, and the buffers and sizes
# on high-fanout nets, that the layout would give it, without wires. A launch is the latest
# arrival at an output from a register, a capture the longest path from an input to a
# register, a through time the longest path from an input bus to an output.
set period 2604
create_clock -name clk_i -period $period [get_ports clk_i]
set data_inputs [array names is_input]
set_input_delay 0 -clock clk_i [get_ports $data_inputs]
set_output_delay 0 -clock clk_i [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y -input_transition_rise 50 \
  -input_transition_fall 50 [get_ports $data_inputs]
set_load 9.2 [all_outputs]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
buffer_ports
repair_design -pre_placement

set_false_path -from [get_ports $data_inputs]
foreach end [find_timing_paths -to [all_outputs] -group_path_count 100000 -endpoint_path_count 1] {
  dict lappend launch [step [expr {$period - [get_property $end slack]}]] \
    [get_full_name [get_property $end endpoint]]
}
unset_path_exceptions -from [get_ports $data_inputs]
if {[info exists launch]} {
  dict for {time names} $launch {
    foreach output [ranges [lsort -unique $names]] {
      puts $out "launch $unit $time $output"
    }
  }
}

set_false_path -to [all_outputs]
foreach port $data_inputs {
  set ends [find_timing_paths -from [get_ports $port] -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends]} {
    dict lappend capture [step [expr {$period - [get_property [lindex $ends 0] slack]}]] $port
  }
}
unset_path_exceptions -to [all_outputs]
if {[info exists capture]} {
  dict for {time names} $capture {
    foreach input [ranges $names] {
      puts $out "capture $unit $time $input"
    }
  }
}

foreach bus [array names members] {
  set through [dict create]
  foreach end [find_timing_paths -from $members($bus) -to [all_outputs] -group_path_count 100000 \
                 -endpoint_path_count 1] {
    dict lappend through [step [expr {$period - [get_property $end slack]}]] \
      [get_full_name [get_property $end endpoint]]
  }
  dict for {time names} $through {
    foreach output [ranges $names] {
      puts $out "through $unit $time $output $bus"
    }
  }
}
puts $out "end $unit"
close $out
