# M59 resets the layer walker's sum select to 1. The walker waits at WkEnd from
# reset on, where no output reads the select, and every layer start clears it
# before the walk leaves WkEnd. Both copies start from their reset values, and
# the search covers every state reachable from there.
[gold]
read_slang gold/rtl/snk_pkg.sv gold/rtl/snk_seq_expand_pkg.sv gold/rtl/snk_seq_layer.sv --top snk_seq_layer
prep -top snk_seq_layer -flatten
setattr -set init 3'd7 w:walk
setattr -set init 1'b0 w:sum_select

[gate]
read_slang gate/rtl/snk_pkg.sv gate/rtl/snk_seq_expand_pkg.sv gate/rtl/snk_seq_layer.sv --top snk_seq_layer
prep -top snk_seq_layer -flatten
setattr -set init 3'd7 w:walk
setattr -set init 1'b1 w:sum_select

# The walk state stays inside the partition of the select, so that the two are
# never cut apart, and one partition holds the whole walker
[match snk_seq_layer]
gold-nomatch walk
gold-nomatch sum_select

[partition snk_seq_layer]
merge *

[strategy reach]
use sby
engine abc pdr
xprop off
