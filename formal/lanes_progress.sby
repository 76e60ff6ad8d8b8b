# Lanes at 8 lanes, a read queue of 2 and an output queue of 4, the read port
# answering 2 cycles after each request and the write port always ready:
# micro-ops of 1 or 2 rows other than the tensor pair retire in order, none
# unasked, the unit is busy while one is held, and the oldest retires within
# 23 cycles of being taken or of the retire before it. The datapath is a stand-in with its 11-cycle
# latency and side band.
# bmc: bounded to 27 cycles. A micro-op taken in the first cycle after reset
# reaches the bound at step 26, so the depth covers the first micro-ops only
# (six reads, 2 cycles of latency, a launch, 11 datapath cycles, the output
# queue, the write and the retire). A bound of 22 fails at step 25, so 23 is
# tight. Unbounded runs (PDR) and deeper runs did not finish in minutes.
# Planted fault: dropping the retire when the read queue is empty fails the
# busy check at step 18.
[options]
mode bmc
depth 27
timeout 600

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS snk_pkg.sv snk_uop_if.sv snk_auto_rd_if.sv snk_spad_wr_if.sv snk_ram_1rw.sv snk_lanes_queue.sv snk_lanes_row_queue.sv lanes_datapath_stub.sv snk_lanes_ctrl.sv snk_lanes.sv lanes_progress_fv.sv --top lanes_progress_fv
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
