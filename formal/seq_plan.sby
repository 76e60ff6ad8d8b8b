# Plan walk and overlap scan of one call on the reduced build, wired as the
# expander wires them. A stop leaves both idle in the next cycle with the
# plan's done low. The plan's done comes only for a call started since the
# last stop, once per start, and at most 4,809 cycles after it. A start after
# a done or a stop finds the plan idle and is taken. The scan's done stays low
# from its start to its end, which comes within the call's output count.
# prove: unbounded by k-induction (depth 1). The invariants tie the plan's
# state and loop counters to the harness record, and bound the cycles left
# to done by the worst case of every 7-bit loop counter.
# cover: a resident plan, a streamed plan through the products, no fit, and a
# done for a call started after a stop, the streamed one at step 42.
# Planted fault: dropping the stop input of the plan and the scan fails the
# done-only-when-started check at step 19 in a bounded run, where the
# stopped walk runs on and raises its done.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 45
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SNK_REDUCED snk_pkg.sv snk_seq_expand_pkg.sv snk_seq_plan.sv snk_seq_overlap.sv seq_plan_fv.sv --top seq_plan_fv
prep -top seq_plan_fv

[files]
../rtl/snk_pkg.sv
../rtl/snk_seq_expand_pkg.sv
../rtl/snk_seq_plan.sv
../rtl/snk_seq_overlap.sv
seq_plan_fv.sv
