# Shared setup of the synthesis scripts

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

# Load the libraries with the cells that synthesis may not use
proc load_libraries {threads cell_libs macro_libs} {
  set_thread_count $threads
  read_liberty {*}$cell_libs {*}$macro_libs
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
}
