// Operand and address decode of the streamed key-switch loop. It turns the
// loop counters of snk_ks_stream into the predicates of the loop, the
// scratchpad operands of each step and the workspace limbs and addresses, and
// snk_ks_stream_uop builds the micro-op of the step from them.
module snk_ks_stream_decode
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
  import snk_ks_pkg::*;
(
    // Each step uses only part of the job shape, and the addresses of the
    // counters go straight to the builder
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t                    cfg,
    input stream_loop_t                loop,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [SpadRowW-1:0] base_row[NumPools],

    output stream_flags_t  flags,
    output stream_decode_t decode
);

  function automatic logic [SpadRowW-1:0] slot_row(input logic [SpadRowW-1:0] base,
                                                   input logic [LogNW-1:0] log_rows,
                                                   input logic [SlotW-1:0] slot);
    return base + (SpadRowW'(slot) << log_rows);
  endfunction

  // Loop counters
  stream_state_e state;
  logic [CountW-1:0] index;
  logic [CountW-1:0] digit;
  logic [CountW-1:0] acc;
  logic [CountW-1:0] target;
  logic poly;
  logic [2:0] step;
  logic source_select;
  logic store_select;
  logic [CountW-1:0] group;
  logic [CountW-1:0] group_first;
  logic [CountW-1:0] first_keyed_group;
  logic [CountW-1:0] last_keyed_group;
  logic [CountW-1:0] position;
  logic [CountW-1:0] run_first;
  logic [CountW-1:0] own_digit;
  logic [CountW-1:0] rotation;
  logic [LogNW+3:0] block;
  logic set;
  logic [GaloisW-1:0] galois;
  logic [AxiAddrW-1:0] input_limb_offset;

  logic [CountW-1:0] digit_position;
  logic [CountW-1:0] digit_own;
  logic position_count;
  logic passes_done;

  assign state = loop.state;
  assign index = loop.index;
  assign digit = loop.digit;
  assign acc = loop.acc;
  assign target = loop.target;
  assign poly = loop.poly;
  assign step = loop.step;
  assign source_select = loop.source_select;
  assign store_select = loop.store_select;
  assign group = loop.group;
  assign group_first = loop.group_first;
  assign first_keyed_group = loop.first_keyed_group;
  assign last_keyed_group = loop.last_keyed_group;
  assign position = loop.position;
  assign run_first = loop.run_first;
  assign own_digit = loop.own_digit;
  assign digit_position = loop.digit_position;
  assign digit_own = loop.digit_own;
  assign position_count = loop.position_count;
  assign passes_done = loop.passes_done;
  assign rotation = loop.rotation;
  assign block = loop.block;
  assign set = loop.set;
  assign galois = loop.galois;
  assign input_limb_offset = loop.input_limb_offset;

  logic [      CountW-1:0] total;
  logic [      CountW-1:0] ring_set;
  logic                    special;
  logic [   PrimeIdxW-1:0] prime;
  logic [      CountW-1:0] limb;
  logic                    last_position;
  logic                    last_group;
  logic                    group_keyed;
  logic [MaxRotations-1:0] group_mask;
  logic [MaxRotations-1:0] group_keyed_mask;
  logic [      CountW-1:0] group_last_keyed;
  logic [      CountW-1:0] last_keyed_acc;
  logic [      CountW-1:0] run_count;
  logic                    final_run;
  logic                    acc_plain;
  logic                    make_digits;
  logic                    park_digits;
  logic [      CountW-1:0] last_unowned_digit;
  logic                    digit_last_conversion;
  logic                    weight_loop;
  logic                    direct;
  logic [      CountW-1:0] num_inner;
  logic [      CountW-1:0] group_count;
  logic [      CountW-1:0] group_left;
  assign total = cfg.num_special + cfg.num_q;
  assign num_inner = cfg.inner_outputs;
  assign special = (position < cfg.num_special);
  assign prime = special ? PrimeIdxW'(cfg.num_q_top + position) : PrimeIdxW'(position -
                                                                             cfg.num_special);
  assign limb = special ? position : position - cfg.num_special;
  assign last_position = (position == total - 1'b1);
  assign last_group = (group == cfg.groups - 1'b1);
  assign weight_loop = !cfg.after && !cfg.unit_weight;
  assign group_left = num_inner - group_first;
  assign group_count = (group_left < cfg.group_size) ? group_left : cfg.group_size;
  assign direct = cfg.after || cfg.unit_weight;

  // One set of the block ring: the keys of a keyed call, then the group's weights
  assign ring_set = (cfg.has_keyed ? cfg.digits << 1 : '0) +
      (cfg.after ? CountW'(1) : cfg.unit_weight ? '0 : cfg.group_size);

  // Accumulators of the group; with the weights after ModDown they are rotations
  assign group_mask = ((MaxRotations'(1) << group_count) - 1'b1) << group_first;
  assign group_keyed_mask = cfg.keyed_mask & group_mask;
  assign group_keyed = cfg.after ? (group_keyed_mask != '0) : cfg.has_keyed;

  always_comb begin
    group_last_keyed = cfg.last_keyed;
    if (cfg.after) begin
      group_last_keyed = group_first;
      for (int r = 0; r < MaxRotations; r++) begin
        if (group_keyed_mask[r]) group_last_keyed = CountW'(r);
      end
    end
  end
  assign last_keyed_acc = cfg.after ? group_last_keyed - group_first : group_count - 1'b1;
  assign acc_plain = !cfg.has_keyed || (cfg.after && !cfg.keyed_mask[DirIdxW'(group_first+acc)]);

  // Digits are converted by the first keyed group and parked for later ones
  assign make_digits = (group == first_keyed_group);
  assign park_digits = make_digits && (last_keyed_group != first_keyed_group);

  // A run of T_d Q limbs shares one ModDown pass
  assign run_count = (cfg.num_q - run_first < cfg.down_targets) ? cfg.num_q - run_first :
      cfg.down_targets;
  assign final_run = (run_first + cfg.down_targets >= cfg.num_q);

  // Digit being made, for the position digit_position. With the second buffer
  // the digits of the next position are made before this one's rotations, and
  // the buffers alternate with a count of positions that runs across groups.
  logic                 buffer;
  logic                 digit_buffer;
  logic                 digit_special;
  logic [   CountW-1:0] digit_limb;
  logic [PrimeIdxW-1:0] digit_prime;
  logic                 digit_next_needs;
  logic                 rotation_owned;

  assign buffer = cfg.second_buffer && position_count;
  assign digit_buffer = cfg.second_buffer && (position_count ^ (digit_position != position));
  assign digit_special = (digit_position < cfg.num_special);
  assign digit_limb = digit_special ? digit_position : digit_position - cfg.num_special;
  assign digit_prime = digit_special ? PrimeIdxW'(cfg.num_q_top + digit_position) :
      PrimeIdxW'(digit_limb);
  assign digit_next_needs = group_keyed && (digit_position + 1'b1 < total) &&
      (digit_position + 1'b1 < cfg.num_special || cfg.digits != CountW'(1));
  assign rotation_owned = !special && (digit == own_digit);
  logic [CountW-1:0] digit_size;
  logic [CountW-1:0] digit_first;
  logic [CountW-1:0] digit_group;
  logic              digit_owned;

  assign digit_owned = !digit_special && (digit == digit_own);
  assign digit_size  = (digit == cfg.digits - 1'b1) ? cfg.last_digit : cfg.alpha;
  assign digit_first = CountW'(digit * cfg.alpha);
  always_comb begin
    if (digit_special) begin
      digit_group = cfg.num_q - digit_size + digit_position;
    end else if (digit_limb < digit_first) begin
      digit_group = digit_limb;
    end else begin
      digit_group = digit_limb - digit_size;
    end
  end
  assign last_unowned_digit = (digit_own == cfg.digits - 1'b1) ? cfg.digits - CountW'(2) :
      cfg.digits - 1'b1;
  assign digit_last_conversion = (cfg.digits == CountW'(1)) ?
      (digit_position == cfg.num_special - 1'b1) :
      (digit_position == total - 1'b1 && digit == last_unowned_digit);

  // The conversion tables die at the last read of the last keyed group. When
  // that group also makes the digits, the ModUp conversions of the last limb
  // can come after the final pass: with one buffer when the final run is longer
  // than one limb, and with two when it is longer than two.
  logic table_last_moddown;
  logic table_last_modup;

  assign table_last_modup = make_digits && (group == last_keyed_group) &&
      cfg.digits != CountW'(1) && passes_done && final_run;
  assign table_last_moddown = (group == last_keyed_group) && !(make_digits &&
      cfg.digits != CountW'(1) && cfg.num_q - run_first > (cfg.second_buffer ? CountW'(2) :
      CountW'(1)));

  // Rotation range and block loop
  logic [ LogNW+3:0] num_blocks;
  logic              last_block;
  logic              last_rotation;
  logic              first_rotation;
  logic              keyed;
  logic [CountW-1:0] rotation_end;
  logic [CountW-1:0] acc_index;
  logic              last_acc;
  logic              chain_add;

  assign num_blocks = (LogNW + 4)'(1) << cfg.log_blocks;
  assign last_block = (block == num_blocks - 1'b1);
  assign rotation_end = cfg.after ? group_first + group_count - 1'b1 : cfg.rotations - 1'b1;
  assign last_rotation = (rotation == rotation_end);
  assign first_rotation = cfg.after || (rotation == (special ? cfg.first_keyed : '0));
  assign keyed = (galois != GaloisW'(1));
  assign acc_index = cfg.after ? rotation - group_first : acc;
  assign last_acc = cfg.after || (acc == group_count - 1'b1);
  assign chain_add = (digit != '0) || (cfg.unit_weight && !first_rotation);
  // Operands
  logic [LogNW-1:0] log_rows;
  logic [LogNW-1:0] log_block_rows;
  logic [LimbRowW-1:0] block_first_row;
  logic [LimbRowW:0] block_num_rows;

  assign log_rows = cfg.log_slot_rows;
  assign log_block_rows = cfg.log_block_rows;
  assign block_first_row = LimbRowW'(block) << log_block_rows;
  assign block_num_rows = (LimbRowW + 1)'(1) << log_block_rows;

  function automatic operand_t ring_entry(
      input logic [SpadRowW-1:0] base, input logic [LogNW-1:0] log_entry_rows,
      input logic ring_set_index, input logic [CountW-1:0] entries,
      input logic [CountW-1:0] entry_index, input logic last_read);
    operand_t value;
    value = operand(
        RegRing + RegionW'(ring_set_index) * RegionW'(RingSetMax) + RegionW'(entry_index),
        base + ((SpadRowW'(ring_set_index) * SpadRowW'(entries) + SpadRowW'(entry_index))
                            << log_entry_rows),
        last_read
    );
    value.block = 1'b1;
    return value;
  endfunction

  operand_t             source_write;
  operand_t             source_read;
  operand_t             tmp_write;
  operand_t             tmp_read;
  operand_t             ntt_out_write;
  operand_t             ntt_out_read;
  operand_t             scratch_operand;
  operand_t             partial_up;
  operand_t             partial_down;
  operand_t             digit_operand;
  operand_t             digit_write;
  operand_t             c0_operand;
  operand_t             c1_operand;
  operand_t             d1_operand;
  operand_t             acc_operand;
  operand_t             temp_operand;
  operand_t             chain_operand;
  operand_t             store_operand;
  operand_t             key_entry;
  operand_t             weight_entry;
  logic     [SlotW-1:0] temp_slot;
  logic     [SlotW-1:0] down_slot;

  assign source_write = operand(
      RegSource + RegionW'(source_select),
      slot_row(
          base_row[PoolSource], log_rows, SlotW'(source_select)
      ),
      1'b0
  );
  assign source_read = operand(
      RegSource + RegionW'(source_select),
      slot_row(
          base_row[PoolSource], log_rows, SlotW'(source_select)
      ),
      1'b1
  );
  assign tmp_write = operand(RegTmp, base_row[PoolTmp], 1'b0);
  assign tmp_read = operand(RegTmp, base_row[PoolTmp], 1'b1);
  assign ntt_out_write = operand(RegNttOut, base_row[PoolNttOut], 1'b0);
  assign ntt_out_read = operand(RegNttOut, base_row[PoolNttOut], 1'b1);
  assign scratch_operand = operand(RegScratch, base_row[PoolScratch], 1'b1);
  assign partial_up = operand(RegPartialUp, base_row[PoolPartialUp], 1'b0);
  assign down_slot = (SlotW'(acc) * 2 + SlotW'(poly)) * SlotW'(cfg.down_targets) +
      SlotW'(state == StPass ? target : CountW'(limb - run_first));
  assign partial_down = operand(
      RegPartialDown, slot_row(base_row[PoolPartialDown], log_rows, down_slot), 1'b0
  );
  assign c0_operand = operand(RegC0, base_row[PoolC0], 1'b0);
  assign d1_operand = operand(RegD1, base_row[PoolD1], 1'b0);
  assign c1_operand = cfg.has_keyed ? operand(
      RegDigit + RegionW'({buffer, own_digit[1:0]}),
      slot_row(
          base_row[PoolDigit], log_rows, SlotW'(buffer) * SlotW'(cfg.digits) + SlotW'(own_digit)
      ),
      1'b0
  ) : operand(
      RegC1, base_row[PoolC1], 1'b0
  );
  assign digit_operand = operand(
      RegDigit + RegionW'({buffer, digit[1:0]}),
      slot_row(
          base_row[PoolDigit], log_rows, SlotW'(buffer) * SlotW'(cfg.digits) + SlotW'(digit)
      ),
      1'b0
  );
  assign digit_write = operand(
      RegDigit + RegionW'({digit_buffer, digit[1:0]}),
      slot_row(
          base_row[PoolDigit], log_rows, SlotW'(digit_buffer) * SlotW'(cfg.digits) + SlotW'(digit)
      ),
      1'b0
  );
  assign acc_operand = operand(
      RegAccQ + RegionW'(poly),
      slot_row(
          base_row[PoolAccQ],
          log_rows,
          SlotW'(poly) * SlotW'(cfg.group_size) + SlotW'(
                                        state == StFinish || state == StSpecialEnd ||
                                        state == StWeight ? acc : acc_index)
      ),
      1'b0
  );
  assign temp_slot = (cfg.log_blocks == '0) ? SlotW'({set, poly}) : SlotW'(poly);
  assign temp_operand = operand(
      RegTemp + RegionW'({set, poly}), slot_row(base_row[PoolTemp], log_rows, temp_slot), 1'b0
  );
  assign chain_operand = direct ? acc_operand : temp_operand;
  assign store_operand = operand(
      RegStore + RegionW'(store_select),
      slot_row(
          base_row[PoolStore], log_rows, SlotW'(store_select)
      ),
      1'b0
  );
  assign key_entry = ring_entry(
      base_row[PoolRing], log_block_rows, set, ring_set, {digit[CountW-2:0], poly}, 1'b1
  );
  assign weight_entry = ring_entry(
      base_row[PoolRing],
      log_block_rows,
      set,
      ring_set,
      (cfg.has_keyed ? cfg.digits << 1 : '0) + (cfg.after ? '0 : acc),
      poly
  );

  // Workspace limbs
  logic     [ WsLimbW-1:0] coef_limb;
  logic     [ WsLimbW-1:0] accp_limb;
  logic     [ WsLimbW-1:0] out_limb;
  logic     [ WsLimbW-1:0] parked_limb;
  logic     [  CountW-1:0] output_index;
  logic     [AxiAddrW-1:0] out_base;
  logic     [AxiAddrW-1:0] out_offset;
  logic                    input_from_copy;
  logic     [AxiAddrW-1:0] input_base;
  ws_ref_t                 load_ws;
  logic                    input_last;
  operand_t                input_source;
  operand_t                copy_source;

  assign output_index = (state == StWeight) ? acc : group_first + acc;
  assign coef_limb = WsLimbW'(digit_first) + WsLimbW'(index);
  assign accp_limb = (WsLimbW'(acc) * 2 + WsLimbW'(poly)) * WsLimbW'(cfg.num_special) +
      WsLimbW'(state == StPass ? index : position);
  assign out_limb = output_limb(output_index, poly, cfg.num_q, limb);
  assign parked_limb = digit_special ?
      WsLimbW'(digit_position) * WsLimbW'(cfg.digits) + WsLimbW'(digit) :
      WsLimbW'(cfg.num_special) * WsLimbW'(cfg.digits) +
      WsLimbW'(digit_limb) * WsLimbW'(cfg.digits - 1'b1) +
      WsLimbW'(digit > digit_own ? CountW'(digit - 1'b1) : digit);
  assign out_base = cfg.ct_out_addr + AxiAddrW'(HeaderBytes) + (poly ? cfg.out_poly_bytes : '0) +
      input_limb_offset;
  assign out_offset = addr_times(cfg.out_stride, output_index);
  assign input_from_copy = cfg.copy_input;
  assign input_base = cfg.mul ? cfg.ws_mul_addr : cfg.ct_in_addr + AxiAddrW'(HeaderBytes);

  // Loads of the input, from ct_in, the copy or the tensor object of a MUL
  always_comb begin
    load_ws = cfg.ws_in;
    load_ws.last_read = cfg.ws_in.last_read && input_last;
    if (cfg.mul) begin
      load_ws.valid = 1'b1;
      load_ws.region = RegWsMul;
      load_ws.last_read = input_last;
    end
  end
  assign input_source = ws_operand(load_ws, base_row[PoolC0]);
  assign copy_source = operand(
      RegWsCopy, base_row[PoolC0], last_group && limb == cfg.num_q - 1'b1 && step == 3'd1
  );

  always_comb begin
    if (cfg.mul) begin
      input_last = (state == StInputs) && last_group && limb == cfg.num_q - 1'b1 && step == 3'd2;
    end else if (cfg.copy_input) begin
      input_last = (state == StCopy) && index == cfg.num_q - 1'b1 &&
          (cfg.has_keyed || poly) && step == 3'd0;
    end else begin
      input_last = (state == StInputs) && last_group && limb == cfg.num_q - 1'b1 && step == 3'd1;
    end
  end
  // Decode of the current step
  assign decode.prime = prime;
  assign decode.limb = limb;
  assign decode.digit_prime = digit_prime;
  assign decode.digit_size = digit_size;
  assign decode.digit_group = digit_group;
  assign decode.digit_owned = digit_owned;
  assign decode.digit_last_conversion = digit_last_conversion;
  assign decode.make_digits = make_digits;
  assign decode.table_last_modup = table_last_modup;
  assign decode.table_last_moddown = table_last_moddown;
  assign decode.final_run = final_run;
  assign decode.run_count = run_count;
  assign decode.last_keyed_acc = last_keyed_acc;
  assign decode.acc_plain = acc_plain;
  assign decode.group_count = group_count;
  assign decode.last_group = last_group;
  assign decode.weight_loop = weight_loop;
  assign decode.group_last_keyed = group_last_keyed;
  assign decode.rotation_owned = rotation_owned;
  assign decode.first_rotation = first_rotation;
  assign decode.last_rotation = last_rotation;
  assign decode.last_block = last_block;
  assign decode.last_acc = last_acc;
  assign decode.chain_add = chain_add;
  assign decode.block_first_row = block_first_row;
  assign decode.block_num_rows = block_num_rows;
  assign decode.source_write = source_write;
  assign decode.source_read = source_read;
  assign decode.tmp_write = tmp_write;
  assign decode.tmp_read = tmp_read;
  assign decode.ntt_out_write = ntt_out_write;
  assign decode.ntt_out_read = ntt_out_read;
  assign decode.scratch_operand = scratch_operand;
  assign decode.partial_up = partial_up;
  assign decode.partial_down = partial_down;
  assign decode.digit_operand = digit_operand;
  assign decode.digit_write = digit_write;
  assign decode.c0_operand = c0_operand;
  assign decode.c1_operand = c1_operand;
  assign decode.d1_operand = d1_operand;
  assign decode.acc_operand = acc_operand;
  assign decode.temp_operand = temp_operand;
  assign decode.chain_operand = chain_operand;
  assign decode.store_operand = store_operand;
  assign decode.key_entry = key_entry;
  assign decode.weight_entry = weight_entry;
  assign decode.input_source = input_source;
  assign decode.copy_source = copy_source;
  assign decode.coef_limb = coef_limb;
  assign decode.accp_limb = accp_limb;
  assign decode.out_limb = out_limb;
  assign decode.parked_limb = parked_limb;
  assign decode.out_base = out_base;
  assign decode.out_offset = out_offset;
  assign decode.input_base = input_base;
  assign decode.input_from_copy = input_from_copy;

  // Position after the current one in the group's walk
  logic entering_q;

  assign entering_q = (position + 1'b1 == cfg.num_special);

  // Predicates for the loop control
  assign flags.special = special;
  assign flags.limb = limb;
  assign flags.last_position = last_position;
  assign flags.last_group = last_group;
  assign flags.weight_loop = weight_loop;
  assign flags.direct = direct;
  assign flags.group_count = group_count;
  assign flags.group_keyed = group_keyed;
  assign flags.acc_plain = acc_plain;
  assign flags.make_digits = make_digits;
  assign flags.park_digits = park_digits;
  assign flags.run_count = run_count;
  assign flags.digit_owned = digit_owned;
  assign flags.digit_size = digit_size;
  assign flags.last_block = last_block;
  assign flags.last_rotation = last_rotation;
  assign flags.keyed = keyed;
  assign flags.last_acc = last_acc;
  assign flags.entering_q = entering_q;
  assign flags.lookahead = cfg.second_buffer && (digit_position == position) && digit_next_needs;
  assign flags.next_digits = digit_next_needs && (!cfg.second_buffer || digit_position != position);
  assign flags.next_special = (position + 1'b1 < cfg.num_special);
  assign flags.num_blocks = num_blocks;

endmodule
