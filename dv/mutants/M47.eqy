# M47 runs the loop over the groups of eight lanes one group past the end. The
# extra group only writes registers past the end of their arrays, which the
# language drops. Proved at 8 lanes, the unit test's and the reduced build's
# lane count. The language reader refuses the selects past the end unless
# told to let them through.
[gold]
read_slang -DSYNTHESIS gold/rtl/snk_pkg.sv gold/rtl/if/snk_uop_if.sv gold/rtl/if/snk_spad_rd_if.sv gold/rtl/if/snk_spad_wr_if.sv gold/rtl/snk_modmul.sv gold/rtl/snk_ram_1rw.sv gold/rtl/snk_lanes_queue.sv gold/rtl/snk_lanes_row_queue.sv gold/rtl/snk_bconv_table.sv gold/rtl/snk_bconv.sv gold/dv/mutants/M47_bconv.sv --top m47_bconv -G LANES=8
prep -top m47_bconv -flatten
memory_map

[gate]
read_slang -DSYNTHESIS -Wno-range-oob -Wno-index-oob gate/rtl/snk_pkg.sv gate/rtl/if/snk_uop_if.sv gate/rtl/if/snk_spad_rd_if.sv gate/rtl/if/snk_spad_wr_if.sv gate/rtl/snk_modmul.sv gate/rtl/snk_ram_1rw.sv gate/rtl/snk_lanes_queue.sv gate/rtl/snk_lanes_row_queue.sv gate/rtl/snk_bconv_table.sv gate/rtl/snk_bconv.sv gold/dv/mutants/M47_bconv.sv --top m47_bconv -G LANES=8
prep -top m47_bconv -flatten
memory_map

# One partition for the whole converter, whose multipliers defeat the SAT
# strategy, while the AIG engine merges the identical logic of the two copies
[partition m47_bconv]
merge *

[strategy aig]
use sby
engine abc pdr
xprop off
