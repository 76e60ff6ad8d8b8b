// Micro-op builder of the streamed key-switch loop. It puts the operands,
// constants and workspace addresses that snk_ks_stream_decode finds for the
// loop counters of snk_ks_stream into the micro-op of the current step.
module snk_ks_stream_uop
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
  import snk_ks_pkg::*;
(
    // Each step uses only part of the job shape, the counters and the decode
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t                      cfg,
    input stream_loop_t                  loop,
    input stream_decode_t                decode,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [SpadRowW-1:0] base_row[NumPools],

    output logic  emit_valid,
    output emit_t emit
);

  function automatic logic [SpadRowW-1:0] slot_row(input logic [SpadRowW-1:0] base,
                                                   input logic [LogNW-1:0] log_rows,
                                                   input logic [SlotW-1:0] slot);
    return base + (SpadRowW'(slot) << log_rows);
  endfunction

  // Loop counters
  stream_state_e state;
  logic [2:0] step;
  logic [CountW-1:0] index;
  logic [CountW-1:0] digit;
  logic [CountW-1:0] acc;
  logic [CountW-1:0] target;
  logic poly;
  logic [CountW-1:0] group;
  logic [CountW-1:0] group_first;
  logic [CountW-1:0] last_keyed_group;
  logic [CountW-1:0] run_first;
  logic [CountW-1:0] rotation;
  logic [GaloisW-1:0] galois;
  logic [AxiAddrW-1:0] key_addr;
  logic [AxiAddrW-1:0] weight_addr;
  logic [AxiAddrW-1:0] load_addr;
  logic [AxiAddrW-1:0] input_limb_offset;

  assign state = loop.state;
  assign step = loop.step;
  assign index = loop.index;
  assign digit = loop.digit;
  assign acc = loop.acc;
  assign target = loop.target;
  assign poly = loop.poly;
  assign group = loop.group;
  assign group_first = loop.group_first;
  assign last_keyed_group = loop.last_keyed_group;
  assign run_first = loop.run_first;
  assign rotation = loop.rotation;
  assign galois = loop.galois;
  assign key_addr = loop.key_addr;
  assign weight_addr = loop.weight_addr;
  assign load_addr = loop.load_addr;
  assign input_limb_offset = loop.input_limb_offset;

  // Decode of the step
  logic [PrimeIdxW-1:0] prime;
  logic [CountW-1:0] limb;
  logic [PrimeIdxW-1:0] digit_prime;
  logic [CountW-1:0] digit_size;
  logic [CountW-1:0] digit_group;
  logic digit_owned;
  logic digit_last_conversion;
  logic make_digits;
  logic table_last_modup;
  logic table_last_moddown;
  logic final_run;
  logic [CountW-1:0] run_count;
  logic [CountW-1:0] last_keyed_acc;
  logic acc_plain;
  logic [CountW-1:0] group_count;
  logic last_group;
  logic weight_loop;
  logic [CountW-1:0] group_last_keyed;
  logic rotation_owned;
  logic first_rotation;
  logic last_rotation;
  logic last_block;
  logic last_acc;
  logic chain_add;
  logic [LimbRowW-1:0] block_first_row;
  logic [LimbRowW:0] block_num_rows;
  operand_t source_write;
  operand_t source_read;
  operand_t tmp_write;
  operand_t tmp_read;
  operand_t ntt_out_write;
  operand_t ntt_out_read;
  operand_t scratch_operand;
  operand_t partial_up;
  operand_t partial_down;
  operand_t digit_operand;
  operand_t digit_write;
  operand_t c0_operand;
  operand_t c1_operand;
  operand_t d1_operand;
  operand_t acc_operand;
  operand_t temp_operand;
  operand_t chain_operand;
  operand_t store_operand;
  operand_t key_entry;
  operand_t weight_entry;
  operand_t input_source;
  operand_t copy_source;
  logic [WsLimbW-1:0] coef_limb;
  logic [WsLimbW-1:0] accp_limb;
  logic [WsLimbW-1:0] out_limb;
  logic [WsLimbW-1:0] parked_limb;
  logic [AxiAddrW-1:0] out_base;
  logic [AxiAddrW-1:0] out_offset;
  logic [AxiAddrW-1:0] input_base;
  logic input_from_copy;

  assign prime = decode.prime;
  assign limb = decode.limb;
  assign digit_prime = decode.digit_prime;
  assign digit_size = decode.digit_size;
  assign digit_group = decode.digit_group;
  assign digit_owned = decode.digit_owned;
  assign digit_last_conversion = decode.digit_last_conversion;
  assign make_digits = decode.make_digits;
  assign table_last_modup = decode.table_last_modup;
  assign table_last_moddown = decode.table_last_moddown;
  assign final_run = decode.final_run;
  assign run_count = decode.run_count;
  assign last_keyed_acc = decode.last_keyed_acc;
  assign acc_plain = decode.acc_plain;
  assign group_count = decode.group_count;
  assign last_group = decode.last_group;
  assign weight_loop = decode.weight_loop;
  assign group_last_keyed = decode.group_last_keyed;
  assign rotation_owned = decode.rotation_owned;
  assign first_rotation = decode.first_rotation;
  assign last_rotation = decode.last_rotation;
  assign last_block = decode.last_block;
  assign last_acc = decode.last_acc;
  assign chain_add = decode.chain_add;
  assign block_first_row = decode.block_first_row;
  assign block_num_rows = decode.block_num_rows;
  assign source_write = decode.source_write;
  assign source_read = decode.source_read;
  assign tmp_write = decode.tmp_write;
  assign tmp_read = decode.tmp_read;
  assign ntt_out_write = decode.ntt_out_write;
  assign ntt_out_read = decode.ntt_out_read;
  assign scratch_operand = decode.scratch_operand;
  assign partial_up = decode.partial_up;
  assign partial_down = decode.partial_down;
  assign digit_operand = decode.digit_operand;
  assign digit_write = decode.digit_write;
  assign c0_operand = decode.c0_operand;
  assign c1_operand = decode.c1_operand;
  assign d1_operand = decode.d1_operand;
  assign acc_operand = decode.acc_operand;
  assign temp_operand = decode.temp_operand;
  assign chain_operand = decode.chain_operand;
  assign store_operand = decode.store_operand;
  assign key_entry = decode.key_entry;
  assign weight_entry = decode.weight_entry;
  assign input_source = decode.input_source;
  assign copy_source = decode.copy_source;
  assign coef_limb = decode.coef_limb;
  assign accp_limb = decode.accp_limb;
  assign out_limb = decode.out_limb;
  assign parked_limb = decode.parked_limb;
  assign out_base = decode.out_base;
  assign out_offset = loop.out_offset;
  assign input_base = decode.input_base;
  assign input_from_copy = decode.input_from_copy;

  logic [LogNW-1:0] log_rows;

  assign log_rows = cfg.log_slot_rows;

  // Workspace ends of the stores
  operand_t                copy_read;
  operand_t                ws_copy;
  operand_t                ws_coef;
  operand_t                ws_digit;
  operand_t                ws_acc;
  operand_t                ws_out_spill;
  operand_t                ws_out;
  logic     [AxiAddrW-1:0] copy_c1_offset;
  logic     [AxiAddrW-1:0] copy_offset;
  logic     [AxiAddrW-1:0] coef_offset;
  logic     [AxiAddrW-1:0] parked_offset;
  logic     [AxiAddrW-1:0] accp_offset;
  logic     [AxiAddrW-1:0] out_spill_offset;

  assign copy_read = cfg.has_keyed ? source_read : poly ? c1_operand : c0_operand;
  assign ws_copy = operand(RegWsCopy, base_row[PoolC0], 1'b0);
  assign ws_coef = operand(RegWsCoef, base_row[PoolC0], 1'b0);
  assign ws_digit = operand(RegWsDigit, base_row[PoolC0], 1'b0);
  assign ws_acc = operand(RegWsAccP, base_row[PoolC0], 1'b0);
  assign ws_out_spill = operand(RegWsOut, base_row[PoolC0], 1'b0);
  assign ws_out = ws_operand(cfg.ws_out, base_row[PoolC0]);
  assign copy_c1_offset = spill_limb_offset(cfg.log_n, WsLimbW'(cfg.num_q) + WsLimbW'(index));
  assign copy_offset = spill_limb_offset(
      cfg.log_n, (poly ? WsLimbW'(cfg.num_q) : '0) + WsLimbW'(index)
  );
  assign coef_offset = spill_limb_offset(cfg.log_n, WsLimbW'(index));
  assign parked_offset = spill_limb_offset(cfg.log_n, parked_limb);
  assign accp_offset = spill_limb_offset(cfg.log_n, accp_limb);
  assign out_spill_offset = spill_limb_offset(cfg.log_n, out_limb);

  // Micro-op of the current step
  always_comb begin
    emit = '0;
    emit.sel = ConstNone;
    emit.idx = prime;
    emit.uop.prime = prime;
    emit.uop.log_n = cfg.log_n;
    emit.uop.num_rows = (LimbRowW + 1)'(1) << log_rows;
    emit.uop.galois = GaloisW'(1);
    emit_valid = 1'b0;
    case (state)
      StTable: begin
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

      // c1 to coefficient form in the workspace, copied on the way with a copy
      StPrep: begin
        emit_valid = 1'b1;
        emit.uop.prime = PrimeIdxW'(index);
        emit.idx = PrimeIdxW'(index);
        case (step)
          3'd0: begin
            emit.uop.unit = UNIT_DMA_RD;
            emit.uop.op = DmaOpLoad;
            emit.uop.src[0] = input_source;
            emit.uop.dst[0] = source_write;
            emit.uop.mem_addr = load_addr;
          end
          3'd1: emit = store_step(emit, source_write, ws_copy, cfg.ws_copy_addr, copy_c1_offset);
          3'd2: emit = scale_step(emit, source_read, tmp_write, ConstHatInv);
          3'd3: emit = transform_step(emit, 1'b0, tmp_read, ntt_out_write, scratch_operand);
          default: emit = store_step(emit, ntt_out_read, ws_coef, cfg.spill_addr, coef_offset);
        endcase
      end

      // The rest of the input into the copy: c0 through the source ring, or
      // both polynomials through their own slots in a call without keys
      StCopy: begin
        emit_valid = 1'b1;
        emit.uop.prime = PrimeIdxW'(index);
        emit.idx = PrimeIdxW'(index);
        if (step == 3'd0) begin
          emit.uop.unit = UNIT_DMA_RD;
          emit.uop.op = DmaOpLoad;
          emit.uop.src[0] = input_source;
          emit.uop.dst[0] = cfg.has_keyed ? source_write : poly ? c1_operand : c0_operand;
          emit.uop.mem_addr = load_addr;
        end else begin
          emit = store_step(emit, copy_read, ws_copy, cfg.ws_copy_addr, copy_offset);
          emit.uop.src[0].last_read = 1'b1;
        end
      end

      // One digit limb: its sources accumulated one at a time, then a forward
      // transform, or the parked limb in a later group
      StDigit: begin
        emit_valid = !digit_owned;
        emit.uop.prime = digit_prime;
        emit.idx = digit_prime;
        if (!make_digits) begin
          emit.uop.unit = UNIT_DMA_RD;
          emit.uop.op = DmaOpLoad;
          emit.uop.src[0] = operand(RegWsDigit, base_row[PoolC0],
                                    digit_last_conversion && group == last_keyed_group);
          emit.uop.dst[0] = digit_write;
          emit.uop.mem_addr = cfg.ws_digit_addr;
          emit.mem_offset = parked_offset;
        end else begin
          case (step)
            3'd0: begin
              emit.uop.unit = UNIT_DMA_RD;
              emit.uop.op = DmaOpLoad;
              emit.uop.src[0] = operand(RegWsCoef, base_row[PoolC0],
                                        digit_last_conversion && index == digit_size - 1'b1);
              emit.uop.dst[0] = source_write;
              emit.uop.mem_addr = cfg.spill_addr;
              emit.mem_offset = spill_limb_offset(cfg.log_n, coef_limb);
            end
            3'd1: begin
              emit.uop.unit = UNIT_BCONV;
              emit.uop.op = BconvOpAccumulate;
              emit.uop.count = 6'(digit_size);
              emit.uop.imm = CoeffW'(digit_size) +
                  CoeffW'(digit_group) * (CoeffW'(digit_size) + CoeffW'(1)) +
                  (CoeffW'(index) << 16);
              emit.uop.src[0] = source_read;
              emit.uop.src[1] = operand(
                RegTable,
                slot_row(
                  base_row[PoolTable], cfg.log_table_rows, SlotW'(digit)
                ),
                table_last_modup && digit_last_conversion && index == digit_size - 1'b1
              );
              if (index != '0) begin
                emit.uop.src[2] = partial_up;
              end
              emit.uop.dst[0] = partial_up;
            end
            3'd2: begin
              emit = transform_step(emit, 1'b1, partial_up, digit_write, scratch_operand);
              emit.uop.src[0].last_read = 1'b1;
            end
            default:
            emit = store_step(emit, digit_write, ws_digit, cfg.ws_digit_addr, parked_offset);
          endcase
        end
      end

      // c0 and c1 of a Q limb, c1 into the slot of the digit that owns it, and d1
      // of a MUL into its own slot
      StInputs: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.uop.src[0] = input_from_copy ? copy_source : input_source;
        emit.uop.dst[0] = (step == 3'd0) ? c0_operand : (step == 3'd1) ? c1_operand : d1_operand;
        if (input_from_copy) begin
          emit.uop.mem_addr = cfg.ws_copy_addr;
          emit.mem_offset = spill_limb_offset(
              cfg.log_n, ((step == 3'd0) ? '0 : WsLimbW'(cfg.num_q)) + WsLimbW'(limb));
        end else begin
          emit.uop.mem_addr = (step == 3'd0) ? input_base : (step == 3'd1) ?
              loop.input_c1_addr : loop.input_d1_addr;
          emit.mem_offset = input_limb_offset;
        end
      end

      // Special limbs of one accumulator polynomial into the partial sums of the run
      StPass: begin
        emit_valid = !acc_plain;
        if (step == 3'd0) begin
          emit.uop.unit = UNIT_DMA_RD;
          emit.uop.op = DmaOpLoad;
          emit.uop.src[0] = operand(
            RegWsAccP,
            base_row[PoolC0],
            final_run && acc == last_keyed_acc && poly && index == cfg.num_special - 1'b1
          );
          emit.uop.dst[0] = source_write;
          emit.uop.mem_addr = cfg.ws_acc_addr;
          emit.mem_offset = accp_offset;
        end else begin
          emit.uop.unit = UNIT_BCONV;
          emit.uop.op = BconvOpAccumulate;
          emit.uop.prime = PrimeIdxW'(run_first + target);
          emit.idx = PrimeIdxW'(run_first + target);
          emit.uop.count = 6'(cfg.num_special);
          emit.uop.imm = CoeffW'(cfg.num_special) +
              CoeffW'(run_first + target) * (CoeffW'(cfg.num_special) + CoeffW'(1)) +
              (CoeffW'(index) << 16);
          emit.uop.src[0] = source_read;
          emit.uop.src[0].last_read = (target == run_count - 1'b1);
          emit.uop.src[1] = operand(
            RegTable,
            slot_row(
              base_row[PoolTable], cfg.log_table_rows, SlotW'(TableModDown)
            ),
            table_last_moddown && final_run && acc == last_keyed_acc && poly &&
              index == cfg.num_special - 1'b1 && target == run_count - 1'b1
          );
          if (index != '0) begin
            emit.uop.src[2] = partial_down;
          end
          emit.uop.dst[0] = partial_down;
        end
      end

      StRotKey: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.uop.num_rows = block_num_rows;
        emit.uop.dst[0] = key_entry;
        emit.uop.dst[0].last_read = 1'b0;
        emit.uop.mem_addr = key_addr;
      end

      StRotWeight: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.uop.num_rows = block_num_rows;
        emit.uop.dst[0] = weight_entry;
        emit.uop.dst[0].last_read = 1'b0;
        emit.uop.mem_addr = weight_addr;
      end

      StRotChain: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_LANES;
        emit.uop.first_row = block_first_row;
        emit.uop.num_rows = block_num_rows;
        emit.uop.op = chain_add ? LOP_MAC : LOP_MUL;
        emit.uop.galois = galois;
        emit.uop.src[0] = digit_operand;
        emit.uop.src[0].last_read = last_block && poly && (rotation_owned ? last_rotation :
            rotation == group_last_keyed);
        emit.uop.src[1] = key_entry;
        if (chain_add) begin
          emit.uop.src[2] = chain_operand;
        end
        emit.uop.dst[0] = chain_operand;
      end

      // [P] times c0 into the first accumulator, and in a MUL d1 into the second
      StRotC0: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_LANES;
        emit.uop.first_row = block_first_row;
        emit.uop.num_rows = block_num_rows;
        emit.uop.op = LOP_MACC;
        emit.uop.galois = galois;
        emit.uop.src[0] = poly ? d1_operand : c0_operand;
        emit.uop.src[0].last_read = last_rotation && last_block;
        emit.uop.src[2] = chain_operand;
        emit.uop.dst[0] = chain_operand;
        emit.sel = ConstPMod;
      end

      StRotAcc: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_LANES;
        emit.uop.first_row = block_first_row;
        emit.uop.num_rows = block_num_rows;
        emit.uop.src[0] = temp_operand;
        emit.uop.src[0].last_read = last_acc;
        emit.uop.src[1] = weight_entry;
        emit.uop.dst[0] = acc_operand;
        emit.uop.op = first_rotation ? LOP_MUL : LOP_MAC;
        if (!first_rotation) begin
          emit.uop.src[2] = acc_operand;
        end
      end

      StRotZero: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_LANES;
        emit.uop.first_row = block_first_row;
        emit.uop.num_rows = block_num_rows;
        if (weight_loop && step == 3'd0) begin
          emit.uop.op = LOP_MUL;
          emit.uop.src[0] = poly ? c1_operand : c0_operand;
          emit.uop.src[0].last_read = last_rotation && last_block && last_acc;
          emit.uop.src[1] = weight_entry;
          emit.uop.dst[0] = temp_operand;
        end else begin
          emit.uop.op = first_rotation ? LOP_MULC : LOP_MACC;
          emit.uop.src[0] = weight_loop ? temp_operand : poly ? c1_operand : c0_operand;
          emit.uop.src[0].last_read = weight_loop || (last_rotation && last_block && last_acc);
          if (!first_rotation) begin
            emit.uop.src[2] = acc_operand;
          end
          emit.uop.dst[0] = acc_operand;
          emit.sel = ConstPMod;
        end
      end

      // Accumulators of a special limb to coefficient form and out to the workspace
      StSpecialEnd: begin
        emit_valid = !acc_plain;
        case (step)
          3'd0: begin
            emit = scale_step(emit, acc_operand, tmp_write, ConstHatInv);
            emit.uop.src[0].last_read = (acc == last_keyed_acc);
          end
          3'd1: emit = transform_step(emit, 1'b0, tmp_read, ntt_out_write, scratch_operand);
          default: emit = store_step(emit, ntt_out_read, ws_acc, cfg.ws_acc_addr, accp_offset);
        endcase
      end

      // ModDown of one Q limb: the transformed partial sum off the accumulator, times P^-1
      StFinish: begin
        emit_valid = !(acc_plain && step == 3'd0) && !(cfg.after && step == 3'd2);
        case (step)
          3'd0: begin
            emit = transform_step(emit, 1'b1, partial_down, ntt_out_write, scratch_operand);
            emit.uop.src[0].last_read = (acc == last_keyed_acc) && poly &&
                (limb == run_first + run_count - 1'b1);
          end
          3'd1: begin
            emit = moddown_step(emit, acc_operand, acc_plain, ntt_out_read,
                                cfg.after ? acc_operand : store_operand);
            emit.uop.src[0].last_read = (acc == group_count - 1'b1);
          end
          default: begin
            if (cfg.rescale) begin
              emit = store_step(emit, store_operand, ws_out_spill, cfg.out_spill_addr,
                                out_spill_offset);
            end else begin
              emit = store_step(emit, store_operand, ws_out, out_base, out_offset);
            end
            emit.uop.src[0].last_read = 1'b1;
          end
        endcase
      end

      // Weights after ModDown: the group's share of each output, added to its
      // partial sum in the workspace
      StWeight: begin
        emit_valid = !(group == '0 && step <= 3'd1);
        case (step)
          3'd0, 3'd1: begin
            emit.uop.unit = UNIT_DMA_RD;
            emit.uop.op = DmaOpLoad;
            emit.uop.src[0] = operand(
              RegWsOut,
              base_row[PoolC0],
              last_group && !cfg.rescale &&
                                      limb == cfg.num_q - 1'b1 &&
                                      acc == cfg.outputs - 1'b1 && poly
            );
            emit.uop.dst[0] = store_operand;
            emit.uop.mem_addr = cfg.out_spill_addr;
            emit.mem_offset = out_spill_offset;
          end
          3'd2: begin
            emit.uop.unit = UNIT_DMA_RD;
            emit.uop.op = DmaOpLoad;
            emit.uop.num_rows = block_num_rows;
            emit.uop.dst[0] = weight_entry;
            emit.uop.dst[0].last_read = 1'b0;
            emit.uop.mem_addr = weight_addr;
          end
          3'd3, 3'd4: begin
            emit.uop.unit = UNIT_LANES;
            emit.uop.first_row = block_first_row;
            emit.uop.num_rows = block_num_rows;
            emit.uop.op = (group == '0 && rotation == group_first) ? LOP_MUL : LOP_MAC;
            emit.uop.src[0] = operand(
              RegAccQ + RegionW'(poly),
              slot_row(
                base_row[PoolAccQ],
                log_rows,
                SlotW'(poly) * SlotW'(cfg.group_size) + SlotW'(rotation - group_first)
              ),
              acc == cfg.outputs - 1'b1 && last_rotation && last_block
            );
            emit.uop.src[1] = weight_entry;
            if (!(group == '0 && rotation == group_first)) begin
              emit.uop.src[2] = store_operand;
            end
            emit.uop.dst[0] = store_operand;
          end
          default: begin
            if (last_group && !cfg.rescale) begin
              emit = store_step(emit, store_operand, ws_out, out_base, out_offset);
            end else begin
              emit = store_step(emit, store_operand, ws_out_spill, cfg.out_spill_addr,
                                out_spill_offset);
            end
            emit.uop.src[0].last_read = 1'b1;
          end
        endcase
      end

      default: emit_valid = 1'b0;
    endcase
  end

endmodule
