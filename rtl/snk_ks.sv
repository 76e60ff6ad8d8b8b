// Hoisted key-switch expander. We load the conversion tables and the input
// ciphertext (for a MUL, the two inputs, making their tensor product limb by
// limb), take c1 to coefficient form once (scaled by the digit hat inverses), and
// then walk the extended basis limb by limb, special limbs first.
// The digit limbs of the next limb are made before the rotations of the current
// one, so the NTT and the base converter work ahead of the key stream. Each Q
// limb is finished by ModDown as soon as its accumulators are complete.
module snk_ks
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

    output logic                     dir_read,
    output logic       [DirIdxW-1:0] dir_index,
    input  dir_entry_t               dir_entry,

    output logic  emit_valid,
    input  logic  emit_ready,
    output emit_t emit
);

  ks_state_e                state;
  logic      [  CountW-1:0] position;
  logic      [  CountW-1:0] digit_position;
  logic      [  CountW-1:0] index;
  logic      [  CountW-1:0] digit;
  logic      [  CountW-1:0] output_index;
  logic                     poly;
  logic      [         2:0] step;
  logic                     tmp_select;
  logic                     ntt_out_select;
  logic                     store_select;
  logic      [AxiAddrW-1:0] load_addr;
  logic      [AxiAddrW-1:0] load_b_addr;
  logic      [AxiAddrW-1:0] store_addr;
  logic      [AxiAddrW-1:0] next_output_step;
  logic      [AxiAddrW-1:0] limb_offset;
  logic      [AxiAddrW-1:0] weight_limb_offset;
  logic      [  CountW-1:0] own_digit;
  logic      [  CountW-1:0] own_offset;
  logic      [  CountW-1:0] own_digit_buffer   [2];
  logic                     weight_select;
  logic      [AxiAddrW-1:0] weight_obj_addr;
  logic                     digit_special;
  logic                     digit_buffer;
  logic                     digit_owned;
  logic                     staged;
  logic                     stage_last;
  logic                     staging;

  logic      [  CountW-1:0] total;
  logic      [  CountW-1:0] first_position;
  logic                     fire;
  logic                     rot_start;
  logic                     rot_done;
  logic                     rot_valid;
  emit_t                    rot_emit;
  emit_t                    own_emit;
  logic                     own_valid;

  // Limb positions: special limbs 0..k-1, then Q limbs
  function automatic logic [PrimeIdxW-1:0] position_prime(input logic [CountW-1:0] pos,
                                                          input logic [CountW-1:0] num_special,
                                                          input logic [CountW-1:0] num_q_top);
    return (pos < num_special) ? PrimeIdxW'(num_q_top + pos) : PrimeIdxW'(pos - num_special);
  endfunction


  assign total = cfg.num_special + cfg.num_q;
  assign first_position = cfg.has_keyed ? '0 : cfg.num_special;
  assign fire = emit_valid && emit_ready;

  // Current limb
  logic                 special;
  logic [PrimeIdxW-1:0] prime;
  logic [   CountW-1:0] limb;
  logic                 buffer;
  logic                 last_position;
  logic                 last_output;
  logic                 last_inner;
  logic                 last_conversion;
  logic                 plain_output;


  assign special = (position < cfg.num_special);
  assign prime = position_prime(position, cfg.num_special, cfg.num_q_top);
  assign limb = special ? position : position - cfg.num_special;
  assign buffer = position[0];
  assign last_position = (position == total - 1'b1);
  assign last_output = (output_index == cfg.outputs - 1'b1);
  assign last_inner = (output_index == cfg.inner_outputs - 1'b1);

  // A rotation by 0 finished on its own has no special part to convert
  assign plain_output = !cfg.has_keyed || (cfg.after && !cfg.keyed_mask[DirIdxW'(output_index)]);
  assign last_conversion = cfg.after ? (output_index == cfg.last_keyed) : last_inner;



  // Micro-ops of the limb loop
  snk_ks_uop u_uop (
      .cfg            (cfg),
      .base_row       (base_row),
      .state          (state),
      .digit_position (digit_position),
      .own_digit      (own_digit),
      .index          (index),
      .digit          (digit),
      .output_index   (output_index),
      .poly           (poly),
      .step           (step),
      .tmp_select     (tmp_select),
      .ntt_out_select (ntt_out_select),
      .store_select   (store_select),
      .weight_select  (weight_select),
      .load_addr      (load_addr),
      .load_b_addr    (load_b_addr),
      .store_addr     (store_addr),
      .limb_offset    (limb_offset),
      .weight_obj_addr(weight_obj_addr),
      .prime          (prime),
      .limb           (limb),
      .buffer         (buffer),
      .last_position  (last_position),
      .last_output    (last_output),
      .last_inner     (last_inner),
      .last_conversion(last_conversion),
      .plain_output   (plain_output),
      .staged         (staged),
      .digit_special  (digit_special),
      .digit_buffer   (digit_buffer),
      .digit_owned    (digit_owned),
      .stage_last     (stage_last),
      .emit_valid     (own_valid),
      .emit           (own_emit)
  );

  // Rotations of one limb
  snk_ks_rot u_rot (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .cfg               (cfg),
      .base_row          (base_row),
      .start             (rot_start),
      .prime             (prime),
      .limb              (limb),
      .special           (special),
      .own_digit         (own_digit_buffer[buffer]),
      .buffer            (buffer),
      .last_limb         (last_position),
      .key_limb_offset   (limb_offset),
      .weight_limb_offset(weight_limb_offset),
      .done              (rot_done),
      .dir_read          (dir_read),
      .dir_index         (dir_index),
      .dir_entry         (dir_entry),
      .emit_valid        (rot_valid),
      .emit_ready        (emit_ready),
      .emit              (rot_emit)
  );

  assign rot_start = (state == KsRotStart);
  assign emit_valid = (state == KsRot) ? rot_valid : own_valid;
  assign emit = (state == KsRot) ? rot_emit : own_emit;

  // Loop control
  logic digit_step_done;
  logic finish_last_step;

  logic weight_output_done;
  logic limb_done;
  logic prep_last_step;
  logic tensor_last_step;
  logic keep_out;
  logic spill_output_done;

  assign digit_step_done = digit_owned || (fire && step == 3'd1);
  assign prep_last_step = cfg.spill ? (step == 3'd2) : (step == 3'd1);
  assign tensor_last_step = (step == 3'd5);
  assign spill_output_done = plain_output || (fire && step == 3'd2 && poly);

  // A conversion of spilled limbs first loads them into the staging slots
  assign staging = cfg.spill && !staged && step == 3'd0 &&
      ((state == KsDigit && !digit_owned) || (state == KsFinish && !plain_output));
  assign keep_out = cfg.rescale && !cfg.spill_out;
  assign finish_last_step = (cfg.after || keep_out) ? (step == 3'd2) : (step == 3'd3);
  assign weight_output_done = fire && (keep_out ?
      (step == 3'd2 && index == cfg.rotations - 1'b1) : (step == 3'd4));
  assign limb_done = (state == KsFinish && fire && finish_last_step && poly && last_inner &&
                      !cfg.after) || (state == KsWeight && weight_output_done && last_output);

  // Step from the second polynomial of one output to the first of the next,
  // registered from call fields that settle long before the first store
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_output_step <= '0;
    end else begin
      next_output_step <= cfg.out_stride - cfg.out_poly_bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= KsIdle;
      position <= '0;
      digit_position <= '0;
      index <= '0;
      digit <= '0;
      output_index <= '0;
      poly <= 1'b0;
      step <= '0;
      tmp_select <= 1'b0;
      ntt_out_select <= 1'b0;
      store_select <= 1'b0;
      load_addr <= '0;
      load_b_addr <= '0;
      store_addr <= '0;
      limb_offset <= '0;
      weight_limb_offset <= '0;
      weight_select <= 1'b0;
      weight_obj_addr <= '0;
      own_digit <= '0;
      own_offset <= '0;
      own_digit_buffer[0] <= '0;
      own_digit_buffer[1] <= '0;
      staged <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;

      // Staging loads, counted in index
      if (staging && fire) begin
        index <= index + 1'b1;
        if (stage_last) begin
          index  <= '0;
          staged <= 1'b1;
        end
      end
      if (fire && staged && step == 3'd0) begin
        staged <= 1'b0;
      end

      case (state)
        KsIdle: begin
          if (start) begin
            index <= '0;
            poly <= 1'b0;
            step <= '0;
            load_addr <= cfg.ct_in_addr + AxiAddrW'(HeaderBytes);
            load_b_addr <= cfg.ct_b_addr + AxiAddrW'(HeaderBytes);
            position <= first_position;
            digit_position <= first_position;
            state <= cfg.has_keyed ? KsLoadTable : KsLoadCt;
          end
        end

        // ModUp tables of the D digits, then the ModDown table
        KsLoadTable: begin
          if (fire) begin
            if (index == CountW'(TableModDown)) begin
              index <= '0;
              state <= KsLoadCt;
            end else if (index == cfg.digits - 1'b1) begin
              index <= CountW'(TableModDown);
            end else begin
              index <= index + 1'b1;
            end
          end
        end

        // A MUL loads the four inputs of one Q limb and makes its tensor step
        KsLoadCt: begin
          if (cfg.mul) begin
            if (fire) begin
              step <= step + 1'b1;
              if (step == 3'd1 && cfg.square) begin
                step <= 3'd4;
              end
              if (tensor_last_step) begin
                step <= '0;
                load_addr <= load_addr + cfg.limb_bytes;
                load_b_addr <= load_b_addr + cfg.limb_bytes;
                limb_offset <= cfg.key_special_offset;
                weight_limb_offset <= cfg.out_poly_bytes;
                state <= KsPrep;
              end
            end
          end else if (fire) begin
            load_addr <= load_addr + cfg.limb_bytes;
            index <= index + 1'b1;
            if (index == cfg.num_q - 1'b1) begin
              index <= '0;
              poly  <= 1'b1;
              if (poly) begin
                poly <= 1'b0;
                position <= first_position;
                digit_position <= first_position;
                limb_offset <= cfg.has_keyed ? cfg.key_special_offset : '0;
                weight_limb_offset <= cfg.has_keyed ? cfg.out_poly_bytes : '0;
                state <= cfg.has_keyed ? KsPrep : KsRotStart;
              end
            end
          end
        end

        KsPrep: begin
          if (fire) begin
            step <= step + 1'b1;
            if (step == 3'd1) begin
              tmp_select <= !tmp_select;
            end
            if (step == 3'd2) begin
              ntt_out_select <= !ntt_out_select;
            end
            if (prep_last_step) begin
              step <= '0;
              index <= index + 1'b1;
              if (index == cfg.num_q - 1'b1) begin
                index <= '0;
                digit <= '0;
                own_digit <= '0;
                own_offset <= '0;
                state <= KsDigit;
              end else if (cfg.mul) begin
                state <= KsLoadCt;
              end
            end
          end
        end

        KsDigit: begin
          if (fire && step == 3'd0 && !staging) begin
            step <= 3'd1;
          end
          if (digit_step_done) begin
            step <= '0;
            if (!digit_owned) begin
              tmp_select <= !tmp_select;
            end
            digit <= digit + 1'b1;
            if (digit == cfg.digits - 1'b1) begin
              digit <= '0;
              own_digit_buffer[digit_buffer] <= own_digit;

              // Q limb owner of the next digit position
              if (!digit_special) begin
                own_offset <= own_offset + 1'b1;
                if (own_offset == cfg.alpha - 1'b1) begin
                  own_offset <= '0;
                  own_digit  <= own_digit + 1'b1;
                end
              end
              if (digit_position == position && position != total - 1'b1) begin
                digit_position <= digit_position + 1'b1;
              end else begin
                state <= KsRotStart;
              end
            end
          end
        end

        KsRotStart: state <= KsRot;

        KsRot: begin
          if (rot_done) begin
            index <= '0;
            output_index <= '0;
            poly <= 1'b0;
            step <= '0;
            store_addr <= cfg.ct_out_addr + AxiAddrW'(HeaderBytes) + limb_offset;
            if (special) begin
              if (cfg.spill) begin
                state <= KsSpill;
              end else if (position == cfg.num_special - 1'b1) begin
                state <= KsModDownPrep;
              end else begin
                state <= KsDigit;
                position <= position + 1'b1;
                digit_position <= digit_position + 1'b1;
                limb_offset <= limb_offset + cfg.limb_bytes;
                weight_limb_offset <= weight_limb_offset + cfg.limb_bytes;
              end
            end else begin
              state <= KsFinish;
            end
          end
        end

        KsModDownPrep: begin
          if (plain_output) begin
            step <= '0;
            index <= '0;
            poly <= 1'b0;
            output_index <= output_index + 1'b1;
            if (last_inner) begin
              output_index <= '0;
              position <= position + 1'b1;
              limb_offset <= '0;
              weight_limb_offset <= '0;
              if (position + CountW'(2) < total) begin
                digit_position <= digit_position + 1'b1;
                state <= KsDigit;
              end else begin
                state <= KsRotStart;
              end
            end
          end else if (fire) begin
            step <= step + 1'b1;
            if (step == 3'd1) begin
              step <= '0;
              tmp_select <= !tmp_select;
              index <= index + 1'b1;
              if (index == cfg.num_special - 1'b1) begin
                index <= '0;
                poly  <= !poly;
                if (poly) begin
                  output_index <= output_index + 1'b1;
                  if (last_inner) begin
                    output_index <= '0;
                    position <= position + 1'b1;
                    limb_offset <= '0;
                    weight_limb_offset <= '0;
                    if (position + CountW'(2) < total) begin
                      digit_position <= digit_position + 1'b1;
                      state <= KsDigit;
                    end else begin
                      state <= KsRotStart;
                    end
                  end
                end
              end
            end
          end
        end

        // A limb without keyed rotations has no conversion and no NTT
        KsFinish: begin
          if (plain_output && step < 3'd2) begin
            step <= 3'd2;
          end else if (fire && !staging) begin
            step <= step + 1'b1;
            if (step == 3'd1) begin
              tmp_select <= !tmp_select;
            end
            if (step == 3'd2 && !plain_output) begin
              ntt_out_select <= !ntt_out_select;
            end
            if (step == 3'd3) begin
              store_select <= !store_select;
            end
            if (finish_last_step) begin
              step <= '0;
              poly <= !poly;
              if (!cfg.after) begin
                store_addr <= store_addr + (poly ? next_output_step : cfg.out_poly_bytes);
              end
              if (poly) begin
                output_index <= output_index + 1'b1;
                if (last_inner && cfg.after) begin
                  output_index <= '0;
                  index <= '0;
                  weight_select <= 1'b0;
                  weight_obj_addr <= cfg.weight_addr;
                  state <= KsWeight;
                end
              end
            end
          end
        end

        // Load W[o][r], multiply both polynomials in, store the output after the last rotation
        KsWeight: begin
          if (fire) begin
            step <= step + 1'b1;
            if (step == 3'd2) begin
              weight_select   <= !weight_select;
              weight_obj_addr <= weight_obj_addr + cfg.weight_rot_stride;
              if (index == cfg.rotations - 1'b1) begin
                index <= '0;
              end else begin
                index <= index + 1'b1;
                step  <= '0;
              end
            end
            if (step == 3'd3) begin
              store_addr <= store_addr + cfg.out_poly_bytes;
            end
            if (step == 3'd4) begin
              store_addr <= store_addr + next_output_step;
            end
            if (weight_output_done) begin
              step <= '0;
              output_index <= output_index + 1'b1;
            end
          end
        end

        // Spilled accumulators of one special limb, then on to the next limb
        KsSpill: begin
          if (fire) begin
            step <= step + 1'b1;
            if (step == 3'd1) begin
              tmp_select <= !tmp_select;
            end
            if (step == 3'd2) begin
              step <= '0;
              ntt_out_select <= !ntt_out_select;
              poly <= !poly;
            end
          end
          if (spill_output_done) begin
            step <= '0;
            poly <= 1'b0;
            output_index <= output_index + 1'b1;
            if (last_inner) begin
              output_index <= '0;
              position <= position + 1'b1;
              if (position == cfg.num_special - 1'b1) begin
                limb_offset <= '0;
                weight_limb_offset <= '0;
                state <= KsRotStart;
                if (position + CountW'(2) < total) begin
                  digit_position <= digit_position + 1'b1;
                  state <= KsDigit;
                end
              end else begin
                digit_position <= digit_position + 1'b1;
                limb_offset <= limb_offset + cfg.limb_bytes;
                weight_limb_offset <= weight_limb_offset + cfg.limb_bytes;
                state <= KsDigit;
              end
            end
          end
        end

        default: state <= KsIdle;
      endcase

      // Next limb of the extended basis
      if (limb_done) begin
        output_index <= '0;
        if (last_position) begin
          state <= KsIdle;
          done  <= 1'b1;
        end else begin
          position <= position + 1'b1;
          limb_offset <= limb_offset + cfg.limb_bytes;
          weight_limb_offset <= weight_limb_offset + cfg.limb_bytes;
          if (cfg.has_keyed && position + CountW'(2) < total) begin
            digit_position <= digit_position + 1'b1;
            state <= KsDigit;
          end else begin
            state <= KsRotStart;
          end
        end
      end
    end
  end

endmodule
