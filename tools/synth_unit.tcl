# Synthesis of one unit alone at the slow corner

lassign $argv file_list top out_dir
set parameters [lrange $argv 3 end]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set threads [expr {[info exists ::env(THREADS)] ? $::env(THREADS) : 2}]
set seed [expr {[info exists ::env(SEED)] ? $::env(SEED) : 0}]
file mkdir $out_dir

# Expand a file list with its defines and nested lists
proc read_file_list {path defines_var files_var} {
  upvar $defines_var defines $files_var files
  set handle [open $path]
  set words [regexp -all -inline {\S+} [regsub -all -line {//.*$} [read $handle] {}]]
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index] defines files
    } elseif {[string match +define+* $word]} {
      foreach name [lrange [split $word +] 2 end] {
        if {$name ne ""} { lappend defines $name }
      }
    } else {
      lappend files $word
    }
  }
}

set defines {}
set sources {}
read_file_list $file_list defines sources

# Standard cells first, as they set the time unit, then the RAM macros
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs {}
foreach macro {fakeram_32x46 fakeram7_64x256 fakeram7_256x256 fakeram_256x128 fakeram7_2048x39} {
  lappend macro_libs $lib_dir/$macro.lib
}

puts "synth-unit: $top of $file_list into $out_dir ($threads threads, seed $seed, parameters: $parameters)"
set_thread_count $threads
read_liberty {*}$cell_libs {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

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
