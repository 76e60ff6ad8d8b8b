# Scratchpad port queues and arbiter, wired as in snk_spad with no banks, at 4
# ports (2 read, 2 write), 2 banks of 4 rows and 8-bit row data.
# order: no request accepted without a free slot, the head is the oldest
# request not yet popped with its own targets, addresses and data, a pop only
# of a valid head whose banks are ready, one grant per half-bank, a write
# granted before a later request on another port that shares a half-bank
# with it, waits only for writes queued on other ports and never in a cycle,
# an eligible head granted within 4 cycles, and a popped port ready in the next
# cycle. Unbounded (PDR).
# ready: a full port is not ready for at most 10 cycles in a row while every
# bank is ready, at 1-bit data and 2 rows a bank. Bounded to 28 cycles, because
# PDR gave no answer in 8 minutes. A bound of 10 fails at step 18.
# order3: the order task at 3 ports (1 read, 2 write), where the arbiter's
# rotation cannot wrap at a power of two. Unbounded (PDR). An arbiter whose
# first port wraps at 4 fails head progress at step 10.
# Planted faults: moving the tail pointer on a pop fails the head data at step
# 5, readiness that ignores this cycle's push fails the free slot at step 4, a
# wait of one write too few fails the write order at step 8, and a first port
# that does not rotate fails head progress at step 7 and the ready bound at
# step 15.
[tasks]
order
ready
order3

[options]
order: mode prove
order3: mode prove
ready: mode bmc
ready: depth 28
timeout 600

[engines]
order: abc pdr
order3: abc pdr
ready: abc bmc3

[script]
order: read_slang snk_pkg.sv snk_spad_port.sv snk_spad_arb.sv spad_port_fv.sv --top spad_port_fv
ready: read_slang -G ORDER=0 -G HEAD_PROGRESS=0 -G READY_BOUND=11 -G DATA_W=1 -G BANK_ROWS=2 snk_pkg.sv snk_spad_port.sv snk_spad_arb.sv spad_port_fv.sv --top spad_port_fv
order3: read_slang -G PORTS=3 -G PORT_WRITE=6 snk_pkg.sv snk_spad_port.sv snk_spad_arb.sv spad_port_fv.sv --top spad_port_fv
prep -top spad_port_fv

[files]
../rtl/snk_pkg.sv
../rtl/snk_spad_port.sv
../rtl/snk_spad_arb.sv
spad_port_fv.sv
