# Timing of the routed units joined under tbx_top

set out_dir $::env(JOINED_DIR)
set pnr_dir $::env(PNR_DIR)
set units $::env(JOINED_UNITS)
set corners {WC BC}
file mkdir $out_dir

# Read both corners
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(JOINED_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
puts "joined: libraries read"

# Link the synthesized top over the routed units
read_verilog $::env(JOINED_NETLIST)
link_design -hier tbx_top
puts "joined: tbx_top linked"

# Check that every instance of the top is a routed unit, and every unit is used
set instances {}
foreach cell [get_cells *] {
  set unit [get_property $cell ref_name]
  if {[lsearch -exact $units $unit] < 0} {
    puts "joined: ERROR instance [get_full_name $cell] of $unit is not a routed unit"
    exit 1
  }
  dict lappend instances $unit [get_full_name $cell]
}
foreach unit $units {
  if {![dict exists $instances $unit]} {
    puts "joined: ERROR unit $unit has no instance in tbx_top"
    exit 1
  }
}

# Annotate each instance with the parasitics extracted from its own layout
dict for {unit names} $instances {
  foreach name $names {
    set spef $pnr_dir/results/asap7/tbx/$unit/6_final.spef
    if {![file exists $spef]} {
      puts "joined: ERROR no parasitics for $name ($spef)"
      exit 1
    }
    read_spef -path $name $spef
    puts "joined: $name annotated from $unit"
  }
}

read_sdc $::env(JOINED_SDC)
set_propagated_clock [all_clocks]

# Collect the ports of every unit but the clock, which paths between units pass
set border_pins {}
dict for {unit names} $instances {
  foreach name $names {
    foreach pin [get_pins $name/*] {
      if {![string match */clk [get_full_name $pin]]} {
        lappend border_pins $pin
      }
    }
  }
}
puts "joined: [llength $border_pins] unit ports"

report_parasitic_annotation > $out_dir/annotation.rpt
foreach corner $corners {
  report_clock_latency -corner $corner > $out_dir/latency_$corner.rpt
}

# Write the worst paths across a unit border, those between two units' registers, then all paths
set registers [all_registers]
foreach corner $corners {
  report_checks -corner $corner -path_delay max -through $border_pins -group_path_count 10 \
    -format full_clock -fields {slew capacitance fanout} > $out_dir/border_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -through $border_pins -group_path_count 10 \
    -format full_clock -fields {slew capacitance fanout} > $out_dir/border_hold_$corner.rpt
  report_checks -corner $corner -path_delay max -from $registers -through $border_pins -to $registers \
    -group_path_count 10 > $out_dir/units_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -from $registers -through $border_pins -to $registers \
    -group_path_count 10 > $out_dir/units_hold_$corner.rpt
  report_checks -corner $corner -path_delay max -group_path_count 5 > $out_dir/all_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 > $out_dir/all_hold_$corner.rpt
  puts "joined: $corner paths written"
}
puts "joined: done"
