# Liberty models of a part's netlist at WC and BC, ideal clock and no wires
# Reads TOP, NETLIST, SDC, WC_LIBS, BC_LIBS and MODEL (path prefix) from the environment.

define_corners WC BC
foreach corner {WC BC} {
  foreach library $::env(${corner}_LIBS) {
    read_liberty -corner $corner $library
  }
}

read_verilog $::env(NETLIST)
link_design -no_black_boxes $::env(TOP)
read_sdc $::env(SDC)

# The port delays of the SDC do not enter the model, so the part that holds it
# times the whole path from its own registers
foreach corner {WC BC} {
  write_timing_model -scene $corner -library_name $::env(TOP)_$corner -cell_name $::env(TOP) \
    $::env(MODEL)_$corner.lib
}
