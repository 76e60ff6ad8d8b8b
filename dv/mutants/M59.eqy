# M59 resets the layer walker's sum select to 1. The walker waits at WkEnd from
# reset on, where no output reads the select, and it leaves WkEnd only on ready,
# which clears the select in both copies. A wrapper holds both copies in reset
# for their first cycle. The walker's state, the select and the two regions
# that it picks are left unmatched, so the partitions that read them hold both
# copies, and a search from the reset state covers every state they can reach.
# Every other register starts at zero in both copies, which the reset in the
# first cycle overrides, and the undefined constants are zero in both alike.
[gold]
read_slang gold/rtl/snk_pkg.sv gold/rtl/snk_seq_expand_pkg.sv gold/rtl/snk_seq_layer.sv gold/dv/mutants/M59_layer.sv --top m59_layer
prep -top m59_layer -flatten
setattr -set init 1'b0 w:started
setattr -set init 3'b111 w:u_layer.walk
setattr -set init 1'b0 w:u_layer.sum_select
setundef -zero -init

[gate]
read_slang gate/rtl/snk_pkg.sv gate/rtl/snk_seq_expand_pkg.sv gate/rtl/snk_seq_layer.sv gold/dv/mutants/M59_layer.sv --top m59_layer
prep -top m59_layer -flatten
setattr -set init 1'b0 w:started
setattr -set init 3'b111 w:u_layer.walk
setattr -set init 1'b1 w:u_layer.sum_select
setundef -zero -init

[match m59_layer]
gold-nomatch started
gold-nomatch u_layer.walk
gold-nomatch u_layer.sum_select
gold-nomatch u_layer.sum_region
gold-nomatch u_layer.sum_other

# Induction settles the partitions of plain logic, and PDR the ones that hold
# the walker
[strategy sat]
use sat
depth 3
timeout 20

[strategy reach]
use sby
engine abc pdr
xprop off
