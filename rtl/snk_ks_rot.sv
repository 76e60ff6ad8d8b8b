// Rotation loop of the key switch for one limb of the extended basis. For each
// rotation and block we stream the 2*D key blocks and the weight blocks into
// one set of the key ring, form the two inner products through the
// automorphism, and add them into the accumulators of every output. A rotation
// by 0 takes no key and scales c0 and c1 by P mod q_j instead. The one term of a
// MUL is keyed with Galois element 1 and adds P mod q_j times d0 and d1.
module snk_ks_rot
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

    // One limb
    input  logic                 start,
    input  logic [PrimeIdxW-1:0] prime,
    input  logic [   CountW-1:0] limb,
    input  logic                 special,
    input  logic [   CountW-1:0] own_digit,
    input  logic                 buffer,
    input  logic                 last_limb,
    input  logic [ AxiAddrW-1:0] key_limb_offset,
    input  logic [ AxiAddrW-1:0] weight_limb_offset,
    output logic                 done,

    // Key directory, read one cycle ahead of its use
    output logic                     dir_read,
    output logic       [DirIdxW-1:0] dir_index,
    input  dir_entry_t               dir_entry,


    output logic  emit_valid,
    input  logic  emit_ready,
    output emit_t emit
);

  typedef enum logic [3:0] {
    RotIdle,
    RotFetch,
    RotSetup,
    RotLoadKey,
    RotLoadWeight,
    RotChain,
    RotC0,
    RotAcc,
    RotZero,
    RotD1
  } rot_state_e;

  rot_state_e                state;
  logic       [  CountW-1:0] rotation;
  logic       [   LogNW+3:0] block;
  logic       [  CountW-1:0] digit;
  logic                      poly;
  logic       [  CountW-1:0] output_index;
  logic                      step;
  logic                      set;
  logic       [AxiAddrW-1:0] key_addr;
  logic       [AxiAddrW-1:0] weight_addr;
  logic       [AxiAddrW-1:0] weight_rot_addr;

  logic                      keyed;
  logic                      last_block;
  logic                      last_rotation;
  logic                      first_rotation;
  logic       [   LogNW+3:0] num_blocks;
  logic       [LimbRowW-1:0] first_row;
  logic       [  LimbRowW:0] num_rows;
  logic       [AxiAddrW-1:0] block_offset;
  logic       [ GaloisW-1:0] galois;
  logic                      fire;
  logic                      block_end;
  logic                      fetched;
  dir_entry_t                entry_held;
  dir_entry_t                entry;

  // Loop predicates; the relinearization key of a MUL has Galois element 1
  assign keyed = (galois != GaloisW'(1)) || cfg.mul;
  assign dir_read = (state == RotFetch);
  assign dir_index = DirIdxW'(rotation);
  assign num_blocks = (LogNW + 4)'(1) << cfg.log_blocks;
  assign last_block = (block == num_blocks - 1'b1);
  assign last_rotation = (rotation == cfg.rotations - 1'b1);
  assign first_rotation = cfg.after || (rotation == (special ? cfg.first_keyed : '0));
  assign first_row = LimbRowW'(block) << cfg.log_block_rows;
  assign num_rows = (LimbRowW + 1)'(1) << cfg.log_block_rows;
  assign block_offset = AxiAddrW'(block) * AxiAddrW'(BlockBytes);
  assign fire = emit_valid && emit_ready;

  // The directory word is valid only in the cycle after its read, so the
  // blocks after the first take the copy held from that cycle
  assign entry = fetched ? dir_entry : entry_held;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetched <= 1'b0;
      entry_held <= '0;
    end else begin
      fetched <= (state == RotFetch);
      if (state == RotSetup) begin
        entry_held <= entry;
      end
    end
  end

  // Operand rows
  function automatic logic [SpadRowW-1:0] slot_row(input logic [SpadRowW-1:0] base,
                                                   input logic [LogNW-1:0] log_rows,
                                                   input logic [SlotW-1:0] slot);
    return base + (SpadRowW'(slot) << log_rows);
  endfunction

  logic     [  SlotW-1:0] ring_slot_key;
  logic     [  SlotW-1:0] ring_slot_weight;
  logic     [  SlotW-1:0] temp_slot;
  logic     [  SlotW-1:0] acc_q_slot;
  logic                   acc_buffer;
  logic     [  SlotW-1:0] acc_p_slot;
  logic     [RegionW-1:0] ring_region_key;
  logic     [RegionW-1:0] ring_region_weight;
  operand_t               digit_operand;
  operand_t               temp_operand;
  operand_t               acc_operand;
  operand_t               c_operand;
  operand_t               chain_operand;
  logic                   weight_loop;
  logic                   direct;
  logic                   chain_add;
  logic                   last_out;
  logic                   mul_q;

  // With weights after ModDown every rotation is an output of its own, and
  // unit weights sum every rotation straight into the one output
  assign weight_loop = !cfg.after && !cfg.unit_weight;
  assign direct = cfg.after || cfg.unit_weight;
  assign last_out = cfg.after || (output_index == cfg.outputs - 1'b1);
  assign chain_operand = direct ? acc_operand : temp_operand;
  assign chain_add = (digit != '0) || (cfg.unit_weight && !first_rotation);
  assign mul_q = cfg.mul && !special;


  assign ring_slot_key = SlotW'(set) * SlotW'(cfg.ring_set_slots) + SlotW'({digit, poly});
  assign ring_slot_weight = SlotW'(set) * SlotW'(cfg.ring_set_slots) +
      (SlotW'(cfg.digits) << 1) + SlotW'(output_index);
  assign ring_region_key = RegRing + RegionW'(set) * RegionW'(RingSetMax) + RegionW'({digit, poly});
  assign ring_region_weight = RegRing + RegionW'(set) * RegionW'(RingSetMax) +
      (RegionW'(cfg.digits) << 1) + RegionW'(output_index);
  assign temp_slot = SlotW'({set, poly});
  assign acc_buffer = buffer && !cfg.spill;
  assign acc_q_slot = SlotW'({acc_buffer, poly}) * SlotW'(cfg.inner_outputs) +
      SlotW'(output_index);
  assign acc_p_slot = cfg.spill ? SlotW'(output_index) * 2 + SlotW'(poly) :
      (SlotW'(output_index) * 2 + SlotW'(poly)) * SlotW'(cfg.num_special) + SlotW'(limb);

  // The digit that owns a Q limb is c1 itself
  always_comb begin
    if (!special && digit == own_digit) begin
      digit_operand = operand(
        RegC1,
        slot_row(
          base_row[PoolC1], cfg.log_slot_rows, SlotW'(limb)
        ),
        last_limb && last_rotation && last_block && poly
      );
    end else begin
      digit_operand = operand(
        RegDigit + RegionW'({buffer, 2'(digit)}),
        slot_row(
          base_row[PoolDigit],
          cfg.log_slot_rows,
          SlotW'(buffer) * SlotW'(cfg.digits) + SlotW'(digit)
        ),
        rotation == cfg.last_keyed && last_block && poly
      );
    end
    temp_operand = operand(
      RegTemp + RegionW'({set, poly}),
      slot_row(
        base_row[PoolTemp], cfg.log_slot_rows, temp_slot
      ),
      1'b0
    );
    if (special) begin
      acc_operand =
          operand(RegAccP, slot_row(base_row[PoolAccP], cfg.log_slot_rows, acc_p_slot), 1'b0);
    end else begin
      acc_operand = operand(
        RegAccQ + RegionW'({acc_buffer, poly}),
        slot_row(
          base_row[PoolAccQ], cfg.log_slot_rows, acc_q_slot
        ),
        1'b0
      );
    end
    c_operand = operand(
      poly ? RegC1 : RegC0,
      slot_row(
        base_row[poly?PoolC1 : PoolC0], cfg.log_slot_rows, SlotW'(limb)
      ),
      last_limb && last_rotation && last_block && last_out
    );
  end

  // Micro-op of the current step
  always_comb begin
    emit = '0;
    emit.sel = ConstNone;
    emit.idx = prime;
    emit.uop.unit = UNIT_LANES;
    emit.uop.prime = prime;
    emit.uop.log_n = cfg.log_n;
    emit.uop.first_row = first_row;
    emit.uop.num_rows = num_rows;
    emit.uop.galois = GaloisW'(1);
    emit_valid = 1'b0;
    case (state)
      RotLoadKey: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.uop.dst[0] = operand(
            ring_region_key, slot_row(base_row[PoolRing], cfg.log_slot_rows, ring_slot_key), 1'b0);
        emit.uop.mem_addr = key_addr;
      end
      RotLoadWeight: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.uop.dst[0] = operand(
          ring_region_weight,
          slot_row(
            base_row[PoolRing], cfg.log_slot_rows, ring_slot_weight
          ),
          1'b0
        );
        emit.uop.mem_addr = weight_addr;
      end
      RotChain: begin
        emit_valid = 1'b1;
        emit.uop.op = chain_add ? LOP_MAC : LOP_MUL;
        emit.uop.galois = galois;
        emit.uop.src[0] = digit_operand;
        emit.uop.src[1] = operand(
            ring_region_key, slot_row(base_row[PoolRing], cfg.log_slot_rows, ring_slot_key), 1'b1);
        if (chain_add) begin
          emit.uop.src[2] = chain_operand;
        end
        emit.uop.dst[0] = chain_operand;
      end
      RotC0: begin
        emit_valid = 1'b1;
        emit.uop.op = LOP_MACC;
        emit.uop.galois = galois;
        emit.uop.src[0] = operand(
          RegC0,
          slot_row(
            base_row[PoolC0], cfg.log_slot_rows, SlotW'(limb)
          ),
          last_limb && last_rotation && last_block
        );
        emit.uop.src[2] = chain_operand;
        emit.uop.dst[0] = chain_operand;
        emit.sel = ConstPMod;
      end
      // [P]*d1 into the second accumulator of a MUL
      RotD1: begin
        emit_valid = 1'b1;
        emit.uop.op = LOP_MACC;
        emit.uop.galois = galois;
        emit.uop.src[0] = operand(
          RegD1,
          slot_row(
            base_row[PoolD1], cfg.log_slot_rows, SlotW'(limb)
          ),
          last_limb && last_rotation && last_block
        );
        emit.uop.src[2] = chain_operand;
        emit.uop.dst[0] = chain_operand;
        emit.sel = ConstPMod;
      end
      RotAcc: begin
        emit_valid = 1'b1;
        emit.uop.src[0] = temp_operand;
        emit.uop.src[0].last_read = (output_index == cfg.outputs - 1'b1);
        emit.uop.dst[0] = acc_operand;
        emit.uop.op = first_rotation ? LOP_MUL : LOP_MAC;
        emit.uop.src[1] = operand(
          ring_region_weight,
          slot_row(
            base_row[PoolRing], cfg.log_slot_rows, ring_slot_weight
          ),
          poly
        );
        if (!first_rotation) begin
          emit.uop.src[2] = acc_operand;
        end
      end
      RotZero: begin
        emit_valid = 1'b1;
        if (weight_loop && !step) begin
          emit.uop.op = LOP_MUL;
          emit.uop.src[0] = c_operand;
          emit.uop.src[1] = operand(
            ring_region_weight,
            slot_row(
              base_row[PoolRing], cfg.log_slot_rows, ring_slot_weight
            ),
            poly
          );
          emit.uop.dst[0] = temp_operand;
        end else begin
          emit.uop.op = first_rotation ? LOP_MULC : LOP_MACC;
          emit.uop.src[0] = weight_loop ? temp_operand : c_operand;
          if (weight_loop) begin
            emit.uop.src[0].last_read = 1'b1;
          end
          if (!first_rotation) begin
            emit.uop.src[2] = acc_operand;
          end
          emit.uop.dst[0] = acc_operand;
          emit.sel = ConstPMod;
        end
      end
      default: emit_valid = 1'b0;
    endcase
  end

  // Loop counters
  assign block_end = (state == RotAcc && fire && poly && output_index == cfg.outputs - 1'b1) ||
      (state == RotZero && fire && poly && last_out && (step || !weight_loop)) ||
      (state == RotChain && fire && poly && direct && !mul_q && digit == cfg.digits - 1'b1) ||
      (state == RotD1 && fire);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= RotIdle;
      rotation <= '0;
      block <= '0;
      digit <= '0;
      poly <= 1'b0;
      output_index <= '0;
      step <= 1'b0;
      set <= 1'b0;
      key_addr <= '0;
      weight_addr <= '0;
      weight_rot_addr <= '0;
      galois <= GaloisW'(1);
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        RotIdle: begin
          if (start) begin
            state <= RotFetch;
            rotation <= '0;
            block <= '0;
            weight_rot_addr <= cfg.weight_addr;
          end
        end

        RotFetch: state <= RotSetup;

        // A rotation by 0 adds nothing to a special limb and is skipped, but the
        // term of a MUL is keyed on every limb
        RotSetup: begin
          galois <= entry.galois;
          digit <= '0;
          poly <= 1'b0;
          output_index <= cfg.after ? rotation : '0;
          step <= 1'b0;
          key_addr <= entry.key_addr + AxiAddrW'(HeaderBytes) + key_limb_offset + block_offset;
          weight_addr <= weight_rot_addr + AxiAddrW'(HeaderBytes) + weight_limb_offset +
              block_offset;
          if (entry.galois == GaloisW'(1) && special && !cfg.mul) begin
            if (last_rotation) begin
              state <= RotIdle;
              done  <= 1'b1;
            end else begin
              state <= RotFetch;
              rotation <= rotation + 1'b1;
              weight_rot_addr <= weight_rot_addr + cfg.weight_rot_stride;
            end
          end else if (entry.galois != GaloisW'(1) || cfg.mul) begin
            state <= RotLoadKey;
          end else begin
            state <= weight_loop ? RotLoadWeight : RotZero;
          end
        end

        RotLoadKey: begin
          if (fire) begin
            key_addr <= key_addr + cfg.key_stride;
            poly <= !poly;
            if (poly) begin
              digit <= digit + 1'b1;
              if (digit == cfg.digits - 1'b1) begin
                digit <= '0;
                state <= weight_loop ? RotLoadWeight : RotChain;
              end
            end
          end
        end

        RotLoadWeight: begin
          if (fire) begin
            weight_addr  <= weight_addr + cfg.weight_out_stride;
            output_index <= output_index + 1'b1;
            if (output_index == cfg.outputs - 1'b1) begin
              output_index <= '0;
              state <= keyed ? RotChain : RotZero;
            end
          end
        end

        RotChain: begin
          if (fire) begin
            digit <= digit + 1'b1;
            if (digit == cfg.digits - 1'b1) begin
              digit <= '0;
              if (!poly && !special) begin
                state <= RotC0;
              end else if (mul_q) begin
                state <= RotD1;
              end else if (direct) begin
                poly  <= 1'b1;
                state <= RotChain;
              end else begin
                state <= RotAcc;
              end
            end
          end
        end

        RotC0: begin
          if (fire) begin
            if (direct) begin
              poly  <= 1'b1;
              state <= RotChain;
            end else begin
              state <= RotAcc;
            end
          end
        end

        RotAcc: begin
          if (fire) begin
            output_index <= output_index + 1'b1;
            if (output_index == cfg.outputs - 1'b1) begin
              output_index <= '0;
              poly <= 1'b1;
              state <= RotChain;
            end
          end
        end

        RotZero: begin
          if (fire) begin
            step <= weight_loop && !step;
            if (!weight_loop || step) begin
              if (last_out) begin
                output_index <= cfg.after ? output_index : '0;
                poly <= 1'b1;
              end else begin
                output_index <= output_index + 1'b1;
              end
            end
          end
        end

        // Held until its micro-op is taken, which ends the block
        RotD1: state <= RotD1;

        default: state <= RotIdle;
      endcase

      // Next block, then next rotation, with the ring set alternating
      if (block_end) begin
        set   <= !set;
        state <= RotSetup;
        if (last_block) begin
          state <= RotFetch;
          block <= '0;
          rotation <= rotation + 1'b1;
          weight_rot_addr <= weight_rot_addr + cfg.weight_rot_stride;
          if (last_rotation) begin
            state <= RotIdle;
            done  <= 1'b1;
          end
        end else begin
          block <= block + 1'b1;
        end
      end
    end
  end

endmodule
