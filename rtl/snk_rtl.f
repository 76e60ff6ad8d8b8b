// Synthesizable sources of snk_top, full build (64 lanes, 64 banks, 2^16, 32 limbs)
rtl/snk_pkg.sv
rtl/snk_ntt_pkg.sv
rtl/snk_seq_expand_pkg.sv
rtl/snk_ks_pkg.sv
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
rtl/snk_ram_1rw.sv
rtl/snk_auto.sv
rtl/snk_bconv.sv
rtl/snk_bconv_table.sv
rtl/snk_cmd.sv
rtl/snk_cmd_check.sv
rtl/snk_cmd_fetch.sv
rtl/snk_cmd_perf.sv
rtl/snk_cmd_regs.sv
rtl/snk_dma.sv
rtl/snk_dma_burst.sv
rtl/snk_dma_load.sv
rtl/snk_dma_pack.sv
rtl/snk_dma_rd.sv
rtl/snk_dma_store.sv
rtl/snk_dma_unpack.sv
rtl/snk_dma_wr.sv
rtl/snk_ks.sv
rtl/snk_ks_stream_decode.sv
rtl/snk_ks_stream_uop.sv
rtl/snk_ks_stream_group.sv
rtl/snk_ks_stream_loop.sv
rtl/snk_ks_stream.sv
rtl/snk_ks_rot.sv
rtl/snk_ks_uop.sv
rtl/snk_lanes.sv
rtl/snk_lanes_ctrl.sv
rtl/snk_lanes_datapath.sv
rtl/snk_lanes_queue.sv
rtl/snk_lanes_row_queue.sv
rtl/snk_modmul.sv
rtl/snk_ntt.sv
rtl/snk_ntt_buffer.sv
rtl/snk_ntt_butterfly.sv
rtl/snk_ntt_twiddle.sv
rtl/snk_ntt_write_buffer.sv
rtl/snk_pwr.sv
rtl/snk_rescale.sv
rtl/snk_seq_mul.sv
rtl/snk_seq.sv
rtl/snk_seq_dispatch.sv
rtl/snk_seq_expand_call.sv
rtl/snk_seq_expand.sv
rtl/snk_seq_expand_check.sv
rtl/snk_seq_expand_sizes.sv
rtl/snk_seq_expand_setup.sv
rtl/snk_seq_layer.sv
rtl/snk_seq_layer_add.sv
rtl/snk_seq_plan.sv
rtl/snk_seq_overlap.sv
rtl/snk_seq_scoreboard.sv
rtl/snk_spad.sv
rtl/snk_spad_arb.sv
rtl/snk_spad_bank.sv
rtl/snk_spad_port.sv
rtl/snk_top.sv
