# Liberty model of a part's netlist at one corner, ideal clock and no wires
# Reads TOP, NETLIST, SDC, CORNERS (one corner), its <corner>_LIBS and MODEL
# (path prefix) from the environment.

source [file join [file dirname [info script]] read_design.tcl]

# Each corner is written by a run of its own with only that corner loaded. With
# both loaded the BC model came out about 200 ps slow on every arc (a constant
# offset), and each model took about 1.7 times as long.
if {[llength $corners] != 1} {
  error "timing_model.tcl takes one corner, not '$corners'"
}
set corner [lindex $corners 0]

# The port delays of the SDC do not enter the model, so the part that holds it
# times the whole path from its own registers
write_timing_model -scene $corner -library_name $::env(TOP)_$corner -cell_name $::env(TOP) \
  $::env(MODEL)_$corner.lib
