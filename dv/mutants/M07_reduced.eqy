# M07 narrows the slot count to 10 bits. At most 512 slots exist at N = 2^12 or
# above, so it holds for every ring degree that the sequencer lets through.
# Lanes, banks and rows of the reduced build, whose package has 15-bit row fields.
[gold]
read_slang -D SNK_REDUCED gold/rtl/snk_pkg.sv gold/rtl/snk_seq_expand_pkg.sv gold/rtl/snk_seq_plan.sv gold/dv/mutants/M07_plan.sv --top m07_plan -G LANES=8 -G BANKS=8 -G BANK_ROWS=4096
prep -top m07_plan -flatten

[gate]
read_slang -D SNK_REDUCED gate/rtl/snk_pkg.sv gate/rtl/snk_seq_expand_pkg.sv gate/rtl/snk_seq_plan.sv gold/dv/mutants/M07_plan.sv --top m07_plan -G LANES=8 -G BANKS=8 -G BANK_ROWS=4096
prep -top m07_plan -flatten

# The slot count and its inputs stay inside one partition with the clamp on log N
[match m07_plan]
gold-nomatch u_plan.log_n
gold-nomatch u_plan.log_slot_rows
gold-nomatch u_plan.total_slots

[strategy sat]
use sat
depth 5
