// NTT unit test: forward and inverse transforms of random limbs against the
// C reference, over several primes and sizes, with a stalling scratchpad
module tb;
  import snk_pkg::*;

  parameter int unsigned LANES = 8;
  parameter int unsigned MAX_LOG_N = 13;
  parameter int unsigned BANK_ROWS = 512;

  localparam int unsigned RowW = LANES * CoeffW;
  localparam int unsigned CycleLimit = 17000;
  // Budget of cycles without a read between the passes of a 2^16 transform
  localparam int unsigned PassGapLimit = 16;
  // Generator passes where the flush sweep starts. Forward passes 0 to 2 and
  // inverse passes 9 to 11 run fewer than eight chains at 2^12.
  localparam int SweepPasses[8] = '{0, 1, 2, 3, 5, 9, 10, 11};

  import "DPI-C" function longint unsigned ntt_ref_prime(input int index);
  import "DPI-C" function void ntt_ref_constants(
    input longint unsigned q,
    input int log_n,
    output longint unsigned mu,
    output longint unsigned psi,
    output longint unsigned psi_inv,
    output longint unsigned n_inv
  );
  import "DPI-C" function void ntt_ref_set(
    input int index,
    input longint unsigned value
  );
  import "DPI-C" function longint unsigned ntt_ref_get(input int index);
  import "DPI-C" function void ntt_ref_run(
    input longint unsigned q,
    input longint unsigned psi,
    input int log_n,
    input int inverse_transform
  );
  import "DPI-C" function int ntt_ref_selftest();

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Unit clock, stopped while the unit is idle when gate_idle is set, as the
  // power controller does
  logic unit_clk;
  logic unit_enable;
  bit   gate_idle;

  snk_clk_gate u_unit_gate (
      .clk      (clk),
      .enable   (unit_enable),
      .test_en  (1'b0),
      .gated_clk(unit_clk)
  );

  snk_uop_if uop ();
  snk_spad_rd_if #(.LANES(LANES)) spad_rd ();
  snk_spad_wr_if #(.LANES(LANES)) spad_wr ();

  snk_ntt #(
      .LANES    (LANES),
      .MAX_LOG_N(MAX_LOG_N)
  ) dut (
      .clk    (unit_clk),
      .rst_n  (rst_n),
      .uop    (uop),
      .spad_rd(spad_rd),
      .spad_wr(spad_wr)
  );

  tb_ntt_spad #(
      .LANES        (LANES),
      .BANK_ROW_BITS($clog2(BANK_ROWS))
  ) spad (
      .clk  (clk),
      .rst_n(rst_n),
      .rd   (spad_rd),
      .wr   (spad_wr)
  );

  assign unit_enable = !gate_idle || !rst_n || uop.busy || uop.valid;

  // Retire monitor
  int unsigned                retires;
  logic            [TagW-1:0] retired_tag;
  longint unsigned            cycle;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && uop.retire_valid) begin
      retires++;
      retired_tag = uop.retire_tag;
      if (uop.retire_err != ERR_NONE) $error("ntt: retire with error %0d", uop.retire_err);
    end
    if (rst_n && uop.retire_valid && !uop.busy) $error("ntt: retire while not busy");
  end

  // First read of each micro-op, which follows the prime switch, and the
  // cycles without a read request between its first and last read. A trailing
  // run counts only once another read follows it.
  longint unsigned first_read_cycle;
  bit              read_seen;
  int unsigned     idle_run;
  int unsigned     read_gaps;

  always @(posedge clk) begin
    if (spad_rd.req_valid && spad_rd.req_ready) begin
      if (!read_seen) first_read_cycle = cycle;
      else read_gaps += idle_run;
      read_seen = 1'b1;
      idle_run  = 0;
    end else if (read_seen && !spad_rd.req_valid) begin
      idle_run++;
    end
  end

  int unsigned     errors;
  int unsigned     checks;
  longint unsigned last_first_read;
  int unsigned     min_log_n;
  int unsigned     max_log_n;
  bit              big_only;
  bit              flush_sweep;
  int              sweep_delays;
  int              sweep_step;

  typedef struct {
    longint unsigned q;
    longint unsigned mu;
    longint unsigned psi;
    longint unsigned psi_inv;
    longint unsigned n_inv;
  } prime_info_t;

  function automatic prime_info_t prime_info(int index, int log_n);
    prime_info_t info;
    info.q = ntt_ref_prime(index);
    ntt_ref_constants(info.q, log_n, info.mu, info.psi, info.psi_inv, info.n_inv);
    return info;
  endfunction

  function automatic longint unsigned word(logic [RowW-1:0] row, int lane);
    return 64'(row[lane*CoeffW+:CoeffW]);
  endfunction

  // Slot bases of the current transform
  int src_row;
  int dst_row;
  int scratch_row;

  task automatic load_limb(int log_n, longint unsigned q, bit from_dst);
    int rows = (1 << log_n) / LANES;
    for (int r = 0; r < rows; r++) begin
      logic [RowW-1:0] data;
      if (from_dst) begin
        data = spad.peek(dst_row + r);
      end else begin
        for (int k = 0; k < LANES; k++) begin
          longint unsigned value = {$urandom(), $urandom()} % q;
          if ($urandom_range(15) == 0) value = q - 1;
          data[k*CoeffW+:CoeffW] = CoeffW'(value);
        end
      end
      spad.poke(src_row + r, data);
      for (int k = 0; k < LANES; k++) ntt_ref_set(r * LANES + k, word(data, k));
    end
  endtask

  task automatic issue(int log_n, bit inverse, prime_info_t prime, logic [TagW-1:0] tag,
                       output longint unsigned start_cycle);
    issue_t item;
    item = '0;
    item.tag = tag;
    item.prime.q = CoeffW'(prime.q);
    item.prime.mu = MuW'(prime.mu);
    item.prime.psi = CoeffW'(prime.psi);
    item.prime.psi_inv = CoeffW'(prime.psi_inv);
    item.prime.n_inv = CoeffW'(prime.n_inv);
    item.uop.unit = UNIT_NTT;
    item.uop.op = inverse ? NttOpInverse : NttOpForward;
    item.uop.log_n = LogNW'(log_n);
    item.uop.num_rows = '0;
    item.uop.src[0].valid = 1'b1;
    item.uop.src[0].row = SpadRowW'(src_row);
    item.uop.dst[0].valid = 1'b1;
    item.uop.dst[0].row = SpadRowW'(dst_row);
    item.uop.dst[1].valid = 1'b1;
    item.uop.dst[1].row = SpadRowW'(scratch_row);
    uop.issue <= item;
    uop.valid <= 1'b1;
    do @(posedge clk); while (!uop.ready);
    start_cycle = cycle;
    read_seen   = 1'b0;
    idle_run    = 0;
    read_gaps   = 0;
    uop.valid <= 1'b0;
  endtask

  // One transform from issue to retire, checked word by word
  task automatic run_one(int log_n, bit inverse, int prime_index, bit from_dst, string label,
                         int unsigned limit = 0);
    prime_info_t                prime;
    longint unsigned            start_cycle;
    longint unsigned            cycles;
    int                         rows;
    int unsigned                retires_before;
    int unsigned                waited;
    int unsigned                mismatches;
    logic            [TagW-1:0] tag;
    logic            [RowW-1:0] source         [];

    prime = prime_info(prime_index, log_n);
    rows  = (1 << log_n) / LANES;
    load_limb(log_n, prime.q, from_dst);
    source = new[rows];
    for (int r = 0; r < rows; r++) source[r] = spad.peek(src_row + r);
    ntt_ref_run(prime.q, prime.psi, log_n, inverse);

    tag = TagW'($urandom());
    retires_before = retires;
    issue(log_n, inverse, prime, tag, start_cycle);
    if (limit == 0) limit = 40 * rows * log_n + 2000;
    waited = 0;
    while (retires == retires_before) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "ntt: %s log_n=%0d did not retire within %0d cycles", label, log_n, limit);
      end
    end
    cycles = cycle - start_cycle;
    @(posedge clk);
    if (retires != retires_before + 1)
      $error("ntt: %0d retires for one micro-op", retires - retires_before);
    if (retired_tag !== tag) $error("ntt: retired tag %h, issued %h", retired_tag, tag);

    mismatches = 0;
    for (int r = 0; r < rows; r++) begin
      logic [RowW-1:0] got;
      got = spad.peek(dst_row + r);
      for (int k = 0; k < LANES; k++) begin
        longint unsigned expected = ntt_ref_get(r * LANES + k);
        if (word(got, k) != expected) begin
          if (mismatches < 8) begin
            $error("ntt: %s log_n=%0d coefficient %0d got %0d expected %0d", label, log_n,
                   r * LANES + k, word(got, k), expected);
          end
          mismatches++;
        end
        checks++;
      end
      if (spad.peek(src_row + r) !== source[r]) begin
        $error("ntt: source row %0d changed", r);
        mismatches++;
      end
    end
    errors += mismatches;
    last_first_read = first_read_cycle - start_cycle;
    $display("NTT_CYCLES %s log_n=%0d lanes=%0d q=%0d cycles=%0d first_read=%0d conflicts=%0d read_gaps=%0d",
             label, log_n, LANES, prime.q, cycles, last_first_read, spad.conflict_cycles, read_gaps);
    spad.conflict_cycles = 0;
    // The target and the pass budget hold for a scratchpad that never stalls.
    // A pass of 1,024 rows outlasts the settle window, so the reads of the
    // next pass follow the last of this one with at most a few cycles between.
    if (log_n == 16 && LANES == 64 && spad.stall_percent == 0 && spad.jitter == 0) begin
      if (cycles > CycleLimit) begin
        $error("ntt: %s 2^16 transform took %0d cycles, limit %0d", label, cycles, CycleLimit);
        errors++;
      end
      if (read_gaps > PassGapLimit) begin
        $error("ntt: %s 2^16 transform left %0d cycles without a read between its passes, limit %0d",
               label, read_gaps, PassGapLimit);
        errors++;
      end
    end
  endtask

  task automatic place_slots(int log_n);
    int rows = (1 << log_n) / LANES;
    int region = 1 << 14;
    src_row = $urandom_range(region / rows - 1) * rows;
    dst_row = region + $urandom_range(region / rows - 1) * rows;
    scratch_row = 2 * region + $urandom_range(region / rows - 1) * rows;
  endtask

  // Reset in mid-transform, then a clean transform
  task automatic reset_mid_run(int log_n);
    prime_info_t     prime;
    longint unsigned start_cycle;
    prime = prime_info(3, log_n);
    load_limb(log_n, prime.q, 1'b0);
    issue(log_n, 1'b0, prime, '0, start_cycle);
    repeat ($urandom_range(300, 1500)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (uop.busy) $error("ntt: busy right after reset");
  endtask

  // Flush in mid-transform: one retire, then a clean transform on the same prime
  task automatic flush_mid_run(int log_n, int earliest, int latest);
    prime_info_t     prime;
    longint unsigned start_cycle;
    int unsigned     retires_before;
    int unsigned     waited;
    prime = prime_info(4, log_n);
    load_limb(log_n, prime.q, 1'b0);
    retires_before = retires;
    issue(log_n, 1'b1, prime, TagW'(5), start_cycle);
    repeat ($urandom_range(earliest, latest)) @(posedge clk);
    uop.flush <= 1'b1;
    waited = 0;
    while (retires == retires_before) begin
      @(posedge clk);
      waited++;
      if (waited > 4000) $fatal(1, "ntt: no retire after flush");
    end
    uop.flush <= 1'b0;
    repeat (2) @(posedge clk);
    if (retires != retires_before + 1)
      $error("ntt: %0d retires after flush", retires - retires_before);
    if (retired_tag !== TagW'(5)) $error("ntt: flushed micro-op retired tag %h", retired_tag);
    if (uop.busy) $error("ntt: busy after a flushed micro-op retired");
    run_one(log_n, 1'b1, 4, 1'b0, "inverse");
  endtask

  // Flush once the twiddle generator reaches a pass, idle with the unit clock
  // stopped, then a clean transform within a cycle bound
  task automatic flush_idle_run(int log_n, bit inverse, int flush_pass, int delay, int next_log_n,
                                bit next_inverse, int next_prime);
    prime_info_t     prime;
    longint unsigned start_cycle;
    int unsigned     retires_before;
    int unsigned     waited;
    int unsigned     gap;
    int unsigned     enabled;
    int unsigned     next_rows;
    int              stop_pass;
    string           label;

    place_slots(log_n);
    prime = prime_info(3, log_n);
    load_limb(log_n, prime.q, 1'b0);
    retires_before = retires;
    issue(log_n, inverse, prime, TagW'(7), start_cycle);

    // The generator restarts its passes one cycle after the accept
    repeat (2) @(posedge clk);
    waited = 0;
    while (int'(dut.u_twiddle.gen_pass) < flush_pass) begin
      @(posedge clk);
      waited++;
      if (waited > 40 * log_n * (1 << log_n) / LANES) begin
        $fatal(1, "ntt: generator never reached pass %0d", flush_pass);
      end
    end
    repeat (delay) @(posedge clk);
    stop_pass = int'(dut.u_twiddle.gen_pass);
    uop.flush <= 1'b1;

    waited = 0;
    while (retires == retires_before) begin
      @(posedge clk);
      waited++;
      if (waited > 4000) $fatal(1, "ntt: no retire after flush");
    end
    uop.flush <= 1'b0;
    repeat (2) @(posedge clk);
    if (retires != retires_before + 1 || retired_tag !== TagW'(7) || uop.busy) begin
      $error("ntt: flushed micro-op gave %0d retires with tag %h, busy %b",
             retires - retires_before, retired_tag, uop.busy);
      errors++;
    end

    gap = $urandom_range(16, 200);
    enabled = 0;
    repeat (gap) begin
      @(posedge clk);
      if (unit_enable) enabled++;
    end
    if (enabled != 0) begin
      $error("ntt: unit clock ran %0d cycles while idle", enabled);
      errors++;
    end

    label = $sformatf(
        "%s after %s flush at generator pass %0d+%0d (in %0d)",
        next_inverse ? "inverse" : "forward",
        inverse ? "inverse" : "forward",
        flush_pass,
        delay,
        stop_pass
    );
    next_rows = (1 << next_log_n) / LANES;
    place_slots(next_log_n);
    run_one(next_log_n, next_inverse, next_prime, 1'b0, label,
            3 * next_rows * next_log_n / 2 + 1000);
  endtask

  // The unit keeps its twiddle table from one micro-op to the next and forgets it
  // only on a flush, so a repeat of the last transform needs no prime switch and
  // reads earlier than the transform before it
  task automatic run_repeat(int log_n, bit inverse, int prime_index, string label);
    longint unsigned switch_read;
    run_one(log_n, inverse, prime_index, 1'b0, label);
    switch_read = last_first_read;
    run_one(log_n, inverse, prime_index, 1'b0, label);
    if (last_first_read >= switch_read) begin
      $error("ntt: %s log_n=%0d repeat first read after %0d cycles, prime switch %0d", label,
             log_n, last_first_read, switch_read);
      errors++;
    end
  endtask

  initial begin
    int selftest;
    int trial;
    rst_n = 1'b0;
    uop.valid = 1'b0;
    uop.issue = '0;
    uop.flush = 1'b0;
    if (!$value$plusargs("min_log_n=%d", min_log_n)) min_log_n = 12;
    if (!$value$plusargs("max_log_n=%d", max_log_n)) max_log_n = MAX_LOG_N;
    if (!$value$plusargs("stall=%d", spad.stall_percent)) spad.stall_percent = 10;
    if (!$value$plusargs("latency=%d", spad.latency)) spad.latency = 5;
    if (!$value$plusargs("jitter=%d", spad.jitter)) spad.jitter = 3;
    if (!$value$plusargs("write_delay=%d", spad.write_delay)) spad.write_delay = 8;
    spad.bank_conflicts = $test$plusargs("bank_conflicts");
    big_only = $test$plusargs("big_only");
    flush_sweep = $test$plusargs("flush_sweep");
    gate_idle = flush_sweep;
    if (!$value$plusargs("sweep_delays=%d", sweep_delays)) sweep_delays = 40;
    if (!$value$plusargs("sweep_step=%d", sweep_step)) sweep_step = 1;

    selftest = ntt_ref_selftest();
    if (selftest != 0) $fatal(1, "ntt: reference self-test found %0d mismatches", selftest);

    repeat ($urandom_range(3, 8)) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (flush_sweep) begin
      // Every fourth follow-up changes direction, half are one size up, and
      // half keep the prime of the flushed transform
      trial = 0;
      for (int inverse = 0; inverse < 2; inverse++) begin
        foreach (SweepPasses[i]) begin
          for (int delay = 0; delay < sweep_delays; delay++) begin
            flush_idle_run(min_log_n, inverse[0], SweepPasses[i], delay * sweep_step,
                           (trial % 4 >= 2) ? min_log_n + 1 : min_log_n,
                           (trial % 4 == 3) ? !inverse[0] : inverse[0], (trial % 2 == 0) ? 3 : 1);
            trial++;
          end
        end
      end
    end else if (!big_only) begin
      place_slots(min_log_n);
      reset_mid_run(min_log_n);
      flush_mid_run(min_log_n, 1, 120);
      flush_mid_run(min_log_n, 120, 2000);
      flush_mid_run(min_log_n, 1, 20);
    end

    for (int log_n = min_log_n; log_n <= max_log_n && !flush_sweep; log_n++) begin
      place_slots(log_n);
      if (big_only && log_n != max_log_n) continue;
      run_one(log_n, 1'b0, 0, 1'b0, "forward");
      run_one(log_n, 1'b1, 0, 1'b1, "inverse");
      if (big_only) continue;
      run_repeat(log_n, 1'b0, 1, "forward");
      run_repeat(log_n, 1'b1, 2, "inverse");
    end

    repeat (4) @(posedge clk);
    if (uop.busy) begin
      $error("ntt: still busy after the last retire");
      errors++;
    end
    $display("ntt: %0d coefficients checked, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
