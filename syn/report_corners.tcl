# Sign-off summary of a routed unit

set reports $::env(REPORTS_DIR)

# Write the worst setup and hold paths of each corner
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 5 -format full \
    -fields {slew capacitance fanout} > $reports/6_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 -format full \
    -fields {slew capacitance fanout} > $reports/6_hold_$corner.rpt
  puts "report_corners: $corner paths written"
}

# Count signal nets and those that carry wires
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL" && [$net getWire] ne ""} {
    incr routed_nets
  }
}
set handle [open $reports/6_nets.rpt w]
puts $handle "signal_nets $signal_nets"
puts $handle "routed_nets $routed_nets"
close $handle
puts "report_corners: $routed_nets of $signal_nets signal nets routed"
