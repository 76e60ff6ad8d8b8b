// Loop control of the streamed key switch. One state machine walks the steps
// of each limb position (digits, inputs, ModDown passes, the rotation and block
// loop, the limb end and the weights after ModDown), and snk_ks_stream_group
// keeps the group and position counters that it steps. The directory entry of
// each rotation is read here.
module snk_ks_stream_loop
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Each step uses only part of the job shape, and the group control takes
    // the predicate of the first Q limb
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t      cfg,
    input stream_flags_t flags,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic start,
    output logic done,

    output logic                     dir_read,
    output logic       [DirIdxW-1:0] dir_index,
    input  dir_entry_t               dir_entry,

    input logic emit_valid,
    input logic emit_ready,

    // Group and position control
    output logic                run_start,
    output logic                digit_advance,
    input  logic [  CountW-1:0] group,
    input  logic [  CountW-1:0] group_first,
    input  logic [  CountW-1:0] run_first,
    input  logic [AxiAddrW-1:0] key_limb_offset,
    input  logic [AxiAddrW-1:0] weight_limb_offset,
    input  logic [AxiAddrW-1:0] input_limb_offset,
    input  logic [AxiAddrW-1:0] group_weight_base,
    input  logic [AxiAddrW-1:0] group_rot_offset,

    // Loop counters
    output stream_state_e                state,
    output logic          [  CountW-1:0] index,
    output logic          [  CountW-1:0] digit,
    output logic          [  CountW-1:0] acc,
    output logic          [  CountW-1:0] target,
    output logic                         poly,
    output logic          [         2:0] step,
    output logic                         source_select,
    output logic                         store_select,
    output logic          [  CountW-1:0] rotation,
    output logic          [   LogNW+3:0] block,
    output logic                         set,
    output logic          [ GaloisW-1:0] galois,
    output logic          [AxiAddrW-1:0] key_addr,
    output logic          [AxiAddrW-1:0] weight_addr,
    output logic          [AxiAddrW-1:0] load_addr
);

  logic                      fire;
  logic                      block_end;
  logic       [AxiAddrW-1:0] output_weight_base;
  logic       [AxiAddrW-1:0] rotation_offset;
  logic       [AxiAddrW-1:0] rotation_offset_next;
  logic       [AxiAddrW-1:0] rotation_weight_addr;
  logic       [AxiAddrW-1:0] group_weight_addr;
  logic       [AxiAddrW-1:0] output_weight_next;
  logic       [AxiAddrW-1:0] output_weight_addr_next;
  logic       [AxiAddrW-1:0] weight_rotation_next;
  logic                      fetched;
  dir_entry_t                entry_held;
  dir_entry_t                entry;
  logic       [AxiAddrW-1:0] input_base;
  logic                      relin;

  assign fire = emit_valid && emit_ready;

  // A MUL reads the tensor object in the workspace, which has no header, and its
  // one term is keyed although its Galois element is 1
  assign input_base = cfg.mul ? cfg.ws_mul_addr : cfg.ct_in_addr + AxiAddrW'(HeaderBytes);
  assign relin = cfg.mul;

  // Predicates of the builder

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

  // Steps of the group and position control
  logic digit_done;
  logic last_input;
  logic pass_start;

  assign digit_done = digit_owned ||
      (fire && (!make_digits || step == 3'd3 || (step == 3'd2 && !park_digits)));
  assign digit_advance = (state == StDigit && digit_done && digit == cfg.digits - 1'b1 &&
                          lookahead) || (state == StNext && next_digits);
  assign last_input = (step == (relin ? 3'd2 : 3'd1));

  // A keyed group starts a ModDown pass at its first Q limb and every T_d limbs after
  assign pass_start = group_keyed && (limb == '0 || limb == run_first + cfg.down_targets);
  assign run_start = (state == StInputs) && fire && last_input && pass_start;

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
      load_addr <= '0;
      rotation <= '0;
      rotation_offset <= '0;
      block <= '0;
      set <= 1'b0;
      galois <= GaloisW'(1);
      key_addr <= '0;
      weight_addr <= '0;
      output_weight_base <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        StIdle: begin
          if (start) begin
            index <= '0;
            step  <= '0;
            poly  <= 1'b0;
            state <= StGroupFind;
          end
        end

        // Groups that hold the first and the last keyed rotation
        StGroupFind: begin
          if (!cfg.after) begin
            index <= '0;
            load_addr <= input_base + cfg.out_poly_bytes;
            state <= cfg.has_keyed ? StTable : cfg.copy_input ? StCopy : StGroup;
            if (!cfg.has_keyed && cfg.copy_input) begin
              load_addr <= input_base;
            end
          end else if (group == cfg.groups - 1'b1) begin
            index <= '0;
            load_addr <= input_base + (cfg.has_keyed ? cfg.out_poly_bytes : '0);
            state <= cfg.has_keyed ? StTable : cfg.copy_input ? StCopy : StGroup;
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
          digit <= '0;
          index <= '0;
          acc   <= '0;
          poly  <= 1'b0;
          step  <= '0;
          state <= group_keyed ? StDigit : StInputs;
        end

        StDigit: begin
          if (digit_done) begin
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
            if (last_input) begin
              step <= '0;
              acc <= '0;
              poly <= 1'b0;
              index <= '0;
              target <= '0;
              rotation <= cfg.after ? group_first : '0;
              rotation_offset <= cfg.after ? group_rot_offset : '0;
              block <= '0;
              if (pass_start) begin
                state <= StPass;
              end else begin
                state <= StRotFetch;
              end
            end
          end
        end

        StPass: begin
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
                  weight_addr <= group_weight_addr;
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
                  weight_addr <= weight_rotation_next;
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
                output_weight_base <= output_weight_next;
                weight_addr <= output_weight_addr_next;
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
          step <= '0;
          acc <= '0;
          poly <= 1'b0;
          digit <= '0;
          index <= '0;
          rotation <= cfg.after ? group_first : '0;
          rotation_offset <= cfg.after ? group_rot_offset : '0;
          block <= '0;
          state <= next_special ? StRotFetch : StInputs;
          if (next_digits) begin
            state <= StDigit;
          end
          if (last_position) begin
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
  // StRotSetup is StRotFetch or the end of a block, and the one before a step
  // of the rotation holds it, so neither moves the rotation or the offsets.
  // rotation_offset is always the rotation times the weight stride.
  always_ff @(posedge clk) begin
    rotation_offset_next <= rotation_offset + cfg.weight_rot_stride;
    rotation_weight_addr <= group_weight_base + rotation_offset + AxiAddrW'(HeaderBytes) +
        weight_limb_offset;
  end

  // Weight addresses of the weights after ModDown, a cycle ahead in the same
  // way. Each step that reads one follows at least one cycle in which its
  // terms held.
  always_ff @(posedge clk) begin
    group_weight_addr <= cfg.weight_addr + group_rot_offset + AxiAddrW'(HeaderBytes) +
        input_limb_offset;
    output_weight_next <= output_weight_base + cfg.weight_out_stride;
    output_weight_addr_next <= output_weight_base + cfg.weight_out_stride +
        AxiAddrW'(HeaderBytes) + input_limb_offset;
    weight_rotation_next <= weight_addr + cfg.weight_rot_stride -
        AxiAddrW'(BlockBytes) * (AxiAddrW'(num_blocks) - 1'b1);
  end

  // A block ends after the last accumulator of its second polynomial. In a MUL
  // the d1 term ends a block of a Q limb.
  assign block_end = (state == StRotAcc && fire && poly && last_acc) ||
      (state == StRotZero && fire && poly && last_acc && (step != 3'd0 || !weight_loop)) ||
      (state == StRotChain && fire && poly && direct && digit == cfg.digits - 1'b1 &&
       (special || !relin)) || (state == StRotC0 && fire && poly);

endmodule
