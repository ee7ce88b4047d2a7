# Synthesis of one top at the ASAP7 slow corner

set top $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)
set platform $::env(SYNTH_PLATFORM)
set library_dir $platform/lib/NLDM

# Expand a file list, following nested -f lines
proc expand_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*} $line {}]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[expand_list $nested]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# Expand the source arguments
set sources {}
set words $::env(SYNTH_SOURCES)
for {set index 0} {$index < [llength $words]} {incr index} {
  set word [lindex $words $index]
  if {$word eq "-f"} {
    incr index
    lappend sources {*}[expand_list [lindex $words $index]]
  } else {
    lappend sources $word
  }
}

# Read the slow-corner cells, then the macros. The first library sets the time unit (ps).
set cell_libraries {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libraries $library_dir/asap7sc7p5t_$group
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libraries
read_liberty [lsort [glob $library_dir/fakeram*.lib]]

# Read the design and keep each unit as its own module
set read_options [list -top $top]
foreach define $::env(SYNTH_DEFINES) {
  lappend read_options -define $define
}
foreach param $::env(SYNTH_PARAMS) {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options {*}$sources
set groups $::env(SYNTH_GROUPS)
foreach group $groups {
  set_keep_hierarchy [lindex [split $group :] 1]
}

# Registers keep their polarity so that the netlist can be proved against the RTL
set_design_rules -no_loops -same_polarity
read_sdc $::env(SYNTH_SDC)
set_thread_count $::env(SYNTH_THREADS)
puts "synthesis: $top"

# Stages guide the equivalence check of the netlist and leave it unchanged
if {$::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

# Netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/design_rules.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# One worst path per unit, by endpoint, then the worst endpoints of the whole design
set timing_report $out_dir/timing.rpt
set handle [open $timing_report w]
close $handle
foreach group $groups {
  lassign [split $group :] name module pattern
  set handle [open $timing_report a]
  puts $handle "== unit $name $module"
  close $handle
  if {$pattern eq ""} {
    report_checks -path_count 1 >> $timing_report
  } else {
    report_checks -path_count 1 -to $pattern >> $timing_report
  }
}
set handle [open $timing_report a]
puts $handle "== endpoints"
close $handle
report_checks -path_count $::env(SYNTH_PATHS) -format end >> $timing_report
puts "synthesis: $top written to $out_dir"
