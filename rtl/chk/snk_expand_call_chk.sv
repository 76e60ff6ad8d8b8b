// Assertions on the call control: sub-expander starts, stops and the emit stage
module snk_expand_call_chk
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ex_state_e state,
    input logic      clear,

    input logic mul_start,
    input logic mul_idle,
    input logic mul_done,
    input logic loop_start,
    input logic ks_idle,
    input logic rot_idle,
    input logic loop_done,
    input logic stream_start,
    input logic stream_idle,
    input logic stream_done,
    input logic rs_start,
    input logic rs_idle,
    input logic rs_done,
    input logic add_start,
    input logic add_idle,
    input logic add_done,

    input logic const_we,
    input logic in_fire,
    input logic emit_empty,
    input logic uop_valid
);

  logic loop_idle;
  logic all_idle;
  logic any_done;

  assign loop_idle = ks_idle && rot_idle;
  assign all_idle  = mul_idle && loop_idle && stream_idle && rs_idle && add_idle;
  assign any_done  = mul_done || loop_done || stream_done || rs_done || add_done;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Every start meets an idle machine. The pre-pass and both key switches
  // check their own starts in their checkers.
  assert property (rs_start |-> rs_idle)
  else $error("rescale started while running");

  assert property (add_start |-> add_idle)
  else $error("layer add started while running");

  assert property (mul_start || loop_start || stream_start || rs_start || add_start |-> !clear)
  else $error("sub-expander started during a stop");

  // A sub-expander runs, and reports done, only in its own state of the
  // expander, or in the stop cycle that clears it
  assert property (!mul_idle || mul_done |-> state == ExMul || state == ExStop)
  else $error("pre-pass running outside its call state");

  assert property (!loop_idle || !stream_idle || loop_done || stream_done |->
                   state == ExKs || state == ExStop)
  else $error("key switch running outside its call state");

  assert property (!rs_idle || rs_done |-> state == ExRescale || state == ExStop)
  else $error("rescale running outside its call state");

  assert property (!add_idle || add_done |-> state == ExAdd || state == ExStop)
  else $error("layer add running outside its call state");

  // Nothing is left behind for the next call or the next job
  assert property (clear |=> all_idle && !any_done && emit_empty && !uop_valid)
  else $error("sub-expander or emit stage still busy after the stop's clear");

  assert property (state == ExDone || state == ExIdle || state == ExCall |->
                   all_idle && !any_done && emit_empty && !uop_valid)
  else $error("sub-expander or emit stage busy at the end of a job or call");

  // The setup fills the constant table only while no lookup is issued
  assert property (!(const_we && in_fire))
  else $error("level constant written in the cycle of a lookup");

  c_clear_key_switch :
  cover property (clear && (!loop_idle || !stream_idle));

  c_clear_rescale :
  cover property (clear && !rs_idle);

endmodule

bind snk_seq_expand_call snk_expand_call_chk u_expand_call_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (state),
    .clear       (clear),
    .mul_start   (mul_start),
    .mul_idle    (u_mul.state == u_mul.MlIdle),
    .mul_done    (mul_done),
    .loop_start  (loop_start),
    .ks_idle     (u_ks.state == snk_seq_expand_pkg::KsIdle),
    .rot_idle    (u_ks.u_rot.state == u_ks.u_rot.RotIdle),
    .loop_done   (loop_done),
    .stream_start(stream_start),
    .stream_idle (u_ks_stream.state == snk_seq_expand_pkg::StIdle),
    .stream_done (stream_done),
    .rs_start    (rs_start),
    .rs_idle     (u_rescale.state == u_rescale.RsIdle),
    .rs_done     (rs_done),
    .add_start   (add_start),
    .add_idle    (!u_add.busy),
    .add_done    (add_done),
    .const_we    (const_we),
    .in_fire     (in_fire),
    .emit_empty  (emit_empty),
    .uop_valid   (uop_valid)
);
