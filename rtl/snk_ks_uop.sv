// Micro-op builder of the key-switch limb loop. It decodes the loop counters of
// snk_ks into the operands, constants and addresses of the current step.
module snk_ks_uop
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
  import snk_ks_pkg::*;
(
    // Each step uses only part of the job shape
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [SpadRowW-1:0] base_row[NumPools],

    // Loop state of snk_ks
    input ks_state_e                 state,
    input logic      [   CountW-1:0] digit_position,
    input logic      [   CountW-1:0] own_digit,
    input logic      [   CountW-1:0] index,
    input logic      [   CountW-1:0] digit,
    input logic      [   CountW-1:0] output_index,
    input logic                      poly,
    input logic      [          2:0] step,
    input logic                      tmp_select,
    input logic                      ntt_out_select,
    input logic                      store_select,
    input logic                      weight_select,
    input logic      [ AxiAddrW-1:0] load_addr,
    input logic      [ AxiAddrW-1:0] load_b_addr,
    input logic      [ AxiAddrW-1:0] store_addr,
    input logic      [ AxiAddrW-1:0] limb_offset,
    input logic      [ AxiAddrW-1:0] weight_obj_addr,
    input logic      [PrimeIdxW-1:0] prime,
    input logic      [   CountW-1:0] limb,
    input logic                      buffer,
    input logic                      last_position,
    input logic                      last_output,
    input logic                      last_inner,
    input logic                      last_conversion,
    input logic                      plain_output,
    input logic                      staged,

    output logic  digit_special,
    output logic  digit_buffer,
    output logic  digit_owned,
    output logic  stage_last,
    output logic  emit_valid,
    output emit_t emit
);

  function automatic logic [PrimeIdxW-1:0] position_prime(input logic [CountW-1:0] pos,
                                                          input logic [CountW-1:0] num_special,
                                                          input logic [CountW-1:0] num_q_top);
    return (pos < num_special) ? PrimeIdxW'(num_q_top + pos) : PrimeIdxW'(pos - num_special);
  endfunction

  function automatic logic [SpadRowW-1:0] slot_row(input logic [SpadRowW-1:0] base,
                                                   input logic [LogNW-1:0] log_rows,
                                                   input logic [SlotW-1:0] slot);
    return base + (SpadRowW'(slot) << log_rows);
  endfunction

  logic     [CountW-1:0] total;
  ws_ref_t               load_ws;
  operand_t              store_ws;

  assign total = cfg.num_special + cfg.num_q;

  // Workspace extents of a layer call
  always_comb begin
    load_ws = cfg.ws_in;
    load_ws.last_read = cfg.ws_in.last_read && poly && (index == cfg.num_q - 1'b1);
  end
  assign store_ws = ws_operand(cfg.ws_out, base_row[PoolC0]);

  // Digit being made
  logic [PrimeIdxW-1:0] digit_prime;
  logic [   CountW-1:0] digit_size;
  logic [   CountW-1:0] digit_first;
  logic [   CountW-1:0] digit_group;
  logic                 digit_last_conversion;
  logic [   CountW-1:0] last_unowned_digit;

  assign digit_special = (digit_position < cfg.num_special);
  assign digit_prime = position_prime(digit_position, cfg.num_special, cfg.num_q_top);
  assign digit_buffer = digit_position[0];
  assign digit_owned = !digit_special && (digit == own_digit);
  assign digit_size = (digit == cfg.digits - 1'b1) ? cfg.last_digit : cfg.alpha;
  assign digit_first = CountW'(digit * cfg.alpha);

  // Targets of a ModUp table: the other Q primes of the level, then the special primes
  always_comb begin
    if (digit_special) begin
      digit_group = cfg.num_q - digit_size + digit_position;
    end else if (digit_position - cfg.num_special < digit_first) begin
      digit_group = digit_position - cfg.num_special;
    end else begin
      digit_group = digit_position - cfg.num_special - digit_size;
    end
  end
  assign last_unowned_digit = (own_digit == cfg.digits - 1'b1) ? cfg.digits - CountW'(2) :
      cfg.digits - 1'b1;

  // With one digit the Q limbs need no conversion, so the last one is on the last special limb
  assign digit_last_conversion = (cfg.digits == CountW'(1)) ?
      (digit_position == cfg.num_special - 1'b1) :
      (digit_position == total - 1'b1 && digit == last_unowned_digit);

  // Slots of the finish step
  logic     [  SlotW-1:0] acc_p_first;
  logic     [  SlotW-1:0] acc_resident_slot;
  logic     [  SlotW-1:0] acc_q_slot;
  logic                   acc_buffer;
  logic     [WsLimbW-1:0] out_slot;
  operand_t               finish_dst;
  operand_t               moddown_operand;
  operand_t               weight_dst;
  operand_t               weight_ring;
  logic                   keep_out;
  operand_t               out_store_ws;
  logic     [WsLimbW-1:0] weight_out_slot;
  logic                   weight_poly;


  assign acc_p_first = (SlotW'(output_index) * 2 + SlotW'(poly)) * SlotW'(cfg.num_special);
  assign acc_resident_slot = SlotW'(output_index) * 2 + SlotW'(poly);
  assign acc_buffer = buffer && !cfg.spill;
  assign acc_q_slot = SlotW'({acc_buffer, poly}) * SlotW'(cfg.inner_outputs) + SlotW'(output_index);
  assign out_slot = output_limb(output_index, poly, cfg.num_q, limb);
  assign keep_out = cfg.rescale && !cfg.spill_out;
  assign finish_dst = keep_out ? operand(
      RegOut, slot_row(base_row[PoolOut], cfg.log_slot_rows, SlotW'(out_slot)), 1'b0
  ) : operand(
      RegStore + RegionW'(store_select),
      slot_row(
          base_row[PoolStore], cfg.log_slot_rows, SlotW'(store_select)
      ),
      1'b0
  );

  // Weights after ModDown, the finished rotations of this limb times W[o][r]
  assign weight_poly = (step == 3'd2) || (step == 3'd4);
  assign weight_out_slot = output_limb(output_index, weight_poly, cfg.num_q, limb);
  assign moddown_operand = operand(
      RegModDown,
      slot_row(
          base_row[PoolModDown],
          cfg.log_slot_rows,
          (SlotW'(state == KsWeight ? index : output_index) << 1) +
               SlotW'(state == KsWeight ? weight_poly : poly)
      ),
      state == KsWeight && last_output && index == cfg.rotations - 1'b1 && weight_poly
  );
  assign weight_dst = keep_out ? operand(
      RegOut, slot_row(base_row[PoolOut], cfg.log_slot_rows, SlotW'(weight_out_slot)), 1'b0
  ) : operand(
      RegStore + RegionW'(weight_poly),
      slot_row(
          base_row[PoolStore], cfg.log_slot_rows, SlotW'(weight_poly)
      ),
      1'b0
  );
  assign weight_ring = operand(
      RegRing + RegionW'(weight_select),
      slot_row(
          base_row[PoolRing], cfg.log_slot_rows, SlotW'(weight_select)
      ),
      weight_poly
  );

  // Outputs that wait for the rescale go to the workspace when they are spilled
  assign out_store_ws = cfg.spill_out ? operand(RegWsOut, base_row[PoolC0], 1'b0) : store_ws;

  // Temporaries shared by every step
  operand_t tmp_write;
  operand_t tmp_read;
  operand_t ntt_out_write;
  operand_t ntt_out_read;
  operand_t scratch_operand;

  assign tmp_write = operand(
      RegTmp + RegionW'(tmp_select),
      slot_row(
          base_row[PoolTmp], cfg.log_slot_rows, SlotW'(tmp_select)
      ),
      1'b0
  );
  assign tmp_read = operand(
      RegTmp + RegionW'(tmp_select),
      slot_row(
          base_row[PoolTmp], cfg.log_slot_rows, SlotW'(tmp_select)
      ),
      1'b1
  );
  assign ntt_out_write = operand(
      RegNttOut + RegionW'(ntt_out_select),
      slot_row(
          base_row[PoolNttOut], cfg.log_slot_rows, SlotW'(ntt_out_select)
      ),
      1'b0
  );
  assign ntt_out_read = operand(
      RegNttOut + RegionW'(ntt_out_select),
      slot_row(
          base_row[PoolNttOut], cfg.log_slot_rows, SlotW'(ntt_out_select)
      ),
      1'b1
  );
  assign scratch_operand = operand(
      RegScratch, slot_row(base_row[PoolScratch], cfg.log_slot_rows, '0), 1'b1
  );

  // Spilled limbs in the workspace and their staging slots
  logic     [WsLimbW-1:0] coef_spill_slot;
  logic     [WsLimbW-1:0] acc_spill_first;
  logic     [WsLimbW-1:0] acc_spill_slot;
  operand_t               coef_stage;
  operand_t               acc_stage;
  logic                   coef_ws_last;
  logic                   acc_ws_last;

  assign stage_last = (state == KsDigit) ? (index == digit_size - 1'b1) :
      (index == cfg.num_special - 1'b1);
  assign coef_spill_slot = WsLimbW'(digit_first) + WsLimbW'(index);
  assign acc_spill_first = WsLimbW'(cfg.num_q) +
      (WsLimbW'(output_index) * 2 + WsLimbW'(poly)) * WsLimbW'(cfg.num_special);
  assign acc_spill_slot = acc_spill_first + ((state == KsSpill) ? WsLimbW'(limb) : WsLimbW'(index));
  assign coef_stage = operand(
      RegCoef, slot_row(base_row[PoolCoef], cfg.log_slot_rows, SlotW'(index)), 1'b0
  );
  assign acc_stage = operand(
      RegAccP, slot_row(base_row[PoolAccP], cfg.log_slot_rows, SlotW'(index)), 1'b0
  );
  assign coef_ws_last = digit_last_conversion && stage_last;
  assign acc_ws_last = last_position && last_conversion && poly && stage_last;

  // Tensor inputs of a MUL limb: a0 and b0 in entries 0 and 1 of ring set 0, a1 and
  // b1 in set 1. They take the regions of key loads into the same entries, so the
  // first key blocks wait for the last tensor step's reads.
  operand_t tensor_load;
  operand_t tensor_a0;
  operand_t tensor_b0;
  operand_t tensor_a1;
  operand_t tensor_b1;
  logic     tensor_set;
  logic     tensor_entry;

  function automatic operand_t ring_entry(input logic [SpadRowW-1:0] base,
                                          input logic [LogNW-1:0] log_rows,
                                          input logic [CountW-1:0] set_slots, input logic set,
                                          input logic entry, input logic last_read);
    return operand(
        RegRing + (set ? RegionW'(RingSetMax) : '0) + RegionW'(entry),
        slot_row(
            base, log_rows, (set ? SlotW'(set_slots) : '0) + SlotW'(entry)
        ),
        last_read
    );
  endfunction

  // Loads in steps 0 to 3: a0, a1, b0, b1
  assign tensor_set = step[0];
  assign tensor_entry = step[1];
  assign tensor_load = ring_entry(
      base_row[PoolRing], cfg.log_slot_rows, cfg.ring_set_slots, tensor_set, tensor_entry, 1'b0
  );

  // A square reads a0 and a1 again for b0 and b1; the second tensor micro-op is the last reader
  assign tensor_a0 = ring_entry(
      base_row[PoolRing], cfg.log_slot_rows, cfg.ring_set_slots, 1'b0, 1'b0, step == 3'd5
  );
  assign tensor_b0 = ring_entry(
      base_row[PoolRing], cfg.log_slot_rows, cfg.ring_set_slots, 1'b0, !cfg.square, step == 3'd5
  );
  assign tensor_a1 = ring_entry(
      base_row[PoolRing], cfg.log_slot_rows, cfg.ring_set_slots, 1'b1, 1'b0, step == 3'd5
  );
  assign tensor_b1 = ring_entry(
      base_row[PoolRing], cfg.log_slot_rows, cfg.ring_set_slots, 1'b1, !cfg.square, step == 3'd5
  );

  // Limbs and workspace ends of the limb-end steps
  operand_t c1_limb;
  operand_t acc_p_limb;
  operand_t acc_p_resident;
  operand_t acc_q_limb;
  operand_t ws_coef;
  operand_t ws_acc;
  logic [AxiAddrW-1:0] coef_spill_offset;
  logic [AxiAddrW-1:0] acc_spill_offset;
  logic [AxiAddrW-1:0] out_spill_offset;
  logic [AxiAddrW-1:0] out_addr;
  logic [AxiAddrW-1:0] out_offset;

  assign c1_limb = operand(
      RegC1, slot_row(base_row[PoolC1], cfg.log_slot_rows, SlotW'(index)), 1'b0
  );
  assign acc_p_limb = operand(
      RegAccP, slot_row(base_row[PoolAccP], cfg.log_slot_rows, acc_p_first + SlotW'(index)), 1'b0
  );
  assign acc_p_resident = operand(
      RegAccP,
      slot_row(
          base_row[PoolAccP], cfg.log_slot_rows, acc_resident_slot
      ),
      last_conversion && poly
  );
  assign acc_q_limb = operand(
      RegAccQ + RegionW'({acc_buffer, poly}),
      slot_row(
          base_row[PoolAccQ], cfg.log_slot_rows, acc_q_slot
      ),
      last_inner
  );
  assign ws_coef = operand(RegWsCoef, base_row[PoolC0], 1'b0);
  assign ws_acc = operand(RegWsAccP, base_row[PoolC0], 1'b0);

  // Spilled limbs go out as the workspace base and the limb's offset, and the
  // emit stage adds the two
  assign coef_spill_offset = spill_limb_offset(cfg.log_n, WsLimbW'(index));
  assign acc_spill_offset = spill_limb_offset(cfg.log_n, acc_spill_slot);
  assign out_spill_offset = spill_limb_offset(cfg.log_n, out_slot);
  assign out_addr = cfg.spill_out ? cfg.out_spill_addr : store_addr;
  assign out_offset = cfg.spill_out ? out_spill_offset : '0;

  // Micro-ops of the limb loop
  always_comb begin
    emit = '0;
    emit.sel = ConstNone;
    emit.idx = prime;
    emit.uop.prime = prime;
    emit.uop.log_n = cfg.log_n;
    emit.uop.num_rows = (LimbRowW + 1)'(1) << cfg.log_slot_rows;
    emit.uop.galois = GaloisW'(1);
    emit_valid = 1'b0;
    case (state)
      KsLoadTable: begin
        emit_valid = 1'b1;
        emit.uop.prime = '0;
        emit.idx = '0;
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.uop.num_rows = (LimbRowW + 1)'(cfg.table_rows[index[2:0]]);
        emit.uop.dst[0] = operand(
            RegTable, slot_row(base_row[PoolTable], cfg.log_table_rows, SlotW'(index)), 1'b0);
        emit.uop.mem_addr = cfg.table_addr[index[2:0]];
      end

      KsLoadCt: begin
        emit_valid = 1'b1;
        emit.uop.prime = '0;
        emit.idx = '0;
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        if (!cfg.mul) begin
          emit.uop.dst[0] = operand(
            poly ? RegC1 : RegC0,
            slot_row(
              base_row[poly?PoolC1 : PoolC0], cfg.log_slot_rows, SlotW'(index)
            ),
            1'b0
          );
          emit.uop.src[0] = ws_operand(load_ws, base_row[PoolC0]);
          emit.uop.mem_addr = load_addr;
        end else if (step < 3'd4) begin
          emit.uop.dst[0]   = tensor_load;
          emit.uop.mem_addr = tensor_entry ? load_b_addr : load_addr;
          if (tensor_set) begin
            emit.mem_offset = tensor_entry ? cfg.b_poly_bytes : cfg.a_poly_bytes;
          end
        end else begin
          // Tensor step, d1 first
          emit.uop.prime = PrimeIdxW'(index);
          emit.idx = PrimeIdxW'(index);
          emit.uop.unit = UNIT_LANES;
          emit.uop.op = (step == 3'd4) ? LOP_TENSOR1 : LOP_TENSOR0;
          emit.uop.src[0] = tensor_a0;
          emit.uop.src[1] = tensor_b0;
          emit.uop.src[2] = tensor_a1;
          emit.uop.src[3] = tensor_b1;
          if (step == 3'd4) begin
            emit.uop.dst[0] =
                operand(RegD1, slot_row(base_row[PoolD1], cfg.log_slot_rows, SlotW'(index)), 1'b0);
          end else begin
            emit.uop.dst[0] =
                operand(RegC0, slot_row(base_row[PoolC0], cfg.log_slot_rows, SlotW'(index)), 1'b0);
            emit.uop.dst[1] =
                operand(RegC1, slot_row(base_row[PoolC1], cfg.log_slot_rows, SlotW'(index)), 1'b0);
          end
        end
      end

      // c1 times its digit hat inverse, then to coefficient form; spilled, the
      // transform lands in a staging slot and goes out to the workspace
      KsPrep: begin
        emit_valid = 1'b1;
        emit.uop.prime = PrimeIdxW'(index);
        emit.idx = PrimeIdxW'(index);
        if (step == 3'd0) begin
          emit = scale_step(emit, c1_limb, tmp_write, ConstHatInv);
        end else if (step == 3'd1) begin
          emit = transform_step(emit, 1'b0, tmp_read, cfg.spill ? ntt_out_write : coef_stage,
                                scratch_operand);
        end else begin
          emit = store_step(emit, ntt_out_read, ws_coef, cfg.spill_addr, coef_spill_offset);
        end
      end

      // Digit limb from a conversion of the digit's coefficients and a forward NTT
      KsDigit: begin
        emit_valid = !digit_owned;
        emit.uop.prime = digit_prime;
        emit.idx = digit_prime;
        if (step == 3'd0 && cfg.spill && !staged) begin
          emit.uop.unit = UNIT_DMA_RD;
          emit.uop.op = DmaOpLoad;
          emit.uop.src[0] = operand(RegWsCoef, base_row[PoolC0], coef_ws_last);
          emit.uop.dst[0] = coef_stage;
          emit.uop.mem_addr = cfg.spill_addr;
          emit.mem_offset = spill_limb_offset(cfg.log_n, coef_spill_slot);
        end else if (step == 3'd0) begin
          emit.uop.unit = UNIT_BCONV;
          emit.uop.op = BconvOpConvert;
          emit.uop.count = 6'(digit_size);
          emit.uop.imm = CoeffW'(digit_size) +
              CoeffW'(digit_group) * (CoeffW'(digit_size) + CoeffW'(1));
          emit.uop.src[0] = operand(
            RegCoef,
            slot_row(
              base_row[PoolCoef], cfg.log_slot_rows, cfg.spill ? '0 : SlotW'(digit_first)
            ),
            digit_last_conversion || cfg.spill
          );
          emit.uop.src[1] = operand(
              RegTable, slot_row(base_row[PoolTable], cfg.log_table_rows, SlotW'(digit)), 1'b0);
          emit.uop.dst[0] = tmp_write;
        end else begin
          emit.uop.unit = UNIT_NTT;
          emit.uop.op = NttOpForward;
          emit.uop.src[0] = tmp_read;
          emit.uop.dst[0] = operand(
            RegDigit + RegionW'({digit_buffer, 2'(digit)}),
            slot_row(
              base_row[PoolDigit],
              cfg.log_slot_rows,
              SlotW'(digit_buffer) * SlotW'(cfg.digits) + SlotW'(digit)
            ),
            1'b0
          );
          emit.uop.dst[1] = scratch_operand;
        end
      end

      // Special accumulators to coefficient form, scaled by the P hat inverses
      KsModDownPrep: begin
        emit_valid = !plain_output;
        emit.uop.prime = PrimeIdxW'(cfg.num_q_top + index);
        emit.idx = PrimeIdxW'(cfg.num_q_top + index);
        if (step == 3'd0) begin
          emit = scale_step(emit, acc_p_limb, tmp_write, ConstHatInv);
        end else begin
          emit = transform_step(emit, 1'b0, tmp_read, acc_p_limb, scratch_operand);
        end
      end

      // ModDown of one Q limb: convert the special part, NTT, subtract and scale
      KsFinish: begin
        emit_valid = !(plain_output && step < 3'd2);
        case (step)
          3'd0: begin
            emit.uop.unit = UNIT_BCONV;
            if (cfg.spill && !staged) begin
              emit.uop.unit = UNIT_DMA_RD;
            end
            emit.uop.op = BconvOpConvert;
            emit.uop.count = 6'(cfg.num_special);
            emit.uop.imm = CoeffW'(cfg.num_special) +
                CoeffW'(prime) * (CoeffW'(cfg.num_special) + CoeffW'(1));
            emit.uop.src[0] = operand(
              RegAccP,
              slot_row(
                base_row[PoolAccP], cfg.log_slot_rows, cfg.spill ? '0 : acc_p_first
              ),
              (last_position && last_conversion && poly) || cfg.spill
            );
            emit.uop.src[1] = operand(
              RegTable,
              slot_row(
                base_row[PoolTable], cfg.log_table_rows, SlotW'(TableModDown)
              ),
              last_position && last_conversion && poly
            );
            emit.uop.dst[0] = tmp_write;
            if (cfg.spill && !staged) begin
              emit.uop.op = DmaOpLoad;
              emit.uop.count = '0;
              emit.uop.imm = '0;
              emit.uop.src[0] = operand(RegWsAccP, base_row[PoolC0], acc_ws_last);
              emit.uop.src[1] = '0;
              emit.uop.dst[0] = acc_stage;
              emit.uop.mem_addr = cfg.spill_addr;
              emit.mem_offset = acc_spill_offset;
            end
          end
          3'd1: emit = transform_step(emit, 1'b1, tmp_read, ntt_out_write, scratch_operand);
          3'd2: begin
            emit = moddown_step(emit, acc_q_limb, plain_output, ntt_out_read,
                                cfg.after ? moddown_operand : finish_dst);
          end
          default: begin
            emit = store_step(emit, finish_dst, out_store_ws, out_addr, out_offset);
            emit.uop.src[0].last_read = 1'b1;
          end
        endcase
      end

      // Accumulators of one special limb to coefficient form, then out to the workspace
      KsSpill: begin
        emit_valid = !plain_output;
        if (step == 3'd0) begin
          emit = scale_step(emit, acc_p_resident, tmp_write, ConstHatInv);
        end else if (step == 3'd1) begin
          emit = transform_step(emit, 1'b0, tmp_read, ntt_out_write, scratch_operand);
        end else begin
          emit = store_step(emit, ntt_out_read, ws_acc, cfg.spill_addr, acc_spill_offset);
        end
      end

      // Weighted sum of the finished rotations for one output
      KsWeight: begin
        emit_valid = 1'b1;
        if (step == 3'd0) begin
          emit.uop.unit = UNIT_DMA_RD;
          emit.uop.op = DmaOpLoad;
          emit.uop.dst[0] = weight_ring;
          emit.uop.dst[0].last_read = 1'b0;
          emit.uop.mem_addr = weight_obj_addr + AxiAddrW'(HeaderBytes) + limb_offset;
        end else if (step <= 3'd2) begin
          emit.uop.unit = UNIT_LANES;
          emit.uop.op = (index == '0) ? LOP_MUL : LOP_MAC;
          emit.uop.src[0] = moddown_operand;
          emit.uop.src[1] = weight_ring;
          if (index != '0) begin
            emit.uop.src[2] = weight_dst;
          end
          emit.uop.dst[0] = weight_dst;
        end else begin
          emit.uop.unit = UNIT_DMA_WR;
          emit.uop.op = DmaOpStore;
          emit.uop.src[0] = weight_dst;
          emit.uop.src[0].last_read = 1'b1;
          emit.uop.dst[0] = out_store_ws;
          emit.uop.mem_addr = out_addr;
          if (cfg.spill_out) begin
            emit.mem_offset = spill_limb_offset(cfg.log_n, weight_out_slot);
          end
        end
      end

      default: emit_valid = 1'b0;
    endcase
  end

endmodule
