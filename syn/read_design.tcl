# Libraries of each corner in CORNERS (WC and BC if unset), the netlist and the
# SDC, from TOP, NETLIST, SDC, CORNERS and <corner>_LIBS

set corners [expr {[info exists ::env(CORNERS)] ? $::env(CORNERS) : {WC BC}}]
define_corners {*}$corners
foreach corner $corners {
  foreach library $::env(${corner}_LIBS) {
    read_liberty -corner $corner $library
  }
}

read_verilog $::env(NETLIST)
link_design -no_black_boxes $::env(TOP)
read_sdc $::env(SDC)
