// Expander testbench: memory responder, stream capture into the C interpreter, job checks
module tb_expand #(
    parameter int unsigned Lanes = 32,
    parameter int unsigned Banks = 16,
    parameter int unsigned BankRows = 4096,
    parameter int unsigned MaxLogN = 14,
    parameter int unsigned MaxLimbs = 16
);
  import snk_pkg::*;


  localparam int unsigned TimeoutCycles = 400000;
  localparam int unsigned AccuracyTimeoutCycles = 200_000_000;
  // A streamed case takes at most about 35,000 cycles even with a slow stream,
  // so a hang ends long before the accuracy layer's bound would end it
  localparam int unsigned StreamTimeoutCycles = 4_000_000;
  localparam int unsigned RandomCases = 12;

  import "DPI-C" function void exp_init(
    input int lanes,
    input int banks,
    input int bank_rows
  );
  import "DPI-C" function void exp_setup(
    input int case_id,
    input int seed,
    output bit [DescW-1:0] desc
  );
  import "DPI-C" function void exp_mem_read(
    input longint addr,
    output bit [AxiDataW-1:0] data
  );
  import "DPI-C" function void exp_prime(
    input int idx,
    input longint q,
    input longint mu,
    input longint psi,
    input longint psi_inv,
    input longint n_inv
  );
  import "DPI-C" function int exp_uop(
    input int unit,
    input int op,
    input int prime,
    input int log_n,
    input int first_row,
    input int num_rows,
    input int s0,
    input int s1,
    input int s2,
    input int s3,
    input int d0,
    input int d1,
    input int galois,
    input longint imm,
    input int count,
    input longint mem_addr
  );
  import "DPI-C" function void exp_flush();
  import "DPI-C" function int exp_check(
    input int err,
    input int level,
    input longint log_scale,
    input int injected
  );
  import "DPI-C" function int exp_failures();
  import "DPI-C" function int exp_num_cases();
  import "DPI-C" function int exp_accuracy_case();
  import "DPI-C" function int exp_num_mul_cases();
  import "DPI-C" function int exp_mul_case(input int i);
  import "DPI-C" function int exp_num_stream_cases(input int larger);
  import "DPI-C" function int exp_stream_case(
    input int larger,
    input int i
  );
  import "DPI-C" function int exp_num_next_cases();
  import "DPI-C" function int exp_next_case(input int i);
  import "DPI-C" function int exp_expect_status();
  import "DPI-C" function int exp_streamed_calls();

  logic clk;
  logic rst_n;

  snk_job_if job ();
  snk_mem_rd_if rd ();
  snk_seq_if seq ();

  snk_seq_expand #(
      .LANES    (Lanes),
      .BANKS    (Banks),
      .BANK_ROWS(BankRows),
      .MAX_LOG_N(MaxLogN),
      .MAX_LIMBS(MaxLimbs)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .rd   (rd),
      .seq  (seq)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Stall and error settings of the running case
  int unsigned seed;
  int          ready_percent;
  int          inject_after;
  err_e        inject_code;
  int          abort_after;
  int          reset_after;
  int          error_beat;
  int          abort_cycle;
  bit          abort_in_plan;
  int          abort_plan_offset;
  bit          abort_first_uop;
  longint      plan_start_cycle = -1;
  longint      first_uop_cycle = -1;
  longint      abort_seen_cycle = -1;
  int          abort_after_error;
  longint      abort_read_cycle = -1;
  longint      cycle = 0;
  longint      case_start;
  longint      error_cycle;
  int          beat_count;
  int          beat_base;
  int          job_cycles;
  int          uop_total;
  int          uop_base;
  int          uop_count;
  int unsigned timeout_cycles;

  assign uop_count = uop_total - uop_base;
  int                  errors;

  // Control read responder with random gaps
  logic [AxiAddrW-1:0] rsp_addr;
  int                  rsp_left;
  logic                rsp_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_busy <= 1'b0;
      rsp_left <= 0;
      rsp_addr <= '0;
      rd.req_ready <= 1'b0;
      rd.rsp_valid <= 1'b0;
      rd.rsp_last <= 1'b0;
      rd.rsp_error <= 1'b0;
      rd.rsp_data <= '0;
      beat_count <= 0;
      error_cycle <= -1;
    end else begin
      if (rd.rsp_valid && rd.rsp_ready && rd.rsp_error) begin
        error_cycle <= cycle;
      end
      rd.req_ready <= !rsp_busy && ($urandom_range(99) < 60);
      if (rd.req_valid && rd.req_ready) begin
        rsp_busy <= 1'b1;
        rsp_addr <= rd.req_addr;
        rsp_left <= int'(rd.req_beats);
        rd.req_ready <= 1'b0;
      end
      if (rd.rsp_valid && rd.rsp_ready) begin
        rd.rsp_valid <= 1'b0;
        if (rd.rsp_last) begin
          rsp_busy <= 1'b0;
        end
      end
      if (rsp_busy && rsp_left > 0 && (!rd.rsp_valid || rd.rsp_ready) && $urandom_range(
              99
          ) < 70) begin
        bit [AxiDataW-1:0] data;
        exp_mem_read(longint'(rsp_addr), data);
        rd.rsp_valid <= 1'b1;
        rd.rsp_data <= data;
        rd.rsp_last <= (rsp_left == 1);
        rd.rsp_error <= (error_beat > 0) && (beat_count + 1 - beat_base == error_beat);
        beat_count <= beat_count + 1;
        rsp_addr <= rsp_addr + AxiAddrW'(BeatBytes);
        rsp_left <= rsp_left - 1;
      end
    end
  end

  // Sequencer core: stream sink, prime table, in-flight count, injected unit error
  int in_flight;
  bit uop_failed;

  // The model reads the row from the low 22 bits, wider than any build's row field
  function automatic int pack_operand(operand_t value);
    return {value.valid, value.last_read, value.block, value.region, 22'(value.row)};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq.uop_ready <= 1'b0;
      seq.err_valid <= 1'b0;
      seq.err_code <= ERR_NONE;
      in_flight <= 0;
      uop_total <= 0;
      uop_failed <= 1'b0;
    end else begin
      seq.uop_ready <= ($urandom_range(99) < ready_percent);
      if (in_flight > 0) begin
        in_flight <= in_flight - 1;
      end
      if (seq.uop_valid && seq.uop_ready) begin
        // The C side counts every interpreter failure and prints the first few. We
        // raise an error on the first one too, so a run told to stop there can.
        if (exp_uop(
            int'(seq.uop.unit),
            int'(seq.uop.op),
            int'(seq.uop.prime),
            int'(seq.uop.log_n),
            int'(seq.uop.first_row),
            int'(seq.uop.num_rows),
            pack_operand(
                seq.uop.src[0]
            ),
            pack_operand(
                seq.uop.src[1]
            ),
            pack_operand(
                seq.uop.src[2]
            ),
            pack_operand(
                seq.uop.src[3]
            ),
            pack_operand(
                seq.uop.dst[0]
            ),
            pack_operand(
                seq.uop.dst[1]
            ),
            int'(seq.uop.galois),
            longint'(seq.uop.imm),
            int'(seq.uop.count),
            longint'(seq.uop.mem_addr)
        ) != 0 && !uop_failed) begin
          $error("micro-op %0d fails in the model", uop_total + 1);
          uop_failed <= 1'b1;
        end
        uop_total <= uop_total + 1;
        in_flight <= $urandom_range(40);
        if (inject_after > 0 && uop_total + 1 - uop_base == inject_after) begin
          seq.err_valid <= 1'b1;
          seq.err_code  <= inject_code;
        end
      end
      if (seq.prime_we) begin
        exp_prime(int'(seq.prime_idx), longint'(seq.prime_data.q), longint'(seq.prime_data.mu),
                  longint'(seq.prime_data.psi), longint'(seq.prime_data.psi_inv),
                  longint'(seq.prime_data.n_inv));
      end
      if (seq.flush) begin
        exp_flush();
        seq.err_valid <= 1'b0;
        in_flight <= $urandom_range(40);
      end
    end
  end

  assign seq.idle = (in_flight == 0);

  // Abort after a number of micro-ops, in a given cycle, or a number of cycles after a read error
  logic abort_on_error;

  assign abort_on_error = (abort_after_error > 0) && (error_cycle >= case_start) &&
      (cycle == error_cycle + abort_after_error);

  // Abort a number of cycles after the placement starts, or with the first micro-op
  logic abort_on_plan;

  assign abort_on_plan = job.running && ((abort_plan_offset == 0 && dut.plan_start) ||
      (abort_plan_offset > 0 && plan_start_cycle >= case_start &&
      cycle == plan_start_cycle + abort_plan_offset) ||
      (abort_first_uop && seq.uop_valid && first_uop_cycle < case_start));

  always_comb begin
    job.abort = ((abort_after > 0) && (uop_count == abort_after) && job.running) ||
                ((abort_cycle > 0) && (job_cycles == abort_cycle)) ||
        (abort_in_plan && dut.plan_start) || abort_on_error || abort_on_plan;
  end

  // The race is made only while the setup read that failed still has beats to come
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (abort_on_error && rsp_busy && job.running) begin
      abort_read_cycle <= cycle;
    end
    if (dut.plan_start) begin
      plan_start_cycle <= cycle;
    end
    if (seq.uop_valid && first_uop_cycle < case_start) begin
      first_uop_cycle <= cycle;
    end
    if (abort_on_plan) begin
      abort_seen_cycle <= cycle;
    end
  end

  // One job: descriptor in, completion out, results checked
  task automatic run_case(input int case_id, input int injected);
    bit [DescW-1:0] desc;
    int cycles;
    int reset_at;
    exp_setup(case_id, int'(seed), desc);
    uop_base   = uop_total;
    beat_base  = beat_count;
    job_cycles = 0;
    case_start = cycle;
    @(posedge clk);
    job.valid <= 1'b1;
    job.desc <= desc;
    job.id <= JobIdW'(case_id + 1);
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!job.ready && cycles < timeout_cycles);
    // A stuck expander never takes the next job, so stop rather than wait
    if (!job.ready) begin
      $fatal(1, "case %0d: job not taken after %0d cycles", case_id, cycles);
    end
    job.valid <= 1'b0;
    cycles = 0;
    while (!job.done_valid && cycles < timeout_cycles) begin
      @(posedge clk);
      cycles++;
      job_cycles = cycles;
      if (reset_after > 0 && uop_count >= reset_after) begin
        reset_at = uop_count;
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        $display("tb_expand: case %0d reset after %0d micro-ops", case_id, reset_at);
        reset_after = 0;
        return;
      end
    end
    if (!job.done_valid) begin
      $fatal(1, "case %0d: no completion after %0d cycles", case_id, cycles);
    end
    if (job.done_id != JobIdW'(case_id + 1)) begin
      $error("case %0d: completion carries job %0d", case_id, job.done_id);
      errors++;
    end
    if (injected != 0 && (error_beat > 0 || abort_cycle > 0 || abort_in_plan) && uop_count != 0)
    begin
      $error("case %0d: %0d micro-ops after a setup failure", case_id, uop_count);
      errors++;
    end
    if (abort_after_error > 0 && abort_read_cycle < case_start) begin
      $error("case %0d: the abort missed the setup read", case_id);
      errors++;
    end
    if (exp_check(
            int'(job.done_err), int'(job.done_level), longint'(job.done_log_scale), injected
        ) != 0) begin
      $error("case %0d: results differ from the model", case_id);
      errors++;
    end
    $display("tb_expand: case %0d done in %0d cycles, %0d micro-ops, error %0d", case_id, cycles,
             uop_count, job.done_err);
    @(posedge clk);
  endtask

  task automatic report();
    errors += exp_failures();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endtask

  task automatic run_all_cases();
    // Every case with a free stream, then with a slow one
    for (int pass = 0; pass < 2; pass++) begin
      ready_percent = (pass == 0) ? 100 : 30;
      for (int c = 0; c < exp_num_cases(); c++) begin
        run_case(c, 0);
      end
    end

    // Random shapes with a random stream
    ready_percent = 60;
    for (int c = 0; c < RandomCases; c++) begin
      run_case(exp_num_cases() + c, 0);
    end

    // Unit error in mid-stream, then abort, then reset, each followed by a clean job
    ready_percent = 70;
    inject_after  = 200;
    inject_code   = ERR_AXI_RD;
    run_case(0, int'(ERR_AXI_RD));
    inject_after = 0;
    run_case(1, 0);
    abort_after = 150;
    run_case(2, int'(ERR_ABORT));
    abort_after = 340;
    run_case(0, int'(ERR_ABORT));
    abort_after = 371;
    run_case(0, int'(ERR_ABORT));
    abort_after = 0;
    run_case(0, 0);
    reset_after = 100;
    run_case(2, 0);
    run_case(2, 0);

    // A layer aborted between calls, one with a write error in mid-call, and one
    // reset in mid-layer, each followed by a clean layer
    abort_after = 1000;
    run_case(25, int'(ERR_ABORT));
    abort_after  = 0;
    inject_after = 1500;
    inject_code  = ERR_AXI_WR;
    run_case(27, int'(ERR_AXI_WR));
    inject_after = 0;
    run_case(28, 0);
    reset_after = 1200;
    run_case(26, 0);
    run_case(26, 0);

    // Read errors on the context header and in the prime table, an abort in setup
    error_beat = 1;
    run_case(1, int'(ERR_AXI_RD));
    error_beat = 4;
    run_case(0, int'(ERR_AXI_RD));
    error_beat  = 0;
    abort_cycle = 12;
    run_case(2, int'(ERR_ABORT));
    abort_cycle   = 0;
    abort_in_plan = 1'b1;
    run_case(0, int'(ERR_ABORT));
    abort_in_plan = 1'b0;
    run_case(1, 0);

    // A read error on the first prime beat, then an abort while the prime table
    // is still arriving: the job has failed, so it keeps its own code
    error_beat = 3;
    abort_after_error = 1;
    run_case(0, int'(ERR_AXI_RD));
    abort_after_error = 3;
    run_case(2, int'(ERR_AXI_RD));
    error_beat = 0;
    abort_after_error = 0;
    run_case(0, 0);

    run_mul_cases();

    // Aborts in the placement of the two streamed cases
    stop_sweep(18);
    stop_sweep(42);
  endtask

  // A streamed job aborted in its placement, from the cycle its setup reads end up to its first
  // micro-op, each time followed at once by a job that fits resident with no workspace
  task automatic stop_sweep(input int streamed_case);
    int spell, offset, next, points, errors_before;
    string offsets, failed;
    ready_percent = 70;
    points = 0;
    offsets = "";
    failed = "";

    // The first point aborts with the first micro-op and measures the placement spell
    for (int point = -1; point < 12; point++) begin
      if (point < 0) begin
        abort_first_uop = 1'b1;
      end else begin
        offset = point < 3 ? point : point >= 9 ? spell - 12 + point : spell * (point - 2) / 7;
        abort_plan_offset = offset;
      end
      run_case(streamed_case, int'(ERR_ABORT));
      if (exp_streamed_calls() < 1) begin
        $error("case %0d: the model places no call streamed", streamed_case);
        errors++;
      end
      if (abort_seen_cycle < case_start || plan_start_cycle < case_start ||
          abort_seen_cycle < plan_start_cycle ||
          (first_uop_cycle >= case_start && first_uop_cycle < abort_seen_cycle)) begin
        $error("case %0d: no abort in the placement", streamed_case);
        errors++;
      end
      if (point < 0) begin
        if (first_uop_cycle < case_start) begin
          $error("case %0d: no micro-op before the abort", streamed_case);
          errors++;
          return;
        end
        spell  = int'(first_uop_cycle - plan_start_cycle);
        offset = spell;
      end
      abort_first_uop = 1'b0;
      abort_plan_offset = -1;

      next = exp_next_case((points + streamed_case) % exp_num_next_cases());
      errors_before = errors + exp_failures();
      run_case(next, 0);
      if (exp_expect_status() != int'(ERR_NONE) || exp_streamed_calls() != 0) begin
        $error("case %0d: the model expects status %0d with %0d streamed calls", next,
               exp_expect_status(), exp_streamed_calls());
        errors++;
      end
      points++;
      offsets = $sformatf("%s %0d", offsets, offset);
      if (errors + exp_failures() != errors_before) failed = $sformatf("%s %0d", failed, offset);
    end
    $display("tb_expand: case %0d stopped in a placement of %0d cycles at%s, %0d points",
             streamed_case, spell, offsets, points);
    if (failed != "")
      $display("tb_expand: case %0d stopped at%s failed the next job", streamed_case, failed);
  endtask

  // Multiplications with a free stream, then with a slow one, then an abort and a reset
  // in mid-product, each followed by a clean job
  task automatic run_mul_cases();
    for (int pass = 0; pass < 2; pass++) begin
      ready_percent = (pass == 0) ? 100 : 30;
      for (int c = 0; c < exp_num_mul_cases(); c++) begin
        run_case(exp_mul_case(c), 0);
      end
    end
    ready_percent = 70;
    abort_after = 60;
    run_case(exp_mul_case(0), int'(ERR_ABORT));
    abort_after = 0;
    run_case(exp_mul_case(2), 0);
    reset_after = 150;
    run_case(exp_mul_case(4), 0);
    run_case(exp_mul_case(4), 0);
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    ready_percent = 80;
    inject_after = 0;
    inject_code = ERR_NONE;
    abort_after = 0;
    reset_after = 0;
    error_beat = 0;
    abort_cycle = 0;
    abort_in_plan = 1'b0;
    abort_plan_offset = -1;
    abort_first_uop = 1'b0;
    abort_after_error = 0;
    case_start = 0;
    job_cycles = 0;
    uop_base = 0;
    beat_base = 0;
    job.valid = 1'b0;
    job.desc = '0;
    job.id = '0;
    rst_n = 1'b0;
    exp_init(int'(Lanes), int'(Banks), int'(BankRows));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    timeout_cycles = TimeoutCycles;

    // The accuracy layer alone with a free stream, or every other case
    if ($test$plusargs("accuracy")) begin
      ready_percent = 100;
      timeout_cycles = AccuracyTimeoutCycles;
      run_case(exp_accuracy_case(), 0);
    end else if ($test$plusargs("stream")) begin
      // Streamed placements with a free stream, then with a slow one
      automatic int larger = $test$plusargs("stream_large") ? 1 : 0;
      timeout_cycles = StreamTimeoutCycles;
      for (int pass = 0; pass < 2; pass++) begin
        ready_percent = (pass == 0) ? 100 : 30;
        for (int c = 0; c < exp_num_stream_cases(larger); c++) begin
          run_case(exp_stream_case(larger, c), 0);
        end
      end

      // A unit error and an abort in mid-stream, then a reset, each followed by a clean job
      ready_percent = 70;
      inject_after  = 700;
      inject_code   = ERR_AXI_RD;
      run_case(exp_stream_case(larger, 0), int'(ERR_AXI_RD));
      inject_after = 0;
      run_case(exp_stream_case(larger, 0), 0);
      abort_after = 450;
      run_case(exp_stream_case(larger, 0), int'(ERR_ABORT));
      abort_after = 0;
      run_case(exp_stream_case(larger, 1), 0);
      reset_after = 300;
      run_case(exp_stream_case(larger, 0), 0);
      run_case(exp_stream_case(larger, 0), 0);

      stop_sweep(exp_stream_case(larger, 0));
      stop_sweep(exp_stream_case(larger, 2));
    end else if ($test$plusargs("mul")) begin
      run_mul_cases();
    end else begin
      run_all_cases();
    end
    report();
  end

endmodule
