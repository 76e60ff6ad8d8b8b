rtl/snk_pkg.sv
rtl/if/snk_spad_rd_if.sv
rtl/if/snk_spad_wr_if.sv
rtl/if/snk_pwr_if.sv
rtl/snk_ram_1rw.sv
rtl/snk_sync.sv
rtl/snk_spad_port.sv
rtl/snk_spad_arb.sv
rtl/snk_spad_bank.sv
rtl/snk_spad.sv
rtl/snk_pwr.sv
rtl/chk/snk_spad_chk.sv
rtl/chk/snk_pwr_chk.sv
dv/unit/spad/tb_spad_pwr.sv
