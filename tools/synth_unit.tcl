# Synthesis of one unit alone at the slow corner

lassign $argv file_list top out_dir
set parameters [lrange $argv 3 end]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set threads [expr {[info exists ::env(THREADS)] ? $::env(THREADS) : 2}]
set seed [expr {[info exists ::env(SEED)] ? $::env(SEED) : 0}]
file mkdir $out_dir

source [file join [file dirname [info script]] synth_common.tcl]

set defines {}
set sources {}
read_file_list $file_list defines sources

puts "synth-unit: $top of $file_list into $out_dir ($threads threads, seed $seed, parameters: $parameters)"
load_libraries $threads $cell_libs $macro_libs

# Read the unit with the build's defines
set read_options {}
foreach name $defines { lappend read_options -define $name }
foreach setting $parameters { lappend read_options -parameter $setting }
set_design_rules -same_polarity
read_rtl -top $top {*}$read_options {*}$sources
link_design $top
read_sdc syn/constraints.sdc
synthesize -seed $seed

# Write the netlist and reports
puts "synth-unit: writing results"
write_netlist $out_dir/$top.v
report_design_area > $out_dir/area.rpt
report_worst_slack -max > $out_dir/slack.rpt
report_tns -max >> $out_dir/slack.rpt
report_checks -path_count 3 > $out_dir/paths.rpt
report_results > $out_dir/summary.rpt
# Time the paths from the cells that FROM names, such as a group of request flops
if {[info exists ::env(FROM)]} {
  report_checks -from [get_cells $::env(FROM)] -path_count 10 -format end > $out_dir/from.rpt
}
puts "synth-unit: done"
