# WC and BC libraries, the netlist and the SDC, from TOP, NETLIST, SDC, WC_LIBS and BC_LIBS

define_corners WC BC
foreach corner {WC BC} {
  foreach library $::env(${corner}_LIBS) {
    read_liberty -corner $corner $library
  }
}

read_verilog $::env(NETLIST)
link_design -no_black_boxes $::env(TOP)
read_sdc $::env(SDC)
