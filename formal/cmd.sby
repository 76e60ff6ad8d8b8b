# Command unit with a job queue of 2 (JOB_QUEUE_DEPTH): every descriptor
# taken into the queue gets exactly one completion record, in ring order and
# at its own completion slot, whatever its code (CANCELLED and ABORT
# included), and none is owed once the unit is idle or posts its error.
# The register port, under engine resets of any length and timing: no
# response offered in reset, an owed response offered again with its code and
# data, write data only after its address, one write and one read at a time,
# a response only for an access taken, and every access answered after at
# most one cycle out of reset once its address (and data) are held.
# bmc: bounded to 22 cycles. The cover task reaches a CANCELLED record after
# the queue was full at step 15 and an ABORT record at step 17, so the depth
# holds a full queue, its cancellation and the records behind it.
# The port's record has no reset of its own, and a cold reset (32 cycles) is
# longer than the proof, so the harness assumes that the record starts empty.
# The descriptor check is a stand-in with the same two-stage timing and a free
# code, because the front end does not read $onehot.
# Planted faults: leaving the queue head in place on a cancel fails the record
# order at step 14, and clearing the write record on an engine reset fails the
# one-write check at step 3.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 40
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang snk_pkg.sv snk_mem_rd_if.sv snk_mem_wr_if.sv snk_job_if.sv snk_pwr_if.sv snk_ram_1rw.sv cmd_check_stub.sv snk_cmd_fetch.sv snk_cmd_perf.sv snk_cmd_regs.sv snk_cmd.sv cmd_fv.sv -D SYNTHESIS --top cmd_fv
prep -top cmd_fv

[files]
../rtl/snk_pkg.sv
../rtl/if/snk_mem_rd_if.sv
../rtl/if/snk_mem_wr_if.sv
../rtl/if/snk_job_if.sv
../rtl/if/snk_pwr_if.sv
../rtl/snk_ram_1rw.sv
cmd_check_stub.sv
../rtl/snk_cmd_fetch.sv
../rtl/snk_cmd_perf.sv
../rtl/snk_cmd_regs.sv
../rtl/snk_cmd.sv
cmd_fv.sv
