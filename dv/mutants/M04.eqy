# M04 resets the plan's done to 1. The plan clears it in the first cycle after
# reset, and the expander reads it only in ExPlan, which it cannot reach that
# early. A wrapper holds both copies in reset for their first cycle. The plan's
# done and state and the expander's state are left unmatched, the state also
# under its name in the call control, so the partitions that read them hold
# both copies and are searched from the reset state. Every other register
# starts at zero in both copies, which the reset in the first cycle overrides.
# The units around the plan are the same in both copies and are read as black
# boxes, whose outputs are then free and equal in both. The overlap scan is
# kept, and its stop left unmatched, because the plan's done also stops it,
# and only the scan's own reset hides the first cycle's done from it.
# Proved at the reduced build's parameters.
[gold]
read_slang -DSYNTHESIS -DSNK_REDUCED --keep-hierarchy gold/rtl/snk_pkg.sv gold/rtl/snk_seq_expand_pkg.sv gold/rtl/snk_ks_pkg.sv gold/rtl/if/snk_job_if.sv gold/rtl/if/snk_mem_rd_if.sv gold/rtl/if/snk_seq_if.sv gold/rtl/snk_ram_1rw.sv gold/rtl/snk_seq_plan.sv gold/rtl/snk_seq_overlap.sv gold/rtl/snk_ks_rot.sv gold/rtl/snk_ks_uop.sv gold/rtl/snk_ks.sv gold/rtl/snk_ks_stream_decode.sv gold/rtl/snk_ks_stream_uop.sv gold/rtl/snk_ks_stream_group.sv gold/rtl/snk_ks_stream_loop.sv gold/rtl/snk_ks_stream.sv gold/rtl/snk_rescale.sv gold/rtl/snk_seq_mul.sv gold/rtl/snk_seq_layer.sv gold/rtl/snk_seq_layer_add.sv gold/rtl/snk_seq_expand_check.sv gold/rtl/snk_seq_expand_sizes.sv gold/rtl/snk_seq_expand_setup.sv gold/rtl/snk_seq_expand_call.sv gold/rtl/snk_seq_expand.sv gold/dv/mutants/M04_expand.sv --top m04_expand
blackbox snk_ks$* snk_ks_stream$* snk_rescale$* snk_seq_mul$* snk_seq_layer$* snk_seq_layer_add$* snk_seq_expand_setup$* snk_ram_1rw$*
hierarchy -top m04_expand
prep -top m04_expand -flatten
memory_map
setattr -set init 1'b0 w:started
setattr -set init 4'd0 w:u_expand.state
setattr -set init 4'd0 w:u_expand.u_plan.state
setattr -set init 1'b0 w:u_expand.u_plan.done
setundef -zero -init

[gate]
read_slang -DSYNTHESIS -DSNK_REDUCED --keep-hierarchy gate/rtl/snk_pkg.sv gate/rtl/snk_seq_expand_pkg.sv gate/rtl/snk_ks_pkg.sv gate/rtl/if/snk_job_if.sv gate/rtl/if/snk_mem_rd_if.sv gate/rtl/if/snk_seq_if.sv gate/rtl/snk_ram_1rw.sv gate/rtl/snk_seq_plan.sv gate/rtl/snk_seq_overlap.sv gate/rtl/snk_ks_rot.sv gate/rtl/snk_ks_uop.sv gate/rtl/snk_ks.sv gate/rtl/snk_ks_stream_decode.sv gate/rtl/snk_ks_stream_uop.sv gate/rtl/snk_ks_stream_group.sv gate/rtl/snk_ks_stream_loop.sv gate/rtl/snk_ks_stream.sv gate/rtl/snk_rescale.sv gate/rtl/snk_seq_mul.sv gate/rtl/snk_seq_layer.sv gate/rtl/snk_seq_layer_add.sv gate/rtl/snk_seq_expand_check.sv gate/rtl/snk_seq_expand_sizes.sv gate/rtl/snk_seq_expand_setup.sv gate/rtl/snk_seq_expand_call.sv gate/rtl/snk_seq_expand.sv gold/dv/mutants/M04_expand.sv --top m04_expand
blackbox snk_ks$* snk_ks_stream$* snk_rescale$* snk_seq_mul$* snk_seq_layer$* snk_seq_layer_add$* snk_seq_expand_setup$* snk_ram_1rw$*
hierarchy -top m04_expand
prep -top m04_expand -flatten
memory_map
setattr -set init 1'b0 w:started
setattr -set init 4'd0 w:u_expand.state
setattr -set init 4'd0 w:u_expand.u_plan.state
setattr -set init 1'b1 w:u_expand.u_plan.done
setundef -zero -init

[match m04_expand]
gold-nomatch started
gold-nomatch u_expand.state
gold-nomatch u_expand.u_call.state
gold-nomatch u_expand.u_plan.state
gold-nomatch u_expand.u_plan.done
gold-nomatch u_expand.plan_done
gold-nomatch u_expand.u_overlap.stop

# Induction settles the partitions of plain logic, and PDR the ones that hold
# the two state machines
[strategy sat]
use sat
depth 3
timeout 20

[strategy reach]
use sby
engine abc pdr
xprop off
