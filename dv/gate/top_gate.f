// Top-level testbench on the reduced build with the units' netlists; the
// wrappers and netlists themselves are added from the build folder
+define+SNK_REDUCED
rtl/snk_pkg.sv
rtl/snk_ntt_pkg.sv
rtl/snk_seq_expand_pkg.sv
rtl/if/snk_auto_rd_if.sv
rtl/if/snk_job_if.sv
rtl/if/snk_mem_rd_if.sv
rtl/if/snk_mem_wr_if.sv
rtl/if/snk_pwr_if.sv
rtl/if/snk_seq_if.sv
rtl/if/snk_spad_rd_if.sv
rtl/if/snk_spad_wr_if.sv
rtl/if/snk_uop_if.sv
rtl/snk_clk_gate.sv
rtl/snk_sync.sv
rtl/snk_top.sv
dv/gate/fakeram7_models.sv
-f dv/tb/tb.f
+incdir+dv/tb
+incdir+dv/tests
