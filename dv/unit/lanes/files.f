rtl/snk_pkg.sv
rtl/if/snk_uop_if.sv
rtl/if/snk_auto_rd_if.sv
rtl/if/snk_spad_rd_if.sv
rtl/if/snk_spad_wr_if.sv
rtl/snk_modmul.sv
rtl/snk_ram_1rw.sv
rtl/snk_clk_gate.sv
rtl/snk_lanes_queue.sv
rtl/snk_lanes_row_queue.sv
rtl/snk_lanes_datapath.sv
rtl/snk_lanes_ctrl.sv
rtl/snk_lanes.sv
rtl/snk_auto.sv
rtl/chk/snk_modmul_chk.sv
dv/unit/lanes/tb_spad.sv
dv/unit/lanes/tb.sv
rtl/chk/snk_auto_chk.sv
rtl/chk/snk_lanes_chk.sv
