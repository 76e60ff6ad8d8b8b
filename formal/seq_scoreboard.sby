# Region ordering of the sequencer scoreboard: no micro-op issues while an
# older writer of a region it reads, or an older reader or writer of a region
# it writes, has not retired (RAW, WAR, WAW), with flushes and clears.
# Unbounded by k-induction (depth 1) at 4 regions, 2 units, 2 sources and 1
# destination, pending queues of 2 and 1 micro-op in flight per unit, so the
# 3-bit access counts wrap. The watched region is free, so every region is
# covered. The invariants tie the scoreboard's queues and counts to the
# harness lists.
# Planted fault: dropping the destinations' wait for older readers fails the
# WAR check at step 4.
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SEQ_FV_INVARIANTS -G NumRegions=4 -G RegionW=2 -G NumDst=1 -G InflightDepth=1 snk_pkg.sv snk_seq_scoreboard.sv seq_scoreboard_fv.sv --top seq_scoreboard_fv
prep -top seq_scoreboard_fv

[files]
../rtl/snk_pkg.sv
../rtl/snk_seq_scoreboard.sv
seq_scoreboard_fv.sv
