# Power controller: no gated domain with work or a busy unit, no sleeping bank
# that is live, wanted or queued, acceptance only when idle, and only the
# Q-channel states and moves of the AMBA Low Power Interface (Q_CONTINUE
# included), and an answer in Q_REQUEST, Q_EXIT and Q_CONTINUE within 3
# cycles. Across a reset, both outputs are low from its first cycle to the
# first cycle after it, qaccept_n rises only if QREQn was high at the pin
# three cycles earlier, and qdeny rises only from run.
# Unbounded (PDR) at 2 banks; the four domains are the real ones.
# Checked against planted faults: QRun accepting without the engine_active
# term fails the idle check, a synchronizer that resets high fails the exit
# check, and outputs not gated with rst_n fail the reset check.
[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang snk_pkg.sv snk_sync.sv snk_pwr_if.sv snk_pwr.sv pwr_fv.sv --top pwr_fv
prep -top pwr_fv

[files]
../rtl/snk_pkg.sv
../rtl/snk_sync.sv
../rtl/if/snk_pwr_if.sv
../rtl/snk_pwr.sv
pwr_fv.sv
