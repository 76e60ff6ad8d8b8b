# M59 resets the layer walker's sum select to 1. The walker waits at WkEnd from
# reset on, where no output reads the select, and every layer start clears it
# before the walk leaves WkEnd. A wrapper holds both copies in reset for their
# first cycle, the walker's state is left unmatched, and the search covers
# every state reachable from the two reset states.
[gold]
read_slang gold/rtl/snk_pkg.sv gold/rtl/snk_seq_expand_pkg.sv gold/rtl/snk_seq_layer.sv gold/dv/mutants/M59_layer.sv --top m59_layer
prep -top m59_layer -flatten
setattr -set init 1'b0 w:started

[gate]
read_slang gate/rtl/snk_pkg.sv gate/rtl/snk_seq_expand_pkg.sv gate/rtl/snk_seq_layer.sv gold/dv/mutants/M59_layer.sv --top m59_layer
prep -top m59_layer -flatten
setattr -set init 1'b0 w:started

[match m59_layer]
gold-nomatch u_layer.*
gold-nomatch started
gold-nomatch layer_*

[partition m59_layer]
merge *

[strategy reach]
use sby
engine abc pdr
xprop off
