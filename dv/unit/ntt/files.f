rtl/snk_pkg.sv
rtl/if/snk_uop_if.sv
rtl/if/snk_spad_rd_if.sv
rtl/if/snk_spad_wr_if.sv
rtl/snk_ntt_pkg.sv
rtl/snk_clk_gate.sv
rtl/snk_modmul.sv
rtl/snk_ram_1rw.sv
rtl/snk_ntt_buffer.sv
rtl/snk_ntt_write_buffer.sv
rtl/snk_ntt_twiddle.sv
rtl/snk_ntt_butterfly.sv
rtl/snk_ntt.sv
rtl/chk/snk_modmul_chk.sv
rtl/chk/snk_ntt_chk.sv
dv/unit/ntt/tb_ntt_spad.sv
dv/unit/ntt/tb.sv
