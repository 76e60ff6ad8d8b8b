# Worst setup slack at WC through each port of a routed unit whose name matches PORTS
# Reads RESULTS, WC_LIBS, PORTS and SLACKS from the environment.

foreach library $::env(WC_LIBS) {
  read_liberty $library
}
read_db $::env(RESULTS)/6_final.odb
read_sdc $::env(RESULTS)/6_final.sdc
read_spef $::env(RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

# One line per port bit: name, direction, slack (ps), the far end of the path
# and, for an output, the slack of the worst path to it from a matching input
set matching_inputs [get_ports $::env(PORTS) -filter "direction == input"]
set summary [open $::env(SLACKS) w]
foreach port [get_ports $::env(PORTS)] {
  set name [get_full_name $port]
  set direction [get_property $port direction]
  if {$direction eq "input"} {
    set paths [find_timing_paths -from $port -path_delay max]
  } else {
    set paths [find_timing_paths -to $port -path_delay max]
  }
  if {[llength $paths] == 0} {
    puts $summary "$name $direction none - none"
    continue
  }
  set path [lindex $paths 0]
  set far_end [expr {$direction eq "input" ? [get_property $path endpoint] : [get_property $path startpoint]}]
  set through none
  if {$direction eq "output" && [llength $matching_inputs] > 0} {
    set through_paths [find_timing_paths -from $matching_inputs -to $port -path_delay max]
    if {[llength $through_paths] > 0} {
      set through [format "%.1f" [get_property [lindex $through_paths 0] slack]]
    }
  }
  puts $summary [format "%s %s %.1f %s %s" $name $direction [get_property $path slack] \
    [get_full_name $far_end] $through]
}
close $summary
