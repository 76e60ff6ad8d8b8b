rtl/snk_pkg.sv
rtl/if/snk_uop_if.sv
rtl/if/snk_spad_rd_if.sv
rtl/if/snk_spad_wr_if.sv
rtl/snk_modmul.sv
rtl/snk_ram_1rw.sv
rtl/snk_clk_gate.sv
rtl/snk_lanes_queue.sv
rtl/snk_lanes_row_queue.sv
rtl/snk_bconv_table.sv
rtl/snk_bconv.sv
rtl/chk/snk_modmul_chk.sv
rtl/chk/snk_bconv_chk.sv
dv/unit/lanes/tb_spad.sv
dv/unit/bconv/tb.sv
