# Synthesis of one top for ASAP7

# Settings come from the environment
foreach name {SYNTH_TOP SYNTH_FILELIST SYNTH_SDC SYNTH_LIBS SYNTH_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 3
  }
}
set top      $::env(SYNTH_TOP)
set filelist $::env(SYNTH_FILELIST)
set out      $::env(SYNTH_OUT)
set threads  [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]
set dont_use [expr {[info exists ::env(SYNTH_DONT_USE)] ? $::env(SYNTH_DONT_USE) : ""}]
set seed     [expr {[info exists ::env(SYNTH_SEED)] ? $::env(SYNTH_SEED) : 0}]
set derate   [expr {[info exists ::env(SYNTH_DERATE)] ? $::env(SYNTH_DERATE) : 0.05}]
file mkdir $out

# Read the libraries, cells first and macros last
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

# Read the file list, whose paths count from its own folder
set list_dir [file dirname [file normalize $filelist]]
set sources {}
set includes {}
set handle [open $filelist r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [lrange [split $line "+"] 2 end] {
      if {$dir ne ""} {
        lappend includes [file join $list_dir $dir]
      }
    }
  } else {
    lappend sources [file join $list_dir $line]
  }
}
close $handle

set read_options [list -top $top -ignore_assertions]
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach setting $::env(SYNTH_PARAMS) {
    lappend read_options -parameter $setting
  }
}
foreach dir $includes {
  lappend read_options -include $dir
}
read_rtl {*}$read_options {*}$sources

# Build for the constraints, with paths between registers lengthened by the margin in
# SYNTH_DERATE (a share, 0.05 by default) in the layout estimate that synthesis builds to
set_thread_count $threads
set_layout_estimate -figures [list derate $derate]
set_reset_inputs rst_ni
set_design_rules -same_polarity
read_sdc $::env(SYNTH_SDC)

# Keep the inner stages for eqcheck when asked
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -seed $seed -stages $::env(SYNTH_STAGES)
} else {
  synthesize -seed $seed
}

# Write the netlist and reports
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_worst_slack -max -digits 1 > $out/setup.rpt
report_worst_slack -min -digits 1 > $out/hold.rpt
report_checks -path_delay max -path_count 5 -group_path_count 5 > $out/paths.rpt
report_checks -path_delay max -group_path_count 1000000 -format end > $out/endpoints.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# Report the worst path into each group of pins named in SYNTH_REPORT_TO
set report_to [expr {[info exists ::env(SYNTH_REPORT_TO)] ? $::env(SYNTH_REPORT_TO) : ""}]
close [open $out/paths_to.rpt w]
foreach pattern $report_to {
  set pins [get_pins -quiet $pattern]
  set handle [open $out/paths_to.rpt a]
  puts $handle "Paths to $pattern, [llength $pins] pins"
  close $handle
  if {[llength $pins] > 0} {
    report_checks -path_delay max -to $pins >> $out/paths_to.rpt
  }
}
