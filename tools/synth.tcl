# gatesyn script: one design or unit at the slow corner
# usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS DEFINES LIBERTY...

lassign $argv top file_list sdc out_dir threads defines
set liberty_files [lrange $argv 6 end]

# Expand a file list into defines and sources
proc expand_list {path defines_name sources_name} {
  upvar $defines_name defines
  upvar $sources_name sources
  set handle [open $path]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}$line
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      expand_list [lindex $words $index] defines sources
    } elseif {[string match "+define+*" $word]} {
      foreach name [lrange [split $word +] 2 end] {
        if {$name ne ""} {
          lappend defines $name
        }
      }
    } else {
      lappend sources $word
    }
  }
}

set list_defines {}
set sources {}
expand_list $file_list list_defines sources

file mkdir $out_dir

# Libraries; the standard cells come first since they set the units
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} {*}$liberty_files

set rtl_options [list -top $top]
foreach name [concat $defines $list_defines] {
  lappend rtl_options -define $name
}
# A part of a unit: parameters of its top and modules left as black boxes
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach assignment $::env(SYNTH_PARAMETERS) {
    lappend rtl_options -parameter $assignment
  }
}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    lappend rtl_options -blackbox $module
  }
}
read_rtl {*}$rtl_options {*}$sources

set_design_rules -same_polarity
# Arrays over 4096 bits belong behind the RAM wrapper. A larger limit lets a
# unit that still holds one be measured, and is never the default.
if {[info exists ::env(SYNTH_MEM_MAX_BITS)]} {
  set_memory_limit $::env(SYNTH_MEM_MAX_BITS)
}
set_reset_inputs rst_n
set_thread_count $threads

link_design $top
read_sdc $sdc

# The fastest build of a part shows the least delay of a path that crosses into
# another part, where the default build trades spare time for area
set goal [expr {[info exists ::env(SYNTH_GOAL)] ? $::env(SYNTH_GOAL) : "balanced"}]
synthesize -goal $goal -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Reports
report_results
report_cell_usage
report_checks -path_count 5
