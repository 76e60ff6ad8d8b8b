# Worst setup slack at WC through each port of a routed unit whose name matches PORTS
# Reads RESULTS, WC_LIBS, PORTS and SLACKS from the environment.

foreach library $::env(WC_LIBS) {
  read_liberty $library
}
read_db $::env(RESULTS)/6_final.odb
read_sdc $::env(RESULTS)/6_final.sdc
read_spef $::env(RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

# One line per port bit: name, direction, slack (ps) and the far end of the path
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
    puts $summary "$name $direction none -"
    continue
  }
  set path [lindex $paths 0]
  set far_end [expr {$direction eq "input" ? [get_property $path endpoint] : [get_property $path startpoint]}]
  puts $summary [format "%s %s %.1f %s" $name $direction [get_property $path slack] \
    [get_full_name $far_end]]
}
close $summary
