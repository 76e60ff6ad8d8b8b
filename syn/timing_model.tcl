# Liberty models of a part's netlist at WC and BC, ideal clock and no wires
# Reads TOP, NETLIST, SDC, WC_LIBS, BC_LIBS and MODEL (path prefix) from the environment.

source [file join [file dirname [info script]] read_design.tcl]

# The port delays of the SDC do not enter the model, so the part that holds it
# times the whole path from its own registers
foreach corner {WC BC} {
  write_timing_model -scene $corner -library_name $::env(TOP)_$corner -cell_name $::env(TOP) \
    $::env(MODEL)_$corner.lib
}
