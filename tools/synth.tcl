# Synthesis at the slow corner

lassign $argv file_list out_dir
set options [lrange $argv 2 end]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set threads [expr {[info exists ::env(THREADS)] ? $::env(THREADS) : 2}]
file mkdir $out_dir

source [file join [file dirname [info script]] synth_common.tcl]

set defines {}
set sources {}
read_file_list $file_list defines sources

puts "synth: $file_list into $out_dir ($threads threads, options: $options)"
load_libraries $threads $cell_libs $macro_libs

# Read the design
set read_options {}
foreach name $defines { lappend read_options -define $name }
set_design_rules -same_polarity
read_rtl -top tbx_top {*}$read_options {*}$sources
# Keep each layout unit with the ports of its source, so that it can be laid out alone
# Take the units from the flow's own list, so that the two cannot part.
if {"keep" in $options} {
  if {![info exists ::env(KEEP_UNITS)] || [llength $::env(KEEP_UNITS)] == 0} {
    error "synth: keep asks for the layout units in KEEP_UNITS"
  }
  puts "synth: keeping [llength $::env(KEEP_UNITS)] units: $::env(KEEP_UNITS)"
  set_keep_hierarchy -ports $::env(KEEP_UNITS)
}
link_design tbx_top
read_sdc syn/constraints.sdc

# Build the netlist
set synth_options {}
if {"stages" in $options} { lappend synth_options -stages $out_dir/stages }
synthesize {*}$synth_options

# Write the netlist and reports
puts "synth: writing results"
write_netlist $out_dir/tbx_top.v
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_worst_slack -max > $out_dir/slack.rpt
report_tns -max >> $out_dir/slack.rpt
report_checks -path_count 20 -format end > $out_dir/endpoints.rpt
report_checks -path_count 3 > $out_dir/paths.rpt
report_results > $out_dir/summary.rpt
report_estimate -path_count 5 > $out_dir/estimate.rpt
puts "synth: done"
