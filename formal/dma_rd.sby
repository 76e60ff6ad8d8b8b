# Mover read engine at its real sizes (32 bursts, 16 beats): every beat goes
# exactly once to the client whose request made its burst, ARs add up to each
# request, at most 32 bursts outstanding, and beats owed from before an engine
# reset reach no client.
[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang snk_pkg.sv snk_dma_burst.sv snk_dma_rd.sv dma_rd_fv.sv --top dma_rd_fv
prep -top dma_rd_fv

[files]
../rtl/snk_pkg.sv
../rtl/snk_dma_burst.sv
../rtl/snk_dma_rd.sv
dma_rd_fv.sv
