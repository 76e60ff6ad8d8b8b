// Bound checker modules, simulation only
rtl/chk/snk_auto_chk.sv
rtl/chk/snk_bconv_chk.sv
rtl/chk/snk_cmd_chk.sv
rtl/chk/snk_dma_chk.sv
rtl/chk/snk_expand_call_chk.sv
rtl/chk/snk_expand_chk.sv
rtl/chk/snk_ks_chk.sv
rtl/chk/snk_ks_stream_chk.sv
rtl/chk/snk_lanes_chk.sv
rtl/chk/snk_modmul_chk.sv
rtl/chk/snk_ntt_chk.sv
rtl/chk/snk_pwr_chk.sv
rtl/chk/snk_seq_chk.sv
rtl/chk/snk_seq_mul_chk.sv
rtl/chk/snk_spad_chk.sv
