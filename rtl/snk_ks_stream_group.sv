// Group and position control of the streamed key switch. It finds the groups
// that hold the first and last keyed rotation, then walks the groups of J
// accumulators and the limb positions of each group, with the digit being
// made, the ModDown run and the per-limb offsets of keys, weights and input.
// The loop control of snk_ks_stream gives the state and its step events.
module snk_ks_stream_group
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Each step uses only part of the job shape and the loop predicates
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t      cfg,
    input stream_flags_t flags,
    /* verilator lint_on UNUSEDSIGNAL */

    // Loop control of snk_ks_stream
    input stream_state_e state,
    input logic          start,
    input logic          digit_advance,
    input logic          run_start,

    output logic [  CountW-1:0] group,
    output logic [  CountW-1:0] group_first,
    output logic [  CountW-1:0] first_keyed_group,
    output logic [  CountW-1:0] last_keyed_group,
    output logic [  CountW-1:0] position,
    output logic [  CountW-1:0] run_first,
    output logic [  CountW-1:0] own_digit,
    output logic [  CountW-1:0] digit_position,
    output logic [  CountW-1:0] digit_own,
    output logic                position_count,
    output logic                passes_done,
    output logic [AxiAddrW-1:0] key_limb_offset,
    output logic [AxiAddrW-1:0] weight_limb_offset,
    output logic [AxiAddrW-1:0] input_limb_offset,
    output logic [AxiAddrW-1:0] group_weight_base,
    output logic [AxiAddrW-1:0] group_rot_offset
);

  logic [  CountW-1:0] own_offset;
  logic [  CountW-1:0] digit_own_offset;
  logic [AxiAddrW-1:0] key_limb_next;
  logic [AxiAddrW-1:0] weight_limb_next;
  logic [AxiAddrW-1:0] input_limb_next;
  logic [AxiAddrW-1:0] weight_step_low;
  logic [AxiAddrW-1:0] weight_step_high;
  logic [AxiAddrW-1:0] rot_step_low;
  logic [AxiAddrW-1:0] rot_step_high;
  logic [AxiAddrW-1:0] group_weight_step;
  logic [AxiAddrW-1:0] group_rot_step;
  logic [AxiAddrW-1:0] group_first_weight;
  logic [AxiAddrW-1:0] group_first_rot;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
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
      group_weight_base <= '0;
      group_rot_offset <= '0;
      group_first_weight <= '0;
      group_first_rot <= '0;
    end else begin
      case (state)
        StIdle: begin
          if (start) begin
            group <= '0;
            group_first <= '0;
            group_first_weight <= cfg.weight_addr;
            group_first_rot <= '0;
            first_keyed_group <= (cfg.has_keyed && !cfg.after) ? '0 : CountW'(MaxRotations);
            last_keyed_group <= '0;
          end
        end

        // Groups that hold the first and the last keyed rotation
        StGroupFind: begin
          if (!cfg.after) begin
            last_keyed_group <= cfg.groups - 1'b1;
            group_first <= '0;
            group_first_weight <= cfg.weight_addr;
            group_first_rot <= '0;
          end else begin
            group <= group + 1'b1;
            group_first <= group_first + cfg.group_size;
            group_first_weight <= group_first_weight + group_weight_step;
            group_first_rot <= group_first_rot + group_rot_step;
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
              group_first_weight <= cfg.weight_addr;
              group_first_rot <= '0;
            end
          end
        end

        // First position of a group: special limbs only when the group has a key
        StGroup: begin
          group_weight_base <= group_first_weight;
          group_rot_offset <= group_first_rot;
          own_digit <= '0;
          own_offset <= '0;
          digit_own <= '0;
          digit_own_offset <= '0;
          digit_position <= flags.group_keyed ? '0 : cfg.num_special;
          passes_done <= 1'b0;
          run_first <= '0;
          if (flags.group_keyed) begin
            position <= '0;
            key_limb_offset <= cfg.key_special_offset;
            weight_limb_offset <= cfg.out_poly_bytes;
            input_limb_offset <= '0;
          end else begin
            position <= cfg.num_special;
            key_limb_offset <= '0;
            weight_limb_offset <= '0;
            input_limb_offset <= '0;
          end
        end

        StInputs: begin
          if (run_start) begin
            run_first <= flags.limb;
          end
        end

        StPass: passes_done <= 1'b1;

        // Next position of the group, then the next group
        StNext: begin
          if (!flags.special) begin
            own_offset <= own_offset + 1'b1;
            if (own_offset == cfg.alpha - 1'b1) begin
              own_offset <= '0;
              own_digit  <= own_digit + 1'b1;
            end
          end
          position <= position + 1'b1;
          if (flags.entering_q) begin
            key_limb_offset <= '0;
            weight_limb_offset <= '0;
            input_limb_offset <= '0;
          end else begin
            key_limb_offset <= key_limb_next;
            weight_limb_offset <= weight_limb_next;
            if (!flags.special) begin
              input_limb_offset <= input_limb_next;
            end
          end
          position_count <= !position_count;
          if (flags.last_position) begin
            group <= group + 1'b1;
            group_first <= group_first + cfg.group_size;
            group_first_weight <= group_first_weight + group_weight_step;
            group_first_rot <= group_first_rot + group_rot_step;
          end
        end

        default: ;
      endcase

      // Digits of the next position, made ahead with the second buffer
      if (digit_advance) begin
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
  end

  // Offsets of the next limb, a cycle ahead of StNext. The cycle before StNext
  // ends a position and moves no offset.
  always_ff @(posedge clk) begin
    key_limb_next <= key_limb_offset + cfg.limb_bytes;
    weight_limb_next <= weight_limb_offset + cfg.limb_bytes;
    input_limb_next <= input_limb_offset + cfg.limb_bytes;
  end

  // The weight address and rotation offset of group_first step with it, so no
  // product of group_first is taken on the way to StGroup. The steps come
  // from call fields that have settled at least three cycles before start,
  // and each product takes two cycles, as two halves of J and then their sum.
  always_ff @(posedge clk) begin
    weight_step_low <= addr_times(cfg.weight_out_stride, CountW'(cfg.group_size[2:0]));
    weight_step_high <= addr_times(cfg.weight_out_stride, {cfg.group_size[CountW-1:3], 3'b000});
    rot_step_low <= addr_times(cfg.weight_rot_stride, CountW'(cfg.group_size[2:0]));
    rot_step_high <= addr_times(cfg.weight_rot_stride, {cfg.group_size[CountW-1:3], 3'b000});
    group_weight_step <= weight_step_low + weight_step_high;
    group_rot_step <= rot_step_low + rot_step_high;
  end

endmodule
