// Streamed key-switch expander. Only the working set of the current limb sits
// in the scratchpad: c1 goes to coefficient form once into the workspace, each
// digit limb is accumulated one source limb at a time through the source ring,
// and the special accumulators go out to the workspace and come back through
// ModDown passes of T_d targets. The accumulators run in groups of J, and keys
// and weights arrive block by block through the block ring.
module snk_ks_stream
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
  import snk_ks_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Each step uses only part of the job shape
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [SpadRowW-1:0] base_row[NumPools],

    input  logic start,
    output logic done,

    output logic                     dir_read,
    output logic       [DirIdxW-1:0] dir_index,
    input  dir_entry_t               dir_entry,

    output logic  emit_valid,
    input  logic  emit_ready,
    output emit_t emit
);

  stream_state_e                state;
  logic          [  CountW-1:0] index;
  logic          [  CountW-1:0] digit;
  logic          [  CountW-1:0] acc;
  logic          [  CountW-1:0] target;
  logic                         poly;
  logic          [         2:0] step;
  logic                         source_select;
  logic                         store_select;
  logic                         fire;
  logic                         block_end;

  // Group, position and pass
  logic          [  CountW-1:0] group;
  logic          [  CountW-1:0] group_first;
  logic          [  CountW-1:0] first_keyed_group;
  logic          [  CountW-1:0] last_keyed_group;
  logic          [  CountW-1:0] position;
  logic          [  CountW-1:0] run_first;
  logic          [  CountW-1:0] own_digit;
  logic          [  CountW-1:0] own_offset;
  logic          [  CountW-1:0] digit_position;
  logic          [  CountW-1:0] digit_own;
  logic          [  CountW-1:0] digit_own_offset;
  logic                         position_count;
  logic                         passes_done;
  logic          [AxiAddrW-1:0] key_limb_offset;
  logic          [AxiAddrW-1:0] weight_limb_offset;
  logic          [AxiAddrW-1:0] input_limb_offset;
  logic          [AxiAddrW-1:0] load_addr;

  // Rotation loop
  logic          [  CountW-1:0] rotation;
  logic          [   LogNW+3:0] block;
  logic                         set;
  logic          [ GaloisW-1:0] galois;
  logic          [AxiAddrW-1:0] key_addr;
  logic          [AxiAddrW-1:0] weight_addr;
  logic          [AxiAddrW-1:0] group_weight_base;
  logic          [AxiAddrW-1:0] group_rot_offset;
  logic          [AxiAddrW-1:0] output_weight_base;
  logic          [AxiAddrW-1:0] rotation_offset;
  logic          [AxiAddrW-1:0] rotation_offset_next;
  logic          [AxiAddrW-1:0] rotation_weight_addr;
  logic          [AxiAddrW-1:0] key_limb_next;
  logic          [AxiAddrW-1:0] weight_limb_next;
  logic          [AxiAddrW-1:0] input_limb_next;
  logic                         fetched;
  dir_entry_t                   entry_held;
  dir_entry_t                   entry;
  logic          [AxiAddrW-1:0] input_base;
  logic                         relin;

  assign fire = emit_valid && emit_ready;

  // A MUL reads the tensor object in the workspace, which has no header, and its
  // one term is keyed although its Galois element is 1
  assign input_base = cfg.mul ? cfg.ws_mul_addr : cfg.ct_in_addr + AxiAddrW'(HeaderBytes);
  assign relin = cfg.mul;

  // Micro-ops of the loop, and its predicates
  stream_loop_t  loop;
  stream_flags_t flags;

  assign loop.state = state;
  assign loop.index = index;
  assign loop.digit = digit;
  assign loop.acc = acc;
  assign loop.target = target;
  assign loop.poly = poly;
  assign loop.step = step;
  assign loop.source_select = source_select;
  assign loop.store_select = store_select;
  assign loop.group = group;
  assign loop.group_first = group_first;
  assign loop.first_keyed_group = first_keyed_group;
  assign loop.last_keyed_group = last_keyed_group;
  assign loop.position = position;
  assign loop.run_first = run_first;
  assign loop.own_digit = own_digit;
  assign loop.digit_position = digit_position;
  assign loop.digit_own = digit_own;
  assign loop.position_count = position_count;
  assign loop.passes_done = passes_done;
  assign loop.rotation = rotation;
  assign loop.block = block;
  assign loop.set = set;
  assign loop.galois = galois;
  assign loop.key_addr = key_addr;
  assign loop.weight_addr = weight_addr;
  assign loop.load_addr = load_addr;
  assign loop.input_limb_offset = input_limb_offset;

  stream_decode_t decode;

  snk_ks_stream_decode u_decode (
      .cfg     (cfg),
      .base_row(base_row),
      .loop    (loop),
      .flags   (flags),
      .decode  (decode)
  );

  snk_ks_stream_uop u_uop (
      .cfg       (cfg),
      .loop      (loop),
      .decode    (decode),
      .base_row  (base_row),
      .emit_valid(emit_valid),
      .emit      (emit)
  );

  logic special;
  logic [CountW-1:0] limb;
  logic last_position;
  logic last_group;
  logic weight_loop;
  logic direct;
  logic [CountW-1:0] group_count;
  logic group_keyed;
  logic acc_plain;
  logic make_digits;
  logic park_digits;
  logic [CountW-1:0] run_count;
  logic digit_owned;
  logic [CountW-1:0] digit_size;
  logic last_block;
  logic last_rotation;
  logic keyed;
  logic last_acc;
  logic entering_q;
  logic lookahead;
  logic next_digits;
  logic next_special;
  logic [LogNW+3:0] num_blocks;

  assign special = flags.special;
  assign limb = flags.limb;
  assign last_position = flags.last_position;
  assign last_group = flags.last_group;
  assign weight_loop = flags.weight_loop;
  assign direct = flags.direct;
  assign group_count = flags.group_count;
  assign group_keyed = flags.group_keyed;
  assign acc_plain = flags.acc_plain;
  assign make_digits = flags.make_digits;
  assign park_digits = flags.park_digits;
  assign run_count = flags.run_count;
  assign digit_owned = flags.digit_owned;
  assign digit_size = flags.digit_size;
  assign last_block = flags.last_block;
  assign last_rotation = flags.last_rotation;
  assign keyed = flags.keyed;
  assign last_acc = flags.last_acc;
  assign entering_q = flags.entering_q;
  assign lookahead = flags.lookahead;
  assign next_digits = flags.next_digits;
  assign next_special = flags.next_special;
  assign num_blocks = flags.num_blocks;

  assign dir_read = (state == StRotFetch);
  assign dir_index = DirIdxW'(rotation);

  // The directory word is valid only in the cycle after its read
  assign entry = fetched ? dir_entry : entry_held;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetched <= 1'b0;
      entry_held <= '0;
    end else begin
      fetched <= (state == StRotFetch);
      if (state == StRotSetup) begin
        entry_held <= entry;
      end
    end
  end

  // Loop control
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= StIdle;
      index <= '0;
      digit <= '0;
      acc <= '0;
      target <= '0;
      poly <= 1'b0;
      step <= '0;
      source_select <= 1'b0;
      store_select <= 1'b0;
      group <= '0;
      group_first <= '0;
      first_keyed_group <= '0;
      last_keyed_group <= '0;
      position <= '0;
      run_first <= '0;
      own_digit <= '0;
      own_offset <= '0;
      digit_position <= '0;
      digit_own <= '0;
      digit_own_offset <= '0;
      position_count <= 1'b0;
      passes_done <= 1'b0;
      key_limb_offset <= '0;
      weight_limb_offset <= '0;
      input_limb_offset <= '0;
      load_addr <= '0;
      rotation <= '0;
      rotation_offset <= '0;
      block <= '0;
      set <= 1'b0;
      galois <= GaloisW'(1);
      key_addr <= '0;
      weight_addr <= '0;
      group_weight_base <= '0;
      group_rot_offset <= '0;
      output_weight_base <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        StIdle: begin
          if (start) begin
            index <= '0;
            step <= '0;
            poly <= 1'b0;
            group <= '0;
            group_first <= '0;
            first_keyed_group <= (cfg.has_keyed && !cfg.after) ? '0 : CountW'(MaxRotations);
            last_keyed_group <= '0;
            state <= StGroupFind;
          end
        end

        // Groups that hold the first and the last keyed rotation
        StGroupFind: begin
          if (!cfg.after) begin
            last_keyed_group <= cfg.groups - 1'b1;
            index <= '0;
            group_first <= '0;
            load_addr <= input_base + cfg.out_poly_bytes;
            state <= cfg.has_keyed ? StTable : cfg.copy_input ? StCopy : StGroup;
            if (!cfg.has_keyed && cfg.copy_input) begin
              load_addr <= input_base;
            end
          end else begin
            group <= group + 1'b1;
            group_first <= group_first + cfg.group_size;
            if (cfg.has_keyed && cfg.first_keyed >= group_first &&
                cfg.first_keyed < group_first + cfg.group_size && group <= first_keyed_group) begin
              first_keyed_group <= group;
            end
            if (cfg.has_keyed && cfg.last_keyed >= group_first &&
                cfg.last_keyed < group_first + cfg.group_size) begin
              last_keyed_group <= group;
            end
            if (group == cfg.groups - 1'b1) begin
              group <= '0;
              group_first <= '0;
              index <= '0;
              load_addr <= input_base + (cfg.has_keyed ? cfg.out_poly_bytes : '0);
              state <= cfg.has_keyed ? StTable : cfg.copy_input ? StCopy : StGroup;
            end
          end
        end

        // ModUp tables of the D digits, then the ModDown table
        StTable: begin
          if (fire) begin
            if (index == CountW'(TableModDown)) begin
              index <= '0;
              state <= StPrep;
            end else if (index == cfg.digits - 1'b1) begin
              index <= CountW'(TableModDown);
            end else begin
              index <= index + 1'b1;
            end
          end
        end

        StPrep: begin
          if (fire) begin
            step <= step + 1'b1;
            if (step == 3'd0) begin
              load_addr <= load_addr + cfg.limb_bytes;
              step <= cfg.copy_input ? 3'd1 : 3'd2;
            end
            if (step == 3'd2) begin
              source_select <= !source_select;
            end
            if (step == 3'd4) begin
              step  <= '0;
              index <= index + 1'b1;
              if (index == cfg.num_q - 1'b1) begin
                index <= '0;
                load_addr <= input_base;
                state <= cfg.copy_input ? StCopy : StGroup;
              end
            end
          end
        end

        StCopy: begin
          if (fire) begin
            step <= step + 1'b1;
            if (step == 3'd0) begin
              load_addr <= load_addr + cfg.limb_bytes;
            end else begin
              step  <= '0;
              index <= index + 1'b1;
              if (cfg.has_keyed) begin
                source_select <= !source_select;
              end
              if (index == cfg.num_q - 1'b1) begin
                index <= '0;
                poly  <= !poly;
                if (poly || cfg.has_keyed) begin
                  poly  <= 1'b0;
                  state <= StGroup;
                end
              end
            end
          end
        end

        // First position of a group: special limbs only when the group has a key
        StGroup: begin
          group_weight_base <= cfg.weight_addr + addr_times(cfg.weight_out_stride, group_first);
          group_rot_offset <= addr_times(cfg.weight_rot_stride, group_first);
          own_digit <= '0;
          own_offset <= '0;
          digit_own <= '0;
          digit_own_offset <= '0;
          digit_position <= group_keyed ? '0 : cfg.num_special;
          passes_done <= 1'b0;
          run_first <= '0;
          digit <= '0;
          index <= '0;
          acc <= '0;
          poly <= 1'b0;
          step <= '0;
          if (group_keyed) begin
            position <= '0;
            key_limb_offset <= cfg.key_special_offset;
            weight_limb_offset <= cfg.out_poly_bytes;
            input_limb_offset <= '0;
            state <= StDigit;
          end else begin
            position <= cfg.num_special;
            key_limb_offset <= '0;
            weight_limb_offset <= '0;
            input_limb_offset <= '0;
            state <= StInputs;
          end
        end

        StDigit: begin
          if (digit_owned || (fire && (!make_digits || step == 3'd3 ||
                                       (step == 3'd2 && !park_digits)))) begin
            step  <= '0;
            index <= '0;
            digit <= digit + 1'b1;
            if (digit == cfg.digits - 1'b1) begin
              digit <= '0;
              state <= special ? StRotFetch : StInputs;
              rotation <= cfg.after ? group_first : '0;
              rotation_offset <= cfg.after ? group_rot_offset : '0;
              block <= '0;
              if (lookahead) begin
                state <= StDigit;
                digit_position <= digit_position + 1'b1;
                if (digit_position >= cfg.num_special) begin
                  digit_own_offset <= digit_own_offset + 1'b1;
                  if (digit_own_offset == cfg.alpha - 1'b1) begin
                    digit_own_offset <= '0;
                    digit_own <= digit_own + 1'b1;
                  end
                end
              end
            end
          end else if (fire) begin
            case (step)
              3'd0: step <= 3'd1;
              3'd1: begin
                source_select <= !source_select;
                index <= index + 1'b1;
                step <= 3'd0;
                if (index == digit_size - 1'b1) begin
                  step <= 3'd2;
                end
              end
              default: step <= step + 1'b1;
            endcase
          end
        end

        // c0 and c1, then d1 in a MUL
        StInputs: begin
          if (fire) begin
            step <= step + 1'b1;
            if (step == (relin ? 3'd2 : 3'd1)) begin
              step <= '0;
              acc <= '0;
              poly <= 1'b0;
              index <= '0;
              target <= '0;
              rotation <= cfg.after ? group_first : '0;
              rotation_offset <= cfg.after ? group_rot_offset : '0;
              block <= '0;
              if (group_keyed && (limb == '0 || limb == run_first + cfg.down_targets)) begin
                run_first <= limb;
                state <= StPass;
              end else begin
                state <= StRotFetch;
              end
            end
          end
        end

        StPass: begin
          passes_done <= 1'b1;
          if (acc_plain || (fire && step != 3'd0 && target == run_count - 1'b1)) begin
            step   <= '0;
            target <= '0;
            if (!acc_plain) begin
              source_select <= !source_select;
            end
            index <= index + 1'b1;
            if (index == cfg.num_special - 1'b1 || acc_plain) begin
              index <= '0;
              poly  <= !poly;
              if (poly || acc_plain) begin
                poly <= 1'b0;
                acc  <= acc + 1'b1;
                if (acc == group_count - 1'b1) begin
                  acc   <= '0;
                  state <= StRotFetch;
                end
              end
            end
          end else if (fire) begin
            if (step == 3'd0) begin
              step <= 3'd1;
            end else begin
              target <= target + 1'b1;
            end
          end
        end

        StRotFetch: state <= StRotSetup;

        // A rotation by 0 adds nothing to a special limb and is skipped
        StRotSetup: begin
          galois <= entry.galois;
          digit <= '0;
          poly <= 1'b0;
          acc <= '0;
          step <= '0;
          key_addr <= entry.key_addr + AxiAddrW'(HeaderBytes) + key_limb_offset +
              AxiAddrW'(block) * AxiAddrW'(BlockBytes);
          weight_addr <= rotation_weight_addr + AxiAddrW'(block) * AxiAddrW'(BlockBytes);
          if (entry.galois == GaloisW'(1) && special && !relin) begin
            if (last_rotation) begin
              state <= StSpecialEnd;
            end else begin
              state <= StRotFetch;
              rotation <= rotation + 1'b1;
              rotation_offset <= rotation_offset_next;
            end
          end else if (entry.galois != GaloisW'(1) || relin) begin
            state <= StRotKey;
          end else begin
            state <= weight_loop ? StRotWeight : StRotZero;
          end
        end

        StRotKey: begin
          if (fire) begin
            key_addr <= key_addr + cfg.key_stride;
            poly <= !poly;
            if (poly) begin
              digit <= digit + 1'b1;
              if (digit == cfg.digits - 1'b1) begin
                digit <= '0;
                state <= weight_loop ? StRotWeight : StRotChain;
              end
            end
          end
        end

        StRotWeight: begin
          if (fire) begin
            weight_addr <= weight_addr + cfg.weight_out_stride;
            acc <= acc + 1'b1;
            if (acc == group_count - 1'b1) begin
              acc   <= '0;
              state <= keyed ? StRotChain : StRotZero;
            end
          end
        end

        StRotChain: begin
          if (fire) begin
            digit <= digit + 1'b1;
            if (digit == cfg.digits - 1'b1) begin
              digit <= '0;
              if ((!poly || relin) && !special) begin
                state <= StRotC0;
              end else if (direct) begin
                poly  <= 1'b1;
                state <= StRotChain;
              end else begin
                state <= StRotAcc;
              end
            end
          end
        end

        StRotC0: begin
          if (fire) begin
            if (direct) begin
              poly  <= 1'b1;
              state <= StRotChain;
            end else begin
              state <= StRotAcc;
            end
          end
        end

        StRotAcc: begin
          if (fire) begin
            acc <= acc + 1'b1;
            if (last_acc) begin
              acc   <= '0;
              poly  <= 1'b1;
              state <= StRotChain;
            end
          end
        end

        StRotZero: begin
          if (fire) begin
            step <= (weight_loop && step == 3'd0) ? 3'd1 : 3'd0;
            if (!weight_loop || step != 3'd0) begin
              if (last_acc) begin
                acc  <= '0;
                poly <= 1'b1;
              end else begin
                acc <= acc + 1'b1;
              end
            end
          end
        end

        StSpecialEnd: begin
          if (acc_plain || (fire && step == 3'd2)) begin
            step <= '0;
            poly <= !poly;
            if (poly || acc_plain) begin
              poly <= 1'b0;
              acc  <= acc + 1'b1;
              if (acc == group_count - 1'b1) begin
                acc   <= '0;
                state <= StNext;
              end
            end
          end else if (fire) begin
            step <= step + 1'b1;
          end
        end

        StFinish: begin
          if (acc_plain && step == 3'd0) begin
            step <= 3'd1;
          end else if (fire || (cfg.after && step == 3'd2)) begin
            step <= step + 1'b1;
            if (step == 3'd2 || (step == 3'd1 && cfg.after)) begin
              step <= '0;
              if (!cfg.after) begin
                store_select <= !store_select;
              end
              poly <= !poly;
              if (poly) begin
                poly <= 1'b0;
                acc  <= acc + 1'b1;
                if (acc == group_count - 1'b1) begin
                  acc <= '0;
                  store_select <= 1'b0;
                  state <= cfg.after ? StWeight : StNext;
                  rotation <= group_first;
                  rotation_offset <= group_rot_offset;
                  block <= '0;
                  output_weight_base <= cfg.weight_addr + group_rot_offset;
                  weight_addr <= cfg.weight_addr + group_rot_offset + AxiAddrW'(HeaderBytes) +
                      input_limb_offset;
                end
              end
            end
          end
        end

        // Steps: load both partial sums, then each rotation and block with its
        // weight, then store both polynomials
        StWeight: begin
          if (group == '0 && step <= 3'd1) begin
            step <= 3'd2;
          end else if (fire) begin
            case (step)
              3'd0: begin
                step <= 3'd1;
                poly <= 1'b1;
                store_select <= 1'b1;
              end
              3'd1: begin
                step <= 3'd2;
                poly <= 1'b0;
                store_select <= 1'b0;
              end
              3'd2: begin
                step <= 3'd3;
                poly <= 1'b0;
                store_select <= 1'b0;
              end
              3'd3: begin
                step <= 3'd4;
                poly <= 1'b1;
                store_select <= 1'b1;
              end
              3'd4: begin
                poly <= 1'b0;
                store_select <= 1'b0;
                set <= !set;
                weight_addr <= weight_addr + AxiAddrW'(BlockBytes);
                step <= 3'd2;
                block <= block + 1'b1;
                if (last_block) begin
                  block <= '0;
                  rotation <= rotation + 1'b1;
                  rotation_offset <= rotation_offset_next;
                  weight_addr <= weight_addr + cfg.weight_rot_stride - AxiAddrW'(
                      BlockBytes) * (AxiAddrW'(num_blocks) - 1'b1);
                  if (last_rotation) begin
                    rotation <= group_first;
                    rotation_offset <= group_rot_offset;
                    step <= 3'd5;
                  end
                end
              end
              3'd5: begin
                step <= 3'd6;
                poly <= 1'b1;
                store_select <= 1'b1;
              end
              default: begin
                step <= '0;
                poly <= 1'b0;
                store_select <= 1'b0;
                acc <= acc + 1'b1;
                output_weight_base <= output_weight_base + cfg.weight_out_stride;
                weight_addr <= output_weight_base + cfg.weight_out_stride +
                    AxiAddrW'(HeaderBytes) + input_limb_offset;
                if (acc == cfg.outputs - 1'b1) begin
                  acc   <= '0;
                  state <= StNext;
                end
              end
            endcase
          end
        end

        // Next position of the group, then the next group
        StNext: begin
          step  <= '0;
          acc   <= '0;
          poly  <= 1'b0;
          digit <= '0;
          index <= '0;
          if (!special) begin
            own_offset <= own_offset + 1'b1;
            if (own_offset == cfg.alpha - 1'b1) begin
              own_offset <= '0;
              own_digit  <= own_digit + 1'b1;
            end
          end
          position <= position + 1'b1;
          if (entering_q) begin
            key_limb_offset <= '0;
            weight_limb_offset <= '0;
            input_limb_offset <= '0;
          end else begin
            key_limb_offset <= key_limb_next;
            weight_limb_offset <= weight_limb_next;
            if (!special) begin
              input_limb_offset <= input_limb_next;
            end
          end
          position_count <= !position_count;
          rotation <= cfg.after ? group_first : '0;
          rotation_offset <= cfg.after ? group_rot_offset : '0;
          block <= '0;
          state <= next_special ? StRotFetch : StInputs;
          if (next_digits) begin
            state <= StDigit;
            digit_position <= digit_position + 1'b1;
            if (digit_position >= cfg.num_special) begin
              digit_own_offset <= digit_own_offset + 1'b1;
              if (digit_own_offset == cfg.alpha - 1'b1) begin
                digit_own_offset <= '0;
                digit_own <= digit_own + 1'b1;
              end
            end
          end
          if (last_position) begin
            group <= group + 1'b1;
            group_first <= group_first + cfg.group_size;
            state <= StGroup;
            if (last_group) begin
              state <= StIdle;
              done  <= 1'b1;
            end
          end
        end

        default: state <= StIdle;
      endcase

      // Next block, then the next rotation, with the ring set alternating
      if (block_end) begin
        set   <= !set;
        state <= StRotSetup;
        if (last_block) begin
          state <= StRotFetch;
          block <= '0;
          rotation <= rotation + 1'b1;
          rotation_offset <= rotation_offset_next;
          if (last_rotation) begin
            acc   <= '0;
            poly  <= 1'b0;
            step  <= '0;
            state <= special ? StSpecialEnd : StFinish;
          end
        end else begin
          block <= block + 1'b1;
        end
      end
    end
  end

  // Sums a cycle ahead of the state that reads them. The cycle before
  // StRotSetup is StRotFetch or the end of a block, the one before StNext ends a
  // position, and the one before a step of the rotation holds it, so none of
  // them moves the rotation or the offsets. rotation_offset is always the
  // rotation times the weight stride.
  always_ff @(posedge clk) begin
    rotation_offset_next <= rotation_offset + cfg.weight_rot_stride;
    rotation_weight_addr <= group_weight_base + rotation_offset + AxiAddrW'(HeaderBytes) +
        weight_limb_offset;
    key_limb_next <= key_limb_offset + cfg.limb_bytes;
    weight_limb_next <= weight_limb_offset + cfg.limb_bytes;
    input_limb_next <= input_limb_offset + cfg.limb_bytes;
  end

  // A block ends after the last accumulator of its second polynomial. In a MUL
  // the d1 term ends a block of a Q limb.
  assign block_end = (state == StRotAcc && fire && poly && last_acc) ||
      (state == StRotZero && fire && poly && last_acc && (step != 3'd0 || !weight_loop)) ||
      (state == StRotChain && fire && poly && direct && digit == cfg.digits - 1'b1 &&
       (special || !relin)) || (state == StRotC0 && fire && poly);

endmodule
