# Corner and wiring report of a finished layout

set report_name $::env(REPORTS_DIR)/6_checks.rpt
set report [open $report_name w]

# Report the worst slack of each corner and check
proc worst_slack {corner delay args} {
  set ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1 {*}$args]
  if {[llength $ends] == 0} {
    return none
  }
  return [sta::format_time [[lindex $ends 0] slack] 2]
}

foreach corner $::env(CORNERS) {
  puts $report "slack $corner setup [worst_slack $corner max]"
  puts $report "slack $corner hold [worst_slack $corner min]"
  puts $report "slack $corner recovery [worst_slack $corner max -path_group asynchronous]"
  puts $report "slack $corner removal [worst_slack $corner min -path_group asynchronous]"
}

# Count the register pins that end a recovery check
set reset_ends [find_timing_paths -path_group asynchronous -path_delay max \
  -group_path_count 1000000 -endpoint_path_count 1]
puts $report "reset_ends [llength $reset_ends]"

# Count the ports that lack a minimum or maximum delay
set delays_name $::env(REPORTS_DIR)/6_port_delays.rpt
check_setup -verbose -no_input_delay -no_output_delay > $delays_name
set handle [open $delays_name r]
set untimed 0
foreach line [split [read $handle] "\n"] {
  if {[string match "  *" $line]} {
    incr untimed
  } elseif {$line ne "" && ![string match "Warning: *missing set_*_delay." $line]} {
    set untimed unread
    break
  }
}
close $handle
puts $report "untimed_ports $untimed"

# Count signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted"
puts $report "routed [design_is_routed]"
close $report

# Show the clock arrival that the port paths use at each corner
set ports_name $::env(REPORTS_DIR)/6_ports.rpt
close [open $ports_name w]
set inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i"} {
    lappend inputs $port
  }
}
foreach corner $::env(CORNERS) {
  set handle [open $ports_name a]
  puts $handle "Ports at $corner: worst input hold path and worst output setup path"
  close $handle
  report_checks -corner $corner -path_delay min -from $inputs -format full_clock_expanded >> $ports_name
  report_checks -corner $corner -path_delay max -to [all_outputs] -format full_clock_expanded >> $ports_name
  report_clock_latency -clock clk -corner $corner >> $ports_name
}
