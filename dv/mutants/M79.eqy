# M79 runs the loop that picks each lane's accumulator one lane past the
# end. The extra lane only assigns a word past the end of the accumulator
# array, which the language drops, from reads past the end of the two sum
# arrays. Proved at 8 lanes, the unit test's and the reduced build's lane
# count, on the converter with flat ports of M47's proof. The language reader
# refuses the selects past the end unless told to let them through.
[gold]
read_slang -DSYNTHESIS gold/rtl/snk_pkg.sv gold/rtl/if/snk_uop_if.sv gold/rtl/if/snk_spad_rd_if.sv gold/rtl/if/snk_spad_wr_if.sv gold/rtl/snk_modmul.sv gold/rtl/snk_ram_1rw.sv gold/rtl/snk_lanes_queue.sv gold/rtl/snk_lanes_row_queue.sv gold/rtl/snk_bconv_table.sv gold/rtl/snk_bconv.sv gold/dv/mutants/M47_bconv.sv --top m47_bconv -G LANES=8
prep -top m47_bconv -flatten
memory_map

[gate]
read_slang -DSYNTHESIS -Wno-range-oob -Wno-index-oob gate/rtl/snk_pkg.sv gate/rtl/if/snk_uop_if.sv gate/rtl/if/snk_spad_rd_if.sv gate/rtl/if/snk_spad_wr_if.sv gate/rtl/snk_modmul.sv gate/rtl/snk_ram_1rw.sv gate/rtl/snk_lanes_queue.sv gate/rtl/snk_lanes_row_queue.sv gate/rtl/snk_bconv_table.sv gate/rtl/snk_bconv.sv gold/dv/mutants/M47_bconv.sv --top m47_bconv -G LANES=8
prep -top m47_bconv -flatten
memory_map

# Induction settles each partition, and the AIG engine takes any that it leaves
[strategy sat]
use sat
depth 2

[strategy aig]
use sby
engine abc pdr
xprop off
