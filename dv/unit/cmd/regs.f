rtl/snk_pkg.sv
rtl/snk_cmd_regs.sv
dv/unit/cmd/tb_regs.sv
