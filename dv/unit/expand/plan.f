// Plan walk testbench with the reference rule
rtl/snk_pkg.sv
rtl/snk_seq_expand_pkg.sv
rtl/snk_seq_plan.sv
dv/unit/expand/tb_plan.sv
