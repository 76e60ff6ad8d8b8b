# The progress proof of the lanes for the tensor micro-ops, in the harness of
# the other operations (8 lanes, a read queue of 2, an output queue of 4, reads
# answered 2 cycles after each request, writes always ready): LOP_TENSOR0 and
# LOP_TENSOR1 of 1 or 2 rows retire once each and in order, the unit is busy
# while one is held, and the oldest retires within 44 cycles of being taken or
# of the retire before it. The bound is about twice that of one pass, because
# the second pass of LOP_TENSOR1 reads only after every row of the first has
# been written, and then takes a second trip through the read port and the
# datapath.
# bmc: bounded to 48 cycles. A bound of 43 fails at step 46, so 44 is tight
# for a micro-op taken in the first cycle after reset. The proof keeps its own
# configuration because the deeper run with every operation free had not
# passed step 31 after two minutes, with each step half as long again as the
# one before. Planted fault: marking the last row of the first pass as the
# micro-op's last row fails the check that no retire comes unasked at step 22.
[options]
mode bmc
depth 48
timeout 600

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -G TENSOR=1 snk_pkg.sv snk_uop_if.sv snk_auto_rd_if.sv snk_spad_wr_if.sv snk_ram_1rw.sv snk_lanes_queue.sv snk_lanes_row_queue.sv lanes_datapath_stub.sv snk_lanes_ctrl.sv snk_lanes.sv lanes_progress_fv.sv --top lanes_progress_fv
prep -top lanes_progress_fv

[files]
../rtl/snk_pkg.sv
../rtl/if/snk_uop_if.sv
../rtl/if/snk_auto_rd_if.sv
../rtl/if/snk_spad_wr_if.sv
../rtl/snk_ram_1rw.sv
../rtl/snk_lanes_queue.sv
../rtl/snk_lanes_row_queue.sv
lanes_datapath_stub.sv
../rtl/snk_lanes_ctrl.sv
../rtl/snk_lanes.sv
lanes_progress_fv.sv
