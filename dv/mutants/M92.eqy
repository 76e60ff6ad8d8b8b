# M92 runs the queued-bank loop over a third target of each port queue entry,
# past the end of its packed pair of targets. The read past the end is undefined
# and names no bank, so the language drops the write it indexes. The wrapper
# gives the scratchpad flat ports at 8 lanes, 2 banks and 16 rows. The ports,
# the arbiter and the banks are the same source on both sides, so they are
# black boxes and the proof covers the scratchpad's own logic around them.
[gold]
read_slang -DSYNTHESIS -DSNK_REDUCED gold/rtl/snk_pkg.sv gold/rtl/if/snk_pwr_if.sv gold/rtl/if/snk_spad_rd_if.sv gold/rtl/if/snk_spad_wr_if.sv gold/rtl/snk_clk_gate.sv gold/rtl/snk_ram_1rw.sv gold/rtl/snk_sync.sv gold/rtl/snk_spad.sv gold/rtl/snk_spad_arb.sv gold/rtl/snk_spad_bank.sv gold/rtl/snk_spad_port.sv  gold/dv/mutants/M92_spad.sv --top m92_spad --keep-hierarchy
blackbox snk_spad_bank* snk_spad_port* snk_spad_arb*
hierarchy -top m92_spad
flatten
prep -top m92_spad

[gate]
read_slang -DSYNTHESIS -DSNK_REDUCED -Wno-range-oob -Wno-index-oob gate/rtl/snk_pkg.sv gate/rtl/if/snk_pwr_if.sv gate/rtl/if/snk_spad_rd_if.sv gate/rtl/if/snk_spad_wr_if.sv gate/rtl/snk_clk_gate.sv gate/rtl/snk_ram_1rw.sv gate/rtl/snk_sync.sv gate/rtl/snk_spad.sv gate/rtl/snk_spad_arb.sv gate/rtl/snk_spad_bank.sv gate/rtl/snk_spad_port.sv  gold/dv/mutants/M92_spad.sv --top m92_spad --keep-hierarchy
blackbox snk_spad_bank* snk_spad_port* snk_spad_arb*
hierarchy -top m92_spad
flatten
prep -top m92_spad

[strategy sat]
use sat
depth 2
