# Delays of the grant path's segments inside one scratchpad part at WC, ideal
# clock and no wires. Reads TOP, NETLIST, SDC, WC_LIBS, BC_LIBS and SUMMARY
# from the environment, and NAME for the row.

source [file join [file dirname [info script]] read_design.tcl]

set period [get_property [get_clocks clk] period]
set summary [open $::env(SUMMARY) w]

# Delay of the worst path, and what its end takes from the period (setup and
# uncertainty at a register, the output delay at a port). A path from a
# register counts from the ideal clock edge at 0, so it holds clock to output.
proc segment {label from to} {
  global period summary
  set path [lindex [find_timing_paths -from $from -to $to -path_delay max -corner WC] 0]
  if {$path eq ""} {
    error "no path for segment $label"
  }
  set points [get_property $path points]
  set first [get_property [lindex $points 0] pin]
  set start [expr {[get_property $first direction] eq "input" ? [get_property [lindex $points 0] arrival] : 0.0}]
  set end [get_property [lindex $points end] arrival]
  set slack [get_property $path slack]
  puts $summary [format "%-14s %-28s %7.1f %7.1f  %s -> %s" $::env(NAME) $label [expr {$end - $start}] \
    [expr {$period - $slack - $end}] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

switch $::env(TOP) {
  snk_spad_port {
    segment head_valid [all_registers -clock_pins] [get_ports {head_valid head_target*}]
    segment pop_to_queue [get_ports {head_pop all_pop*}] [all_registers -data_pins]
  }
  snk_spad_arb {
    segment heads_to_grant [get_ports {port_valid* port_target*}] [get_ports grant*]
    segment ready_to_grant [get_ports bank_ready*] [get_ports grant*]
  }
  snk_spad_bank {
    segment launch_to_access [get_ports {launch_valid* launch_target* launch_addr*}] [all_registers -data_pins]
    segment ready_register [all_registers -clock_pins] [get_ports ready]
  }
  default {
    error "no grant-path segments for $::env(TOP)"
  }
}
close $summary
