# Reset timing from placement on

set design [current_design]
set reset_ports [get_ports -quiet rst_ni]
set note [open $::env(REPORTS_DIR)/2_1_reset_timing.rpt w]

# Keep the chip reset false where it enters the synchronizer
if {$design in {fa_acl_top fa_rst_sync}} {
  puts "reset_timing: rst_ni of $design is the asynchronous chip reset and stays a false path"
  puts $note "reset asynchronous"
} elseif {[llength $reset_ports] != 1} {
  close $note
  error "reset_timing: $design has no port rst_ni"
} else {
  # Time the synchronized reset for recovery and removal, because it is
  # released on the clock edge. Every placement step reads the constraints that
  # the floorplan step writes after this hook (2_floorplan.sdc, copied to
  # 3_place.sdc), and the clock tree and routing steps write theirs from those.
  unset_path_exceptions -from $reset_ports
  set ends [find_timing_paths -path_group asynchronous -path_delay max \
    -group_path_count 1000000 -endpoint_path_count 1]
  if {[llength $ends] == 0} {
    close $note
    error "reset_timing: rst_ni of $design reaches no recovery check"
  }
  puts "reset_timing: rst_ni of $design timed for recovery and removal at [llength $ends] register pins"
  puts $note "reset timed"
}
close $note
