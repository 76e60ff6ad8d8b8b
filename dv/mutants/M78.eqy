# M78 runs the lanes' group copies of q and mu one group past the end. The
# extra group only writes registers past the end of their arrays, which the
# language drops, and its read past the end of the lane row has no load.
# Proved at 8 lanes, the unit test's and the reduced build's lane count. The
# language reader refuses the selects past the end unless told to let them
# through.
#
# At 8 lanes the group registers are memories of one word. Later passes trim
# their address ports to no bits, which would land the extra group's write on
# word 0, so the writes past the end are dropped first, as the language does.
[gold]
read_slang -DSYNTHESIS -DSNK_REDUCED gold/rtl/snk_pkg.sv gold/rtl/snk_modmul.sv gold/rtl/snk_lanes_datapath.sv --top snk_lanes_datapath -G LANES=8
memory_memx m:*s3_q m:*s3_mu
prep -top snk_lanes_datapath -flatten
memory_map

[gate]
read_slang -DSYNTHESIS -DSNK_REDUCED -Wno-range-oob -Wno-index-oob gate/rtl/snk_pkg.sv gate/rtl/snk_modmul.sv gate/rtl/snk_lanes_datapath.sv --top snk_lanes_datapath -G LANES=8
memory_memx m:*s3_q m:*s3_mu
prep -top snk_lanes_datapath -flatten
memory_map

# Induction settles each partition, and the AIG engine takes any that it leaves
[strategy sat]
use sat
depth 2

[strategy aig]
use sby
engine abc pdr
xprop off
