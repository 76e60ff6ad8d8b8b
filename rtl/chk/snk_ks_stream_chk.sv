// Assertions on the streamed key switch: start, stop and the look-ahead sums
module snk_ks_stream_chk
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input job_cfg_t            cfg,
    input stream_state_e       state,
    input logic          [2:0] step,
    input logic                start,
    input logic                last_position,
    input logic                last_group,
    input logic                block_end,

    // Registered sums and the values they are formed from
    input logic [AxiAddrW-1:0] rotation_offset,
    input logic [AxiAddrW-1:0] rotation_offset_next,
    input logic [AxiAddrW-1:0] rotation_weight_addr,
    input logic [AxiAddrW-1:0] group_weight_base,
    input logic [AxiAddrW-1:0] key_limb_offset,
    input logic [AxiAddrW-1:0] weight_limb_offset,
    input logic [AxiAddrW-1:0] input_limb_offset,
    input logic [AxiAddrW-1:0] key_limb_next,
    input logic [AxiAddrW-1:0] weight_limb_next,
    input logic [AxiAddrW-1:0] input_limb_next,
    input logic [AxiAddrW-1:0] group_weight_step,
    input logic [AxiAddrW-1:0] group_rot_step,
    input logic [AxiAddrW-1:0] input_base,
    input logic [AxiAddrW-1:0] input_c1_addr,
    input logic [AxiAddrW-1:0] input_d1_addr,
    input logic [AxiAddrW-1:0] out_offset,
    input logic [AxiAddrW-1:0] out_offset_now,

    // Weight addresses after ModDown and their terms
    input logic                  poly,
    input logic [    CountW-1:0] acc,
    input logic [    CountW-1:0] group_count,
    input logic [     LogNW+3:0] num_blocks,
    input logic [  AxiAddrW-1:0] group_rot_offset,
    input logic [  AxiAddrW-1:0] weight_addr,
    input logic [  AxiAddrW-1:0] output_weight_base,
    input logic [  AxiAddrW-1:0] group_weight_addr,
    input logic [  AxiAddrW-1:0] output_weight_next,
    input logic [  AxiAddrW-1:0] output_weight_addr_next,
    input logic [  AxiAddrW-1:0] weight_rotation_next
);

  logic group_step_read;
  logic out_offset_read;

  assign group_step_read = (state == StGroupFind && cfg.after) || (state == StNext && last_position);
  assign out_offset_read = !cfg.rescale &&
      ((state == StFinish && step == 3'd2 && !cfg.after) ||
       (state == StWeight && step >= 3'd5 && last_group));

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  assert property (start |-> state == StIdle)
  else $error("streamed key switch started while running");

  assert property (@(posedge clk) disable iff (!rst_n) clear |=> state == StIdle)
  else $error("streamed key switch still running after the stop's clear");

  // Each sum is read only once it holds the values of the cycle before, so
  // nothing of an earlier call or a stopped one reaches a micro-op
  assert property (state == StRotSetup |-> rotation_weight_addr ==
                   group_weight_base + rotation_offset + AxiAddrW'(HeaderBytes) + weight_limb_offset)
  else $error("rotation weight address read before it settled");

  assert property (state == StRotSetup || block_end || (state == StWeight && step == 3'd4) |->
                   rotation_offset_next == rotation_offset + cfg.weight_rot_stride)
  else $error("next rotation offset read before it settled");

  assert property (state == StNext |-> key_limb_next == key_limb_offset + cfg.limb_bytes &&
                   weight_limb_next == weight_limb_offset + cfg.limb_bytes &&
                   input_limb_next == input_limb_offset + cfg.limb_bytes)
  else $error("next limb offsets read before they settled");

  assert property (group_step_read |-> group_weight_step == addr_times(
      cfg.weight_out_stride, cfg.group_size
  ) && group_rot_step == addr_times(
      cfg.weight_rot_stride, cfg.group_size
  ))
  else $error("group steps read before they settled");

  assert property (state == StInputs |-> input_c1_addr == input_base + cfg.out_poly_bytes &&
                   input_d1_addr == input_base + (cfg.out_poly_bytes << 1))
  else $error("input polynomial addresses read before they settled");

  assert property (out_offset_read |-> out_offset == out_offset_now)
  else $error("output offset read before it settled");

  assert property (state == StFinish && poly && acc == group_count - 1'b1 &&
                   (step == 3'd2 || (step == 3'd1 && cfg.after)) |->
                   group_weight_addr == cfg.weight_addr + group_rot_offset +
                   AxiAddrW'(HeaderBytes) + input_limb_offset)
  else $error("first weight address of a group read before it settled");

  assert property (state == StWeight && step == 3'd4 |-> weight_rotation_next ==
                   weight_addr + cfg.weight_rot_stride -
                   AxiAddrW'(BlockBytes) * (AxiAddrW'(num_blocks) - 1'b1))
  else $error("next rotation's weight address read before it settled");

  assert property (state == StWeight && step >= 3'd6 |->
                   output_weight_next == output_weight_base + cfg.weight_out_stride &&
                   output_weight_addr_next == output_weight_base + cfg.weight_out_stride +
                   AxiAddrW'(HeaderBytes) + input_limb_offset)
  else $error("next output's weight address read before it settled");

endmodule

bind snk_ks_stream snk_ks_stream_chk u_ks_stream_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .clear               (clear),
    .cfg                 (cfg),
    .state               (state),
    .step                (step),
    .start               (start),
    .last_position       (flags.last_position),
    .last_group          (flags.last_group),
    .block_end           (u_loop.block_end),
    .rotation_offset     (u_loop.rotation_offset),
    .rotation_offset_next(u_loop.rotation_offset_next),
    .rotation_weight_addr(u_loop.rotation_weight_addr),
    .group_weight_base   (group_weight_base),
    .key_limb_offset     (key_limb_offset),
    .weight_limb_offset  (weight_limb_offset),
    .input_limb_offset   (input_limb_offset),
    .key_limb_next       (u_group.key_limb_next),
    .weight_limb_next    (u_group.weight_limb_next),
    .input_limb_next     (u_group.input_limb_next),
    .group_weight_step   (u_group.group_weight_step),
    .group_rot_step      (u_group.group_rot_step),
    .input_base          (decode.input_base),
    .input_c1_addr       (input_c1_addr),
    .input_d1_addr       (input_d1_addr),
    .out_offset          (out_offset),
    .out_offset_now      (decode.out_offset),
    .poly                (u_loop.poly),
    .acc                 (u_loop.acc),
    .group_count         (u_loop.group_count),
    .num_blocks          (u_loop.num_blocks),
    .group_rot_offset    (group_rot_offset),
    .weight_addr         (u_loop.weight_addr),
    .output_weight_base  (u_loop.output_weight_base),
    .group_weight_addr   (u_loop.group_weight_addr),
    .output_weight_next  (u_loop.output_weight_next),
    .output_weight_addr_next(u_loop.output_weight_addr_next),
    .weight_rotation_next(u_loop.weight_rotation_next)
);
