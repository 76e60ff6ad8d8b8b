# Mover write engine at 2 writes outstanding and a cold reset of 4 cycles:
# WLAST on the last beat of each burst's AW, one burst at a time, no AW left
# with W beats owed once the mover calls the burst closed, zero strobes on
# the beats finished after an engine reset, each B response to its own client
# once (none for a burst cut by reset), and the limit of 2 writes. Unbounded
# by k-induction. Planted fault: clearing the burst record on an engine reset
# fails the closed-burst check at step 8.
[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang snk_pkg.sv snk_dma_wr.sv dma_wr_fv.sv --top dma_wr_fv
prep -top dma_wr_fv

[files]
../rtl/snk_pkg.sv
../rtl/snk_dma_wr.sv
dma_wr_fv.sv
