// Assertions on the tensor pre-pass of a streamed MUL
module snk_seq_mul_chk
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input job_cfg_t cfg,

    input logic start,
    input logic done,
    input logic idle,

    input logic  emit_valid,
    input logic  emit_ready,
    input emit_t emit,

    // Registered addresses and the bases they are formed from
    input logic [AxiAddrW-1:0] a_base,
    input logic [AxiAddrW-1:0] b_base,
    input logic [AxiAddrW-1:0] a1_addr,
    input logic [AxiAddrW-1:0] b1_addr,
    input logic [AxiAddrW-1:0] d1_addr,
    input logic [AxiAddrW-1:0] d2_addr
);

  uop_t uop;

  assign uop = emit.uop;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // Stream handshake. The disable takes the current value of clear, which has
  // fallen again by the cycle after a flush, so the antecedent samples it too.
  assert property (emit_valid && !emit_ready && !clear |=> clear || (emit_valid && $stable(emit)))
  else $error("pre-pass micro-op changed or dropped before it was taken");

  assert property (start |-> idle)
  else $error("pre-pass started while running");

  assert property (done |-> idle)
  else $error("pre-pass done while running");

  assert property (done |=> !done)
  else $error("pre-pass done longer than one cycle");

  assert property (idle |-> !emit_valid)
  else $error("pre-pass micro-op offered while idle");

  assert property (@(posedge clk) disable iff (!rst_n) clear |=> idle)
  else $error("pre-pass still running after the stop's clear");

  // The registered addresses hold the call's fields whenever a step may read them
  assert property (!idle |-> a1_addr == a_base + cfg.a_poly_bytes &&
                   b1_addr == b_base + cfg.b_poly_bytes &&
                   d2_addr == cfg.ws_mul_addr + cfg.out_poly_bytes &&
                   d1_addr == cfg.ws_mul_addr + (cfg.out_poly_bytes << 1))
  else $error("pre-pass address read before it settled");

  // Operand shapes of the tensor step
  assert property (emit_valid && uop.unit == UNIT_LANES |-> (uop.op == LOP_TENSOR0 ||
                   uop.op == LOP_TENSOR1) && uop.galois == GaloisW'(1) && uop.src[0].valid &&
                   uop.src[1].valid && uop.src[2].valid && uop.src[3].valid && uop.dst[0].valid)
  else $error("tensor micro-op without its four sources or at a Galois element other than 1");

  assert property (emit_valid && uop.unit == UNIT_LANES && uop.op == LOP_TENSOR0 |->
                   uop.dst[0] == uop.src[0] && uop.dst[1].valid &&
                   uop.dst[1].row == uop.src[2].row && uop.dst[1].region == uop.src[2].region)
  else $error("LOP_TENSOR0 not in place over a0 and a1");

  // b0 and b1 die at LOP_TENSOR0, while a square's a0 and a1 live on as d0 and d2
  assert property (emit_valid && uop.unit == UNIT_LANES && uop.op == LOP_TENSOR0 |->
                   uop.src[1].last_read == (uop.src[1].region != uop.src[0].region) &&
                   uop.src[3].last_read == (uop.src[3].region != uop.src[2].region))
  else $error("LOP_TENSOR0 without the last read of b0 and b1, or with one of a square's a0 and a1");

  assert property (emit_valid && uop.unit == UNIT_DMA_WR |-> uop.dst[0].valid &&
                   uop.dst[0].region == RegWsMul && uop.src[0].last_read)
  else $error("pre-pass store without the tensor object's region or its last read");

  assert property (emit_valid && uop.unit == UNIT_DMA_RD |-> !uop.src[0].valid && uop.dst[0].valid)
  else $error("pre-pass load without its slot");

  c_mode_square :
  cover property (emit_valid && emit_ready && uop.op == LOP_TENSOR0 && uop.src[1] == uop.src[0]);

endmodule

bind snk_seq_mul snk_seq_mul_chk u_seq_mul_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .cfg       (cfg),
    .start     (start),
    .done      (done),
    .idle      (state == MlIdle),
    .a_base    (a_base),
    .b_base    (b_base),
    .a1_addr   (a1_addr),
    .b1_addr   (b1_addr),
    .d1_addr   (d1_addr),
    .d2_addr   (d2_addr),
    .emit_valid(emit_valid),
    .emit_ready(emit_ready),
    .emit      (emit)
);
