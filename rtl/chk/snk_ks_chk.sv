// Assertions on the limb loop and its rotation loop, and on the tensor step and
// the relinearization term of a resident or spilled MUL
module snk_ks_chk
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input job_cfg_t                 cfg,
    input ks_state_e                state,
    input logic                     start,
    input logic                     rot_start,
    input logic                     rot_idle,
    input logic      [AxiAddrW-1:0] next_output_step,
    input logic      [         2:0] step,
    input logic      [  CountW-1:0] index,
    input logic                     special,
    input logic                     emit_valid,
    input logic                     emit_ready,
    input emit_t                    emit
);

  uop_t uop;
  logic fire;
  logic tensor;
  logic ring_sources;
  logic no_last_reads;
  logic all_last_reads;

  assign uop = emit.uop;
  assign fire = emit_valid && emit_ready;
  assign tensor = emit_valid && uop.unit == UNIT_LANES &&
      (uop.op == LOP_TENSOR0 || uop.op == LOP_TENSOR1);

  always_comb begin
    ring_sources   = 1'b1;
    no_last_reads  = 1'b1;
    all_last_reads = 1'b1;
    for (int k = 0; k < 4; k++) begin
      ring_sources &= uop.src[k].valid && !uop.src[k].block && uop.src[k].region >= RegRing &&
          uop.src[k].region < RegRing + RegionW'(2 * RingSetMax);
      no_last_reads &= !uop.src[k].last_read;
      all_last_reads &= uop.src[k].last_read;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // Starts, stops, and the rotation loop held inside its limb
  assert property (start |-> state == KsIdle)
  else $error("key switch started while running");

  assert property (rot_start |-> rot_idle)
  else $error("rotation loop started while running");

  assert property (!rot_idle |-> state == KsRot)
  else $error("rotation loop running outside the rotations of a limb");

  assert property (@(posedge clk) disable iff (!rst_n) clear |=> state == KsIdle && rot_idle)
  else $error("key switch still running after the stop's clear");

  // The registered output step is read only once it holds the call's fields
  assert property (state == KsFinish || state == KsWeight |->
                   next_output_step == cfg.out_stride - cfg.out_poly_bytes)
  else $error("output step read before it settled");

  // Load phase of a MUL
  assert property (cfg.mul && state == KsLoadCt && emit_valid && !emit_ready && !clear |=>
                   emit_valid && $stable(
      emit
  ))
  else $error("MUL load-phase micro-op changed or dropped before it was taken");

  assert property (cfg.mul && state == KsLoadCt && emit_valid && uop.unit == UNIT_DMA_RD |->
                   !uop.src[0].valid && uop.dst[0].valid && uop.dst[0].region >= RegRing &&
                   uop.dst[0].region < RegRing + RegionW'(2 * RingSetMax))
  else $error("MUL input load outside the key ring");

  // Operands of the tensor step
  assert property (tensor |-> cfg.mul && state == KsLoadCt && ring_sources &&
                   uop.galois == GaloisW'(1) && uop.prime == PrimeIdxW'(index) &&
                   uop.dst[0].valid && !uop.dst[0].last_read)
  else $error("tensor micro-op outside a MUL's load phase or without its four ring sources");

  assert property (tensor && uop.op == LOP_TENSOR1 |-> uop.dst[0].region == RegD1 &&
                   !uop.dst[1].valid && no_last_reads)
  else $error("LOP_TENSOR1 not into d1, or the last reader of its inputs");

  assert property (tensor && uop.op == LOP_TENSOR0 |-> uop.dst[0].region == RegC0 &&
                   uop.dst[1].valid && uop.dst[1].region == RegC1 && !uop.dst[1].last_read &&
                   all_last_reads)
  else $error("LOP_TENSOR0 not into c0 and c1, or not the last reader of its inputs");

  assert property (tensor && cfg.square |-> uop.src[1] == uop.src[0] && uop.src[3] == uop.src[2])
  else $error("square with inputs of its own for B");

  assert property (tensor && !cfg.square |-> uop.src[0].region != uop.src[1].region &&
                   uop.src[0].region != uop.src[2].region &&
                   uop.src[0].region != uop.src[3].region &&
                   uop.src[1].region != uop.src[2].region &&
                   uop.src[1].region != uop.src[3].region &&
                   uop.src[2].region != uop.src[3].region)
  else $error("tensor inputs sharing a ring entry");

  // The prep of a limb follows its tensor step, so the NTT starts before the next loads
  assert property (fire && tensor && uop.op == LOP_TENSOR0 |=> state == KsPrep && step == '0)
  else $error("tensor step not followed by the prep of its limb");

  // P times d1 into the second accumulator, on Q limbs alone
  assert property (emit_valid && uop.src[0].valid && uop.src[0].region == RegD1 |->
                   cfg.mul && !special && uop.unit == UNIT_LANES && uop.op == LOP_MACC &&
                   emit.sel == ConstPMod && uop.src[2].valid && uop.dst[0] == uop.src[2])
  else $error("d1 read other than by the multiply-accumulate of a Q limb");

  c_mul_square :
  cover property (fire && tensor && cfg.square);

  c_mul_one_digit :
  cover property (fire && tensor && cfg.digits == CountW'(1));

  c_mul_spilled :
  cover property (fire && tensor && cfg.spill);

  c_mul_blocks :
  cover property (fire && uop.src[0].valid && uop.src[0].region == RegD1 && uop.first_row != '0);

  c_mul_d1_last :
  cover property (fire && uop.src[0].valid && uop.src[0].region == RegD1 && uop.src[0].last_read);

endmodule

bind snk_ks snk_ks_chk u_ks_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .cfg             (cfg),
    .state           (state),
    .start           (start),
    .rot_start       (rot_start),
    .rot_idle        (u_rot.state == u_rot.RotIdle),
    .next_output_step(next_output_step),
    .step            (step),
    .index           (index),
    .special         (special),
    .emit_valid      (emit_valid),
    .emit_ready      (emit_ready),
    .emit            (emit)
);
