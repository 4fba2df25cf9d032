# gatesyn script: tools/synth.tcl TOP RESET FILELIST SDC OUTDIR PLATFORM_DIR THREADS [STAGES]
# Run from the repository root. STAGES, if given, is the folder for the inner stages that guide
# eqcheck; they do not change the netlist. The simulation models in the file list (files under a models/
# folder) are left out, and each one named like a platform macro brings in that macro's Liberty
# and LEF, so every macro instance is a black box taken from its Liberty cell.

if {[llength $argv] != 7 && [llength $argv] != 8} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP RESET FILELIST SDC OUTDIR PLATFORM_DIR THREADS \[STAGES\]"
  exit 2
}
lassign $argv top reset filelist sdc outdir platform threads stages

# FILE LIST
set includes {}
set sources {}
set models {}
set chan [open $filelist r]
foreach line [split [read $chan] "\n"] {
  set word [string trim $line]
  if {$word eq ""} {
    continue
  } elseif {[string match "+incdir+*" $word]} {
    foreach dir [split [string range $word 8 end] "+"] {
      if {$dir ne ""} { lappend includes $dir }
    }
  } elseif {[string match "\[-+\]*" $word]} {
    puts stderr "synth.tcl: $filelist: unsupported entry '$word'"
    exit 2
  } elseif {[string match "*/models/*" $word]} {
    lappend models [file rootname [file tail $word]]
  } else {
    if {![file exists $word]} {
      puts stderr "synth.tcl: $filelist: missing file $word"
      exit 2
    }
    lappend sources $word
  }
}
close $chan

# LIBRARIES
# Slow corner, RVT cells. The macros' Liberty comes last, because the first library sets the
# time unit and the macros' is in nanoseconds.
set libdir $platform/lib/NLDM
set cell_libs [list \
  $libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs {}
set macro_lefs {}
foreach name $models {
  if {[file exists $platform/lef/$name.lef]} {
    lappend macro_libs $libdir/$name.lib
    lappend macro_lefs $platform/lef/$name.lef
  }
}
read_liberty {*}$cell_libs
read_liberty {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef {*}$macro_lefs

# DESIGN
set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -include $dir
}
read_rtl {*}$read_args {*}$sources
set_memory_limit 4096
set_reset_inputs $reset
set_design_rules -no_loops -same_polarity
set_thread_count $threads
read_sdc $sdc

if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

# REPORTS
file mkdir $outdir
report_results > $outdir/results.rpt
report_checks -path_count 20 > $outdir/paths.rpt
report_checks -path_count 200 -format end > $outdir/endpoints.rpt
report_estimate -path_count 4 > $outdir/estimate.rpt
report_cell_usage > $outdir/cells.rpt
report_memories > $outdir/memories.rpt
report_check_types -violators > $outdir/limits.rpt
report_self_check > $outdir/self_check.rpt
write_netlist $outdir/$top.v

report_results
report_checks -path_count 5
