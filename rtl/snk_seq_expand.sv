// Expander of the sequencer. For each job the setup walks the control reads
// and fills the prime table, the key directory and the level constants, and
// the plan places every buffer in the scratchpad. A layer runs as a series of
// such calls that the layer walker hands out, each with its own setup and
// plan, and a MUL as one call whose streamed key switch follows a tensor
// pre-pass. The call control then runs the sub-expanders of each call, which
// write one in-order micro-op stream. A unit error or an abort stops
// expansion, flushes the pending queues and completes the job once the core
// is idle.
module snk_seq_expand
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned MAX_LIMBS = DefaultMaxLimbs
) (
    input logic clk,
    input logic rst_n,
    snk_job_if.seq job,
    snk_mem_rd_if.client rd,
    snk_seq_if.expander seq
);

  ex_state_e                 state;
  logic      [   JobIdW-1:0] job_id;
  logic      [    DescW-1:0] desc;
  err_e                      error;
  logic                      stop_pending;
  logic      [          1:0] wait_count;
  job_cfg_t                  cfg;
  logic      [LogScaleW-1:0] in_log_scale;
  logic      [LogScaleW-1:0] weight_log_scale;
  logic      [LogScaleW-1:0] level_log_q;
  logic      [LogScaleW-1:0] below_log_q;
  logic                      layer;
  logic      [   CountW-1:0] layer_level;
  logic      [LogScaleW-1:0] kernel_log_scale;
  logic      [LogScaleW-1:0] mask_log_scale;

  assign layer = (desc[DescOpcode+:8] == DescOpConv);

  // Setup
  logic                       const_we;
  logic       [PrimeIdxW-1:0] const_idx;
  logic       [   ConstW-1:0] const_wdata;
  logic                       setup_start;
  logic                       setup_done;
  err_e                       setup_error;
  logic                       setup_dir_en;
  logic                       setup_dir_we;
  logic       [  DirIdxW-1:0] setup_dir_idx;
  dir_entry_t                 setup_dir_wdata;
  dir_entry_t                 dir_rdata;

  assign setup_start = (state == ExIdle) && job.valid;

  // The setup holds its first error from the failing beat on, before its done
  logic setup_failed;

  assign setup_failed = (state == ExSetup || state == ExCallSetup) && setup_error != ERR_NONE;

  // Layer walker
  logic                      walk_start;
  logic                      walk_ready;
  err_e                      walk_error;
  logic                      walk_advance;
  call_kind_e                call_kind;
  call_t                     call;
  logic                      kernel_call;
  logic                      first_mask_call;
  logic                      call_start;
  logic                      expect_request;
  logic       [ DirIdxW-1:0] expect_index;
  logic                      expect_valid;
  logic       [ GaloisW-1:0] expect_galois;
  logic       [AxiAddrW-1:0] layer_ws_used;
  logic                      plan_stream;

  assign walk_start = (state == ExSetup) && setup_done && setup_error == ERR_NONE &&
      !stop_pending && layer;
  assign call_start = (state == ExCall) && call_kind == CallRotSum && !stop_pending;

  snk_seq_layer #(
      .MAX_LOG_N(MAX_LOG_N)
  ) u_layer (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (walk_start),
      .stop           (stop_pending),
      .desc           (desc),
      .log_n          (cfg.log_n),
      .level          (layer_level),
      .num_special    (cfg.num_special),
      .ready          (walk_ready),
      .error          (walk_error),
      .ws_used        (layer_ws_used),
      .advance        (walk_advance),
      .call_streamed  (plan_stream),
      .kind           (call_kind),
      .call           (call),
      .kernel_call    (kernel_call),
      .first_mask_call(first_mask_call),
      .expect_request (expect_request),
      .expect_index   (expect_index),
      .expect_valid   (expect_valid),
      .expect_galois  (expect_galois)
  );

  snk_seq_expand_setup #(
      .LANES    (LANES),
      .MAX_LOG_N(MAX_LOG_N),
      .MAX_LIMBS(MAX_LIMBS)
  ) u_setup (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (setup_start),
      .desc            (desc),
      .stop            (stop_pending),
      .done            (setup_done),
      .error           (setup_error),
      .call_start      (call_start),
      .call            (call),
      .expect_request  (expect_request),
      .expect_index    (expect_index),
      .expect_valid    (expect_valid),
      .expect_galois   (expect_galois),
      .job_cfg         (cfg),
      .in_log_scale    (in_log_scale),
      .weight_log_scale(weight_log_scale),
      .level_log_q     (level_log_q),
      .below_log_q     (below_log_q),
      .rd              (rd),
      .prime_we        (seq.prime_we),
      .prime_idx       (seq.prime_idx),
      .prime_data      (seq.prime_data),
      .const_we        (const_we),
      .const_idx       (const_idx),
      .const_wdata     (const_wdata),
      .dir_en          (setup_dir_en),
      .dir_we          (setup_dir_we),
      .dir_idx         (setup_dir_idx),
      .dir_wdata       (setup_dir_wdata),
      .dir_rdata       (dir_rdata)
  );

  // Plan
  logic                    plan_start;
  logic                    plan_done;
  logic                    plan_fits;
  logic                    plan_spill;
  logic                    plan_spill_out;
  logic     [  CountW-1:0] plan_group_size;
  logic     [  CountW-1:0] plan_groups;
  logic     [  CountW-1:0] plan_down_targets;
  logic                    plan_second_buffer;
  logic                    plan_copy_input;
  logic     [ WsLimbW-1:0] stream_limbs;
  logic     [ WsLimbW-1:0] acc_offset;
  logic     [ WsLimbW-1:0] out_offset;
  logic     [ WsLimbW-1:0] digit_offset;
  logic     [ WsLimbW-1:0] copy_offset;
  logic     [AxiAddrW-1:0] ws_acc_addr;
  logic     [AxiAddrW-1:0] ws_digit_addr;
  logic     [AxiAddrW-1:0] ws_copy_addr;
  logic     [AxiAddrW-1:0] stream_bytes;
  logic                    overlap_done;
  logic                    input_meets;
  logic                    input_meets_elsewhere;
  logic     [        15:0] out_limbs;
  logic     [AxiAddrW-1:0] out_spill_addr;
  logic                    plan_ok;
  logic     [SpadRowW-1:0] base_row              [NumPools];
  logic                    packed_tables;
  logic     [        15:0] spill_limbs;
  logic     [AxiAddrW-1:0] spill_bytes;
  logic     [AxiAddrW-1:0] ws_base;
  logic     [AxiAddrW-1:0] ws_room;
  logic     [AxiAddrW-1:0] spill_addr;
  job_cfg_t                run_cfg;

  assign plan_start = (state == ExSetup || state == ExCallSetup) && setup_done &&
      setup_error == ERR_NONE && !stop_pending && (state == ExCallSetup || !layer);

  // Spilled limbs: the c1 coefficient pool, the special accumulators (output,
  // polynomial, limb), then the outputs before the rescale, all placed after
  // the layer's own extents
  assign ws_base = layer ? layer_ws_used : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packed_tables <= 1'b0;
      spill_limbs <= '0;
      spill_bytes <= '0;
      ws_room <= '0;
      spill_addr <= '0;
      out_limbs <= '0;
      out_spill_addr <= '0;
      stream_bytes <= '0;
      ws_acc_addr <= '0;
      ws_digit_addr <= '0;
      ws_copy_addr <= '0;
    end else begin
      if (plan_start) begin
        packed_tables <= cfg.tables_small;
        spill_limbs <= 16'(cfg.num_q) + ((16'(cfg.inner_outputs) * 16'(cfg.num_special)) << 1);
        ws_room <= AxiAddrW'(desc[DescWsSize+:32]) - ws_base;
        spill_addr <= desc[DescWsAddr+:AxiAddrW] + ws_base;
        out_limbs <= (16'(cfg.outputs) * 16'(cfg.num_q)) << 1;
      end
      out_spill_addr <= spill_limb_addr(
          spill_addr, cfg.log_n, plan_stream ? out_offset : WsLimbW'(spill_limbs)
      );
      ws_acc_addr <= spill_limb_addr(spill_addr, cfg.log_n, acc_offset);
      ws_digit_addr <= spill_limb_addr(spill_addr, cfg.log_n, digit_offset);
      ws_copy_addr <= spill_limb_addr(spill_addr, cfg.log_n, copy_offset);
      spill_bytes <= ((AxiAddrW'(spill_limbs) + (plan_spill_out ? AxiAddrW'(out_limbs) : '0)) *
          AxiAddrW'(9)) << (cfg.log_n - 1'b1);
      stream_bytes <= (AxiAddrW'(stream_limbs) * AxiAddrW'(9)) << (cfg.log_n - 1'b1);
    end
  end

  assign plan_ok = plan_fits && !(plan_spill && spill_bytes > ws_room) &&
      !(plan_stream && stream_bytes > ws_room);

  always_comb begin
    run_cfg = cfg;
    run_cfg.log_table_rows = packed_tables ? cfg.log_slot_rows - LogNW'(LogTablesPerSlot) :
        cfg.log_slot_rows;
    run_cfg.spill = plan_spill;
    run_cfg.spill_addr = spill_addr;
    // Streamed outputs that wait for the rescale are in the workspace
    run_cfg.spill_out = plan_spill_out || (plan_stream && cfg.rescale);
    run_cfg.out_spill_addr = out_spill_addr;
    run_cfg.stream = plan_stream;
    if (plan_stream) begin
      run_cfg.ws_out = cfg.ws_out_streamed;
    end
    run_cfg.group_size = plan_group_size;
    run_cfg.groups = plan_groups;
    run_cfg.down_targets = plan_down_targets;
    run_cfg.second_buffer = plan_second_buffer;
    run_cfg.copy_input = plan_copy_input;
    run_cfg.ws_acc_addr = ws_acc_addr;
    run_cfg.ws_digit_addr = ws_digit_addr;
    run_cfg.ws_copy_addr = ws_copy_addr;
    // A MUL never copies its input, so its tensor product takes the copy's place
    run_cfg.ws_mul_addr = ws_copy_addr;
  end

  snk_seq_plan #(
      .LANES    (LANES),
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_plan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (plan_start),
      .stop                 (stop_pending),
      .log_n                (cfg.log_n),
      .num_q                (cfg.num_q),
      .num_special          (cfg.num_special),
      .alpha                (cfg.alpha),
      .digits               (cfg.digits),
      .outputs              (cfg.outputs),
      .inner_outputs        (cfg.inner_outputs),
      .after                (cfg.after),
      .unit_weight          (cfg.unit_weight),
      .ring_set_slots       (cfg.ring_set_slots),
      .rescale              (cfg.rescale),
      .packed_tables        (packed_tables),
      .keyed                (cfg.has_keyed),
      .allow_spill          (cfg.has_keyed && cfg.num_special != '0),
      .overlap_done         (overlap_done),
      .input_meets          (input_meets),
      .input_meets_elsewhere(input_meets_elsewhere),
      .mul                  (cfg.mul),
      .done                 (plan_done),
      .fits                 (plan_fits),
      .spill                (plan_spill),
      .spill_out            (plan_spill_out),
      .stream               (plan_stream),
      .group_size           (plan_group_size),
      .groups               (plan_groups),
      .down_targets         (plan_down_targets),
      .second_buffer        (plan_second_buffer),
      .copy_input           (plan_copy_input),
      .stream_limbs         (stream_limbs),
      .acc_offset           (acc_offset),
      .out_offset           (out_offset),
      .digit_offset         (digit_offset),
      .copy_offset          (copy_offset),
      .base_row             (base_row)
  );

  // The scan also ends at the plan's done, after which nothing reads it,
  // because a call that fails its capacity check ends the job without a stop
  snk_seq_overlap u_overlap (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (plan_start),
      .stop           (stop_pending || plan_done),
      .in_addr        (cfg.ct_in_addr),
      .out_addr       (cfg.ct_out_addr),
      .out_stride     (cfg.out_stride),
      .poly_bytes     (cfg.out_poly_bytes),
      .outputs        (cfg.outputs),
      .done           (overlap_done),
      .meets          (input_meets),
      .meets_elsewhere(input_meets_elsewhere)
  );

  // Call control and emit stage
  logic               plan_taken;
  logic               mul_first;
  logic               mul_done;
  logic               ks_done;
  logic               rs_done;
  logic               add_done;
  logic               emit_empty;
  logic               ks_dir_read;
  logic [DirIdxW-1:0] ks_dir_idx;

  assign plan_taken = (state == ExPlan) && plan_done && plan_ok && !stop_pending;

  // A streamed MUL writes its tensor product to the workspace before the key switch
  assign mul_first  = cfg.mul && plan_stream;

  snk_seq_expand_call u_call (
      .clk         (clk),
      .rst_n       (rst_n),
      .state       (state),
      .stop_pending(stop_pending),
      .plan_taken  (plan_taken),
      .mul_first   (mul_first),
      .plan_stream (plan_stream),
      .call_kind   (call_kind),
      .mul_done    (mul_done),
      .ks_done     (ks_done),
      .rs_done     (rs_done),
      .add_done    (add_done),
      .emit_empty  (emit_empty),
      .run_cfg     (run_cfg),
      .base_row    (base_row),
      .call        (call),
      .dir_read    (ks_dir_read),
      .dir_index   (ks_dir_idx),
      .dir_entry   (dir_rdata),
      .const_we    (const_we),
      .const_idx   (const_idx),
      .const_wdata (const_wdata),
      .uop_valid   (seq.uop_valid),
      .uop         (seq.uop),
      .uop_ready   (seq.uop_ready)
  );

  // Key directory, filled by the setup and read by the rotation loop
  // The directory is small enough for flops, but its readers must take the
  // word in its valid cycle alone, so simulation treats it like a macro
  snk_ram_1rw #(
      .WIDTH          (DirW),
      .DEPTH          (MaxRotations),
      .SIM_STRICT_READ(1'b1)
  ) u_dir (
      .clk  (clk),
      .rst_n(rst_n),
      .sleep(1'b0),
      // The directory never sleeps
      /* verilator lint_off PINCONNECTEMPTY */
      .awake(),
      /* verilator lint_on PINCONNECTEMPTY */
      .en   (setup_dir_en || ks_dir_read),
      .we   (setup_dir_we && setup_dir_en),
      .addr (setup_dir_en ? setup_dir_idx : ks_dir_idx),
      .wdata(setup_dir_wdata),
      .rdata(dir_rdata)
  );

  assign walk_advance = (state == ExCallDrain) && !stop_pending && emit_empty &&
      wait_count == 2'd3 && seq.idle;

  // Job control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ExIdle;
      job_id <= '0;
      desc <= '0;
      error <= ERR_NONE;
      stop_pending <= 1'b0;
      wait_count <= '0;
      layer_level <= '0;
      kernel_log_scale <= '0;
      mask_log_scale <= '0;
    end else begin
      // Stop requests keep the first code
      if (state != ExIdle && state != ExStop && state != ExStopWait && state != ExDone &&
          (seq.err_valid || job.abort) && !stop_pending) begin
        stop_pending <= 1'b1;
        if (error == ERR_NONE) begin
          error <= seq.err_valid ? seq.err_code : setup_failed ? setup_error : ERR_ABORT;
        end
      end

      case (state)
        ExIdle: begin
          stop_pending <= 1'b0;
          error <= ERR_NONE;
          if (job.valid) begin
            desc   <= job.desc;
            job_id <= job.id;
            state  <= ExSetup;
          end
        end

        // Setup reads are never cut short, so a stop waits for them
        ExSetup: begin
          if (setup_done) begin
            if (stop_pending) begin
              state <= ExDone;
            end else if (setup_error != ERR_NONE) begin
              error <= setup_error;
              state <= ExDone;
            end else begin
              layer_level <= cfg.level;
              state <= layer ? ExLayer : ExPlan;
            end
          end
        end

        // A layer that was refused before its first call has nothing to flush
        ExLayer: begin
          if (stop_pending) begin
            state <= ExDone;
          end else if (walk_ready) begin
            if (walk_error != ERR_NONE) begin
              error <= walk_error;
              state <= ExDone;
            end else begin
              state <= ExCall;
            end
          end
        end

        ExCall: begin
          if (stop_pending) begin
            state <= ExStop;
          end else begin
            case (call_kind)
              CallRotSum: state <= ExCallSetup;
              CallAdd: state <= ExAdd;
              default: begin
                state <= ExDrain;
                wait_count <= '0;
              end
            endcase
          end
        end

        ExCallSetup: begin
          if (setup_done) begin
            if (kernel_call) begin
              kernel_log_scale <= weight_log_scale;
            end
            if (first_mask_call) begin
              mask_log_scale <= weight_log_scale;
            end
            if (stop_pending) begin
              state <= ExStop;
            end else if (setup_error != ERR_NONE) begin
              error <= setup_error;
              state <= ExStop;
            end else begin
              state <= ExPlan;
            end
          end
        end

        ExAdd: begin
          if (stop_pending) begin
            state <= ExStop;
          end else if (add_done) begin
            state <= ExCallDrain;
            wait_count <= '0;
          end
        end

        // Calls of a layer do not overlap, because each call has a plan of its own
        ExCallDrain: begin
          if (stop_pending) begin
            state <= ExStop;
          end else if (emit_empty) begin
            if (wait_count != 2'd3) begin
              wait_count <= wait_count + 1'b1;
            end else if (seq.idle) begin
              state <= ExCall;
            end
          end
        end

        ExPlan: begin
          if (stop_pending) begin
            state <= layer ? ExStop : ExDone;
          end else if (plan_done) begin
            if (!plan_ok) begin
              error <= ERR_CAPACITY;
              state <= layer ? ExStop : ExDone;
            end else begin
              state <= mul_first ? ExMul : ExKs;
            end
          end
        end

        ExMul: begin
          if (stop_pending) begin
            state <= ExStop;
          end else if (mul_done) begin
            state <= ExKs;
          end
        end

        ExKs: begin
          if (stop_pending) begin
            state <= ExStop;
          end else if (ks_done) begin
            state <= cfg.rescale ? ExRescale : (layer ? ExCallDrain : ExDrain);
            wait_count <= '0;
          end
        end

        ExRescale: begin
          if (stop_pending) begin
            state <= ExStop;
          end else if (rs_done) begin
            state <= layer ? ExCallDrain : ExDrain;
            wait_count <= '0;
          end
        end

        // The core must have seen the last micro-op before its idle counts. An
        // error raised with the last retire still needs the flush to clear it.
        ExDrain: begin
          if (stop_pending) begin
            state <= ExStop;
          end else if (emit_empty) begin
            if (wait_count != 2'd3) begin
              wait_count <= wait_count + 1'b1;
            end else if (seq.idle && !seq.err_valid) begin
              state <= ExDone;
            end
          end
        end

        ExStop: begin
          wait_count <= '0;
          state <= ExStopWait;
        end

        ExStopWait: begin
          if (wait_count != 2'd3) begin
            wait_count <= wait_count + 1'b1;
          end else if (seq.idle) begin
            state <= ExDone;
          end
        end

        ExDone: state <= ExIdle;

        default: state <= ExIdle;
      endcase
    end
  end

  // Completion fields. The sums are registered and only masked on the way out.
  logic                 success;
  logic [          7:0] result_level;
  logic [LogScaleW-1:0] result_log_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_level <= '0;
      result_log_scale <= '0;
    end else begin
      if (layer) begin
        result_level <= 8'(layer_level) - 8'd2;
        result_log_scale <= in_log_scale + kernel_log_scale + mask_log_scale - level_log_q -
            below_log_q;
      end else begin
        result_level <= cfg.rescale ? 8'(cfg.level) - 8'd1 : 8'(cfg.level);
        result_log_scale <= in_log_scale + (cfg.mul ? '0 : weight_log_scale) -
            (cfg.rescale ? level_log_q : '0);
      end
    end
  end


  assign success = (error == ERR_NONE);
  assign seq.flush = (state == ExStop);
  assign job.ready = (state == ExIdle);
  assign job.running = (state != ExIdle);
  assign job.done_valid = (state == ExDone);
  assign job.done_id = job_id;
  assign job.done_err = error;
  assign job.done_level = success ? result_level : 8'd0;
  assign job.done_log_scale = success ? result_log_scale : '0;
  assign job.done_log_n = success ? cfg.log_n : '0;

endmodule
