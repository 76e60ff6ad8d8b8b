# Mover read engine with 4 bursts outstanding (MAX_BURSTS) and 16-beat
# bursts: every R beat goes to exactly the client whose burst handshake fed
# its AR, beats owed from before an engine reset are taken and go to no
# client, and never more than 4 bursts are outstanding. Unbounded by
# k-induction. Planted faults: popping the owner FIFO on every beat fails the
# burst count at step 5, and letting a fifth burst out fails at step 7.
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
