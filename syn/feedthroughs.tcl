# OpenSTA script: lists the ports of the unit UNIT in the netlist NETLIST and, for every output
# bit, the input bits that reach it through logic alone, appended to FEEDTHROUGH_FILE. Runs of
# bits are written as name[high:low], and output bits with the same inputs share a line.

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

# LIBRARIES AND NETLIST
# Slow corner, RVT cells, then every macro of the platform.
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
foreach pattern {AO_RVT_SS INVBUF_RVT_SS OA_RVT_SS SEQ_RVT_SS SIMPLE_RVT_SS} {
  foreach file [glob $lib_dir/asap7sc7p5t_${pattern}_*.lib*] {
    read_liberty $file
  }
}
foreach file [glob $lib_dir/fake*.lib] {
  read_liberty $file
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
  if {$direction eq "input"} {
    set is_input($name) 1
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
    if {[info exists is_input($start_name)] && $start_name ne "clk_i"} {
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
puts $out "end $unit"
close $out
