// Tensor pre-pass of a streamed MUL. For each Q limb we load a0 and a1 into the
// two accumulator slots and b0 and b1 into the two store staging slots, form
// d1 in the d1 slot and then d0 and d2 in place, and store the three limbs to
// the tensor object in the workspace, where the streamed key switch reads them
// as its input. A square loads only A and names its slots again for B.
module snk_seq_mul
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Each sub-expander uses only part of the job shape
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [SpadRowW-1:0] base_row[NumPools],

    input  logic start,
    output logic done,

    output logic  emit_valid,
    input  logic  emit_ready,
    output emit_t emit
);

  typedef enum logic [0:0] {
    MlIdle,
    MlLimb
  } ml_state_e;

  // Steps of one limb
  typedef enum logic [3:0] {
    MlLoadA0,
    MlLoadA1,
    MlLoadB0,
    MlLoadB1,
    MlTensor1,
    MlTensor0,
    MlStoreD0,
    MlStoreD2,
    MlStoreD1
  } ml_step_e;

  ml_state_e                state;
  ml_step_e                 step;
  logic      [  CountW-1:0] limb;
  logic      [AxiAddrW-1:0] limb_offset;

  logic                     fire;
  logic                     last_limb;
  logic      [   LogNW-1:0] log_rows;
  operand_t                 a0_operand;
  operand_t                 a1_operand;
  operand_t                 b0_operand;
  operand_t                 b1_operand;
  operand_t                 d1_operand;
  operand_t                 object_operand;
  logic      [AxiAddrW-1:0] a_base;
  logic      [AxiAddrW-1:0] b_base;
  logic      [AxiAddrW-1:0] a1_addr;
  logic      [AxiAddrW-1:0] b1_addr;
  logic      [AxiAddrW-1:0] d2_addr;
  logic      [AxiAddrW-1:0] d1_addr;

  function automatic logic [SpadRowW-1:0] slot_row(input logic [SpadRowW-1:0] base,
                                                   input logic [LogNW-1:0] log_slot_rows,
                                                   input logic [SlotW-1:0] slot);
    return base + (SpadRowW'(slot) << log_slot_rows);
  endfunction

  assign fire = emit_valid && emit_ready;
  assign last_limb = (limb == cfg.num_q - 1'b1);
  assign log_rows = cfg.log_slot_rows;
  assign a_base = cfg.ct_in_addr + AxiAddrW'(HeaderBytes);
  assign b_base = cfg.ct_b_addr + AxiAddrW'(HeaderBytes);

  // Addresses of the later polynomials, a cycle behind the call fields. The
  // workspace address settles by start and the rest long before, while the
  // first step that reads one (the load of a1) comes two cycles after start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a1_addr <= '0;
      b1_addr <= '0;
      d2_addr <= '0;
      d1_addr <= '0;
    end else begin
      a1_addr <= a_base + cfg.a_poly_bytes;
      b1_addr <= b_base + cfg.b_poly_bytes;
      d2_addr <= cfg.ws_mul_addr + cfg.out_poly_bytes;
      d1_addr <= cfg.ws_mul_addr + (cfg.out_poly_bytes << 1);
    end
  end

  // Slots of the streamed placement: accumulators as the key switch lays them out
  assign a0_operand = operand(RegAccQ, base_row[PoolAccQ], 1'b0);
  assign a1_operand = operand(
      RegAccQ + 1'b1, slot_row(base_row[PoolAccQ], log_rows, SlotW'(cfg.group_size)), 1'b0
  );
  assign b0_operand = operand(RegStore, base_row[PoolStore], 1'b0);
  assign b1_operand = operand(
      RegStore + 1'b1, slot_row(base_row[PoolStore], log_rows, SlotW'(1)), 1'b0
  );
  assign d1_operand = operand(RegD1, base_row[PoolD1], 1'b0);
  assign object_operand = operand(RegWsMul, base_row[PoolC0], 1'b0);

  // Micro-op of the current step
  always_comb begin
    emit = '0;
    emit.sel = ConstNone;
    emit.idx = PrimeIdxW'(limb);
    emit.uop.prime = PrimeIdxW'(limb);
    emit.uop.log_n = cfg.log_n;
    emit.uop.num_rows = (LimbRowW + 1)'(1) << log_rows;
    emit.uop.galois = GaloisW'(1);
    emit_valid = (state == MlLimb);
    case (step)
      MlLoadA0, MlLoadA1, MlLoadB0, MlLoadB1: begin
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.mem_offset = limb_offset;
        case (step)
          MlLoadA0: begin
            emit.uop.dst[0]   = a0_operand;
            emit.uop.mem_addr = a_base;
          end
          MlLoadA1: begin
            emit.uop.dst[0]   = a1_operand;
            emit.uop.mem_addr = a1_addr;
          end
          MlLoadB0: begin
            emit.uop.dst[0]   = b0_operand;
            emit.uop.mem_addr = b_base;
          end
          default: begin
            emit.uop.dst[0]   = b1_operand;
            emit.uop.mem_addr = b1_addr;
          end
        endcase
      end

      // d1 first, so that d0 and d2 may then overwrite a0 and a1
      MlTensor1, MlTensor0: begin
        emit.uop.unit   = UNIT_LANES;
        emit.uop.src[0] = a0_operand;
        emit.uop.src[1] = cfg.square ? a0_operand : b0_operand;
        emit.uop.src[2] = a1_operand;
        emit.uop.src[3] = cfg.square ? a1_operand : b1_operand;
        if (step == MlTensor1) begin
          emit.uop.op = LOP_TENSOR1;
          emit.uop.dst[0] = d1_operand;
        end else begin
          emit.uop.op = LOP_TENSOR0;
          emit.uop.src[1].last_read = !cfg.square;
          emit.uop.src[3].last_read = !cfg.square;
          emit.uop.dst[0] = a0_operand;
          emit.uop.dst[1] = a1_operand;
        end
      end

      default: begin
        emit.uop.unit = UNIT_DMA_WR;
        emit.uop.op = DmaOpStore;
        emit.uop.dst[0] = object_operand;
        emit.mem_offset = limb_offset;
        case (step)
          MlStoreD0: begin
            emit.uop.src[0]   = a0_operand;
            emit.uop.mem_addr = cfg.ws_mul_addr;
          end
          MlStoreD2: begin
            emit.uop.src[0]   = a1_operand;
            emit.uop.mem_addr = d2_addr;
          end
          default: begin
            emit.uop.src[0]   = d1_operand;
            emit.uop.mem_addr = d1_addr;
          end
        endcase
        emit.uop.src[0].last_read = 1'b1;
      end
    endcase
  end

  // Loop over the Q limbs and the steps of each
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= MlIdle;
      step <= MlLoadA0;
      limb <= '0;
      limb_offset <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        MlIdle: begin
          if (start) begin
            step <= MlLoadA0;
            limb <= '0;
            limb_offset <= '0;
            state <= MlLimb;
          end
        end

        MlLimb: begin
          if (fire) begin
            case (step)
              MlLoadA0:  step <= MlLoadA1;
              MlLoadA1:  step <= cfg.square ? MlTensor1 : MlLoadB0;
              MlLoadB0:  step <= MlLoadB1;
              MlLoadB1:  step <= MlTensor1;
              MlTensor1: step <= MlTensor0;
              MlTensor0: step <= MlStoreD0;
              MlStoreD0: step <= MlStoreD2;
              MlStoreD2: step <= MlStoreD1;
              default: begin
                step <= MlLoadA0;
                limb <= limb + 1'b1;
                limb_offset <= limb_offset + cfg.limb_bytes;
                if (last_limb) begin
                  state <= MlIdle;
                  done  <= 1'b1;
                end
              end
            endcase
          end
        end
      endcase
    end
  end

endmodule
