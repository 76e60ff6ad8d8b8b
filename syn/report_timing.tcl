# Setup and hold slack of a netlist at the WC and BC corners, ideal clock and no wires
# Reads TOP, NETLIST, SDC, WC_LIBS, BC_LIBS and SUMMARY from the environment, and
# NAME for the row when a part of a unit is timed.

source [file join [file dirname [info script]] read_design.tcl]

set cells [llength [get_cells *]]
set macros [llength [get_cells -quiet -filter "ref_name =~ fakeram*" *]]

set name [expr {[info exists ::env(NAME)] ? $::env(NAME) : $::env(TOP)}]
set summary [open $::env(SUMMARY) w]
foreach corner {WC BC} {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts $summary [format "%-10s %-3s %8d %5d %10.1f %10.1f" $name $corner $cells $macros $setup $hold]
}
close $summary

# Worst setup paths for the designers
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -corner WC -digits 1
