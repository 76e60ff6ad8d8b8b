# M55 casts the micro-op's one row to 13 bits instead of 15 before the shift. The
# shift takes the width of the 15-bit num_rows field it is assigned to, so the
# one is widened first and every row count stays the same.
[gold]
read_slang gold/rtl/snk_pkg.sv gold/rtl/snk_seq_expand_pkg.sv gold/rtl/snk_ks_pkg.sv gold/rtl/snk_ks_stream_uop.sv --top snk_ks_stream_uop
prep -top snk_ks_stream_uop

[gate]
read_slang gate/rtl/snk_pkg.sv gate/rtl/snk_seq_expand_pkg.sv gate/rtl/snk_ks_pkg.sv gate/rtl/snk_ks_stream_uop.sv --top snk_ks_stream_uop
prep -top snk_ks_stream_uop

# One partition for the whole builder. Its address products defeat the SAT
# strategy part by part, while the AIG engine merges the identical logic of
# the two copies first.
[partition snk_ks_stream_uop]
merge *

[strategy aig]
use sby
engine abc pdr
xprop off
