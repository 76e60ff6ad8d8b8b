// Expander unit testbench with the reference model
rtl/snk_pkg.sv
rtl/snk_seq_expand_pkg.sv
rtl/snk_ks_pkg.sv
rtl/if/snk_job_if.sv
rtl/if/snk_mem_rd_if.sv
rtl/if/snk_seq_if.sv
rtl/snk_ram_1rw.sv
rtl/snk_seq_plan.sv
rtl/snk_seq_overlap.sv
rtl/snk_ks_rot.sv
rtl/snk_ks_uop.sv
rtl/snk_ks.sv
rtl/snk_ks_stream_decode.sv
rtl/snk_ks_stream_uop.sv
rtl/snk_ks_stream_group.sv
rtl/snk_ks_stream_loop.sv
rtl/snk_ks_stream.sv
rtl/snk_rescale.sv
rtl/snk_seq_mul.sv
rtl/snk_seq_layer.sv
rtl/snk_seq_layer_add.sv
rtl/snk_seq_expand_check.sv
rtl/snk_seq_expand_sizes.sv
rtl/snk_seq_expand_setup.sv
rtl/snk_seq_expand_call.sv
rtl/snk_seq_expand.sv
rtl/chk/snk_expand_call_chk.sv
rtl/chk/snk_expand_chk.sv
rtl/chk/snk_ks_chk.sv
rtl/chk/snk_ks_stream_chk.sv
rtl/chk/snk_seq_mul_chk.sv
dv/unit/expand/tb_expand.sv
