// Streamed placement: jobs that fit only streamed, each checked against the model's plan

  // A case aimed at the streamed placement must take it, or the test does not reach its case
  function automatic void expect_streamed(input int handle, input string what);
    int calls = snk_model_streamed_calls(handle);
    note("tb", $sformatf("%s: %0d calls streamed, the model expects status %0d", what, calls,
                         snk_model_expect_status(handle)));
    if (calls < 1)
      fail("tb", $sformatf("%s: the model places no call streamed, so the case is not reached", what));
  endfunction

  // The job that meets the abort or the error must be one that the model lets run
  function automatic void expect_first_runs(input job_t job, input string test);
    if (snk_model_expect_status(job.handle) != constant("ERR_NONE"))
      fail(test, $sformatf("the model expects status %0d for the first job, so the case is not reached",
                           snk_model_expect_status(job.handle)));
  endfunction

  // Bytes of a ciphertext as its header in memory gives them
  function automatic longint unsigned ciphertext_bytes(input longint unsigned addr);
    longint unsigned limb = (longint'(1) << snk_tb_mem_byte(addr)) * 9 / 2;
    return 64 + 2 * (snk_tb_mem_byte(addr + 1) + 1) * limb;
  endfunction

  function automatic bit output_meets_input(input job_t job, input int unsigned out);
    longint unsigned input_addr = snk_model_addr(job.handle, "ct_in");
    longint unsigned start = output_addr(job, out);
    longint unsigned finish = start + snk_model_output_size(job.handle);
    return start < input_addr + ciphertext_bytes(input_addr) && finish > input_addr;
  endfunction

  // Outputs written over the input keep it, so only the others are poisoned
  function automatic void poison_apart(input job_t job);
    for (int out = 0; out < snk_model_outputs(job.handle); out++)
      if (!output_meets_input(job, out))
        mem_fill(output_addr(job, out), snk_model_output_size(job.handle), 8'hff);
  endfunction

  function automatic longint unsigned workspace_size(input job_t job);
    snk_desc desc = new();
    desc.load(job.desc);
    return desc.get("DESC_WS_SIZE", 4);
  endfunction

  task automatic stream_memory();
    mem.set_latency(random.range(20, 120), random.range(10, 60));
    mem.set_stalls(random.range(0, 20), random.range(0, 20), random.range(0, 20), random.range(0, 20),
                   random.range(0, 20));
  endtask

  // Jobs in one ring, in order, each bit-exact with the model
  task automatic run_streamed(input job_t jobs[$], input longint unsigned limit);
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    foreach (jobs[i]) poison_apart(jobs[i]);
    foreach (jobs[i]) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    finish_jobs(jobs, limit);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

  // Keyed rotations of a rotation sum by drawn amounts, one of them a conjugation
  function automatic void draw_rotations(input int handle, input int unsigned count);
    int unsigned slots = (1 << 12) / 2;
    for (int r = 0; r < int'(count); r++) case_set(handle, $sformatf("rot%0d", r), random.range(1, slots - 1));
    case_set(handle, $sformatf("conj%0d", random.range(0, count - 1)), 1);
  endfunction

  // A keyed rotation sum that only streams: R = O = 9 on two digits has a key ring of 13
  // entries, so the resident and spilled placements are not tried, and it runs in 3 groups.
  // Three limbs and one special prime keep the run short, and the groups are the same as on more.
  task automatic ring13_case(input int unsigned seed, input int unsigned tag, output int handle);
    handle = new_case(seed);
    setup_rotsum(handle, 2, 1, 2, 9, 9);
    draw_rotations(handle, 9);
    case_set(handle, "tag", tag);
  endtask

  // Few limbs at N = 2^16: n = 3, k = 3, dnum 1 and one keyed rotation take 39 slots resident
  // and 34 spilled of 32. Streamed they take 18 (23 with the extras) and 9 workspace limbs.
  task automatic test_stream_2p16();
    job_t jobs[$];
    job_t job;
    int handle;

    require_log_n(16);
    watchdog.set_budget(30_000_000, "stream_2p16");
    stream_memory();
    handle = new_case(seed_value * 23 + 1);
    case_set(handle, "op", 2);
    case_set(handle, "log_n", 16);
    case_set(handle, "top", 2);
    case_set(handle, "special", 3);
    case_set(handle, "dnum", 1);
    case_set(handle, "rotations", 1);
    case_set(handle, "outputs", 1);
    case_set(handle, "rot0", random.range(1, (1 << 15) - 1));
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h5216_0001);
    if (!load_case(handle, CaseBase, job)) return;
    expect_streamed(handle, "few limbs at 2^16");
    if (workspace_size(job) != 9 * 294_912)
      fail("tb", $sformatf("the model gives %0d bytes of workspace, the worked case 2,654,208",
                           workspace_size(job)));
    jobs.push_back(job);
    run_streamed(jobs, 25_000_000);
  endtask

  // Calls without keys on every limb: rotations by 0 with a rescale, and weights after ModDown
  // with no workspace at all
  task automatic test_stream_unkeyed();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned top = MAX_LIMBS - 1;
    int unsigned special = (MAX_LIMBS + 2) / 3 + 1;

    watchdog.set_budget(40_000_000, "stream_unkeyed");
    stream_memory();

    // R = 2 by 0 and O = 1 with RESCALE: 64 limbs for the outputs that wait for the rescale
    handle = new_case(seed_value * 29 + 1);
    setup_rotsum(handle, top, special, 3, 2, 1);
    case_set(handle, "rot0", 0);
    case_set(handle, "rot1", 0);
    case_set(handle, "rescale", 1);
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h5a0c_0001);
    if (!load_case(handle, CaseBase, job)) return;
    expect_streamed(handle, "rotations by 0 with RESCALE");
    jobs.push_back(job);

    // R = 1 by 0 and O = 3: weights after ModDown in one group, exactly 0 bytes of workspace
    handle = new_case(seed_value * 29 + 2);
    setup_rotsum(handle, top, special, 3, 1, 3);
    case_set(handle, "rot0", 0);
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h5a0c_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
    expect_streamed(handle, "rotation by 0 into three outputs");
    if (workspace_size(job) != 0)
      fail("tb", $sformatf("the model gives %0d bytes of workspace, expected none", workspace_size(job)));
    jobs.push_back(job);
    run_streamed(jobs, 30_000_000);
  endtask

  // A 3x3 layer with G = 16 groups of one channel against 9 kernel rotations, so its kernel
  // call weights after ModDown. Streamed it runs in two groups of rotations, which add their
  // shares into the outputs pool of the workspace.
  task automatic test_stream_layer();
    job_t jobs[$];
    job_t job;
    int handle;

    watchdog.set_budget(40_000_000, "stream_layer");
    stream_memory();
    handle = new_case(seed_value * 37 + 1);
    setup_conv(handle, 12, 2, 2, 2, 16, 32, 4, 16, 1, 3, 2, 0);
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h5c09_0001);
    if (!load_case(handle, CaseBase, job)) return;
    expect_streamed(handle, "layer of 16 groups");
    jobs.push_back(job);
    run_streamed(jobs, 30_000_000);
  endtask

  // Rotation sums whose outputs meet their input, on dnum 2 with one special prime. The plans
  // (groups, copy) are those of n = 5 and k = 3 at a third to a half of the cycles.
  task automatic test_stream_in_place();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned limb = (1 << 12) * 9 / 2;

    watchdog.set_budget(40_000_000, "stream_in_place");
    stream_memory();

    // R = O = 5 on n = 5 in two groups of outputs with output 0 on the input: each group writes
    // its own outputs, so the call copies its input first
    handle = new_case(seed_value * 41 + 1);
    setup_rotsum(handle, 4, 1, 2, 5, 5);
    draw_rotations(handle, 5);
    case_set(handle, "out_shift", 0);
    case_set(handle, "tag", 32'h5e1f_0001);
    if (!load_case(handle, CaseBase, job)) return;
    expect_streamed(handle, "five outputs from the input in two groups");
    jobs.push_back(job);

    // R = 8, O = 9 on n = 3 from the input in two groups of rotations: only the last group
    // writes the outputs, limb by limb after reading the input, so there is no copy
    handle = new_case(seed_value * 41 + 2);
    setup_rotsum(handle, 2, 1, 2, 8, 9);
    draw_rotations(handle, 8);
    case_set(handle, "out_shift", 0);
    case_set(handle, "tag", 32'h5e1f_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
    expect_streamed(handle, "nine outputs from the input after ModDown");
    jobs.push_back(job);

    // R = 6, O = 9 on n = 3 in one group with output 0 one limb past the input, which it meets
    // at another address, so the call copies its input
    handle = new_case(seed_value * 41 + 3);
    setup_rotsum(handle, 2, 1, 2, 6, 9);
    draw_rotations(handle, 6);
    case_set(handle, "out_shift", limb);
    case_set(handle, "tag", 32'h5e1f_0003);
    if (!load_case(handle, CaseBase + 2 * CaseSpacing, job)) return;
    expect_streamed(handle, "nine outputs one limb past the input");
    jobs.push_back(job);
    run_streamed(jobs, 30_000_000);
  endtask

  // Waits for the first write burst of a job into its workspace, which a streamed call makes
  // while it streams, or for the job's record
  task automatic wait_workspace_write(input job_t job, input longint unsigned limit, output bit seen);
    longint unsigned low = snk_model_addr(job.handle, "ws");
    longint unsigned high = low + workspace_size(job);
    longint unsigned record = RecordBase + 64 * job.ring_index + constant("REC_VALID");
    seen = 0;
    for (longint unsigned waited = 0; waited < limit && !seen; waited++) begin
      @(posedge clk_free);
      if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= low && m_axi_awaddr < high) seen = 1;
      if (snk_tb_mem_byte(record) != 0) break;
    end
  endtask

  // Read bursts of the running job in flight on the port, counted from their AR handshake to
  // their last beat while job_watch is set, and its write bursts. Ring fetches and records are
  // left out. The IDs are all 0, so bursts complete in order. reads_low keeps the fewest in
  // flight since a test last set it.
  bit job_watch = 0;
  int unsigned job_reads_in_flight = 0;
  int unsigned job_read_bursts = 0;
  int unsigned job_write_bursts = 0;
  longint unsigned job_read_addr = 0;
  int unsigned reads_low = 0;

  task automatic watch_job_traffic();
    bit job_burst[$];
    job_reads_in_flight = 0;
    job_read_bursts = 0;
    job_write_bursts = 0;
    while (job_watch) begin
      @(posedge clk_free);
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        job_burst.push_back(!(m_axi_araddr >= RingBase && m_axi_araddr < RingBase + 64 * ring_size));
        if (job_burst[$]) begin
          job_reads_in_flight++;
          job_read_bursts++;
          job_read_addr = m_axi_araddr;
        end
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1)
        if (job_burst.size() != 0 && job_burst.pop_front()) job_reads_in_flight--;
      if (job_reads_in_flight < reads_low) reads_low = job_reads_in_flight;
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1 &&
          !(m_axi_awaddr >= RecordBase && m_axi_awaddr < RecordBase + 64 * ring_size))
        job_write_bursts++;
    end
  endtask

  // Waits for a new read burst of the running job that leaves at least the given number in
  // flight, or for its record
  task automatic wait_job_reads(input job_t job, input int unsigned wanted, input longint unsigned limit,
                                output bit seen);
    int unsigned bursts = job_read_bursts;
    longint unsigned record = RecordBase + 64 * job.ring_index + constant("REC_VALID");
    seen = 0;
    for (longint unsigned waited = 0; waited < limit && !seen; waited++) begin
      @(posedge clk_free);
      if (job_read_bursts != bursts && job_reads_in_flight >= wanted) seen = 1;
      else if (snk_tb_mem_byte(record) != 0) break;
    end
  endtask

  // Abort after the running job's first workspace store, with two jobs queued
  task automatic test_stream_abort();
    record_t record;
    job_t jobs[$];
    job_t job;
    int handle;
    bit seen;
    int unsigned wanted;
    int unsigned outstanding;
    longint unsigned stored;
    longint unsigned landed;
    longint unsigned read_addr;
    int unsigned reads_at_record;
    int unsigned writes_at_record;

    watchdog.set_budget(40_000_000, "stream_abort");
    mem.set_latency(120, 60);
    mem.set_stalls(10, 10, 10, 10, 10);
    for (int i = 0; i < 3; i++) begin
      ring13_case(seed_value * 43 + i, 32'h5ab0_0000 + i, handle);
      if (!load_case(handle, CaseBase + i * CaseSpacing, job)) return;
      expect_streamed(job.handle, $sformatf("job %0d", i));
      jobs.push_back(job);
    end

    expect_first_runs(jobs[0], "test_stream_abort");

    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    foreach (jobs[i]) poison_apart(jobs[i]);
    foreach (jobs[i]) post_job(jobs[i]);
    job_watch = 1;
    fork
      watch_job_traffic();
    join_none
    set_enable(1);
    doorbell();
    wait_workspace_write(jobs[0], 20_000_000, seen);
    if (!seen) fail("test_stream_abort", "the running job wrote nothing to its workspace");
    stored = mem.cycle;
    cycles(random.range(0, 3000));

    // Write the abort once 8 to 16 reads of the job are in flight, just after it issues one.
    // That read stays in flight for the read latency (120 cycles and more), longer than the
    // register write takes.
    wanted = random.range(MaxReadBursts / 4, MaxReadBursts / 2);
    wait_job_reads(jobs[0], wanted, 2_000_000, seen);
    if (!seen)
      fail("test_stream_abort", $sformatf("the running job never had %0d reads in flight after its first store",
                                          wanted));
    outstanding = job_reads_in_flight;
    reads_low = outstanding;
    landed = mem.cycle;
    read_addr = job_read_addr;
    host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT"));
    note("test_stream_abort", $sformatf(
         "abort written %0d cycles after the first workspace store and a read at %h, %0d reads in flight (%0d or more up to the write response)",
         landed - stored, read_addr, outstanding, reads_low));

    // A job with a read in flight has not finished, so the abort must stop it
    if (reads_low == 0)
      fail("test_stream_abort", "no read of the job was in flight while the abort was written, so the case is not reached");
    expect_record(jobs[0].tag, constant("ERR_ABORT"), 2_000_000, record);
    expect_quiet("test_stream_abort");
    if (job_reads_in_flight != 0)
      fail("test_stream_abort", $sformatf("%0d reads of the job in flight at its record", job_reads_in_flight));
    reads_at_record = job_read_bursts;
    writes_at_record = job_write_bursts;
    for (int i = 1; i < 3; i++) expect_record(jobs[i].tag, constant("ERR_CANCELLED"), 2000, record);
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(constant("ERR_ABORT"));
    if (!mem.idle()) fail("test_stream_abort", "memory transactions outstanding after the abort was posted");
    wait_irq(100);
    service_irq(host.field_value("IRQ.ERROR", 1) | host.field_value("IRQ.DONE", 1));
    clear_error();

    // Nothing but records may follow the aborted job's record while the engine is halted
    if (job_read_bursts != reads_at_record || job_write_bursts != writes_at_record)
      fail("test_stream_abort", $sformatf("%0d reads and %0d writes issued after the aborted job's record",
                                          job_read_bursts - reads_at_record, job_write_bursts - writes_at_record));
    job_watch = 0;

    // A cancelled job then streams cleanly
    stream_memory();
    post_job(jobs[1]);
    doorbell();
    finish_job(jobs[1], 20_000_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

  // A read error on the first load from the workspace, which comes back only after a store,
  // with two jobs queued
  task automatic test_stream_rd_error();
    record_t record;
    job_t jobs[$];
    job_t job;
    int handle;

    watchdog.set_budget(40_000_000, "stream_rd_error");
    stream_memory();
    for (int i = 0; i < 3; i++) begin
      ring13_case(seed_value * 47 + i, 32'h5ae0_0000 + i, handle);
      if (!load_case(handle, CaseBase + i * CaseSpacing, job)) return;
      expect_streamed(job.handle, $sformatf("job %0d", i));
      jobs.push_back(job);
    end
    expect_first_runs(jobs[0], "test_stream_rd_error");

    mem.add_error_range(snk_model_addr(jobs[0].handle, "ws"), workspace_size(jobs[0]), random.chance(50),
                        1, 0);
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    foreach (jobs[i]) poison_apart(jobs[i]);
    foreach (jobs[i]) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    expect_record(jobs[0].tag, constant("ERR_AXI_RD"), 20_000_000, record);
    expect_quiet("test_stream_rd_error");
    for (int i = 1; i < 3; i++) expect_record(jobs[i].tag, constant("ERR_CANCELLED"), 2000, record);
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(constant("ERR_AXI_RD"));
    if (!mem.idle()) fail("test_stream_rd_error", "memory transactions outstanding after the error was posted");
    wait_irq(100);
    service_irq(host.field_value("IRQ.ERROR", 1) | host.field_value("IRQ.DONE", 1));
    mem.clear_error_ranges();
    clear_error();

    post_job(jobs[1]);
    doorbell();
    finish_job(jobs[1], 20_000_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

  // Every workspace pool of a streamed call at once, with exactly its workspace and one beat
  // less. R = 8, O = 9, n = 3, k = 1, dnum 2, output 0 one limb past the input: two groups of
  // J = 4 after ModDown need 3 + 2*4*1 + 2*9*3 + (2*1 + 1*3) + 2*3 = 76 limbs.
  task automatic test_stream_ws_size();
    job_t jobs[$];
    job_t job;
    int handle;
    longint unsigned need = 76 * (1 << 12) * 9 / 2;
    longint unsigned sizes[2] = '{need, need - 64};
    int unsigned codes[2];

    codes[0] = constant("ERR_NONE");
    codes[1] = constant("ERR_CAPACITY");
    watchdog.set_budget(30_000_000, "stream_ws_size");
    stream_memory();
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);
    foreach (sizes[i]) begin
      handle = new_case(seed_value * 53 + i);
      setup_rotsum(handle, 2, 1, 2, 8, 9);
      draw_rotations(handle, 8);
      case_set(handle, "out_shift", (1 << 12) * 9 / 2);
      case_set(handle, "ws_size", sizes[i]);
      case_set(handle, "tag", 32'h5b5e_0001 + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, job)) return;
      expect_streamed(handle, $sformatf("workspace of %0d bytes", sizes[i]));

      // The model and the formula must agree before the engine is judged
      if (snk_model_expect_status(handle) != codes[i])
        fail("tb", $sformatf("workspace %0d: model expects status %0d, the formula gives %0d",
                             sizes[i], snk_model_expect_status(handle), codes[i]));

      jobs.delete();
      jobs.push_back(job);
      poison_apart(job);
      post_job(job);
      doorbell();
      finish_jobs(jobs, 20_000_000);
      snk_model_free(handle);
    end
  endtask

  // Busy cycles of a unit are the cycles of the run with its clock enable on
  task automatic report_stream_run(input string where, output real read_percent);
    longint unsigned running;
    longint unsigned beats;
    longint unsigned off[4];
    longint unsigned dead_banks;
    longint unsigned awake_banks;
    string names[4] = '{"NTT", "base converter", "lanes", "mover"};
    string line = "";

    read_perf("PERF_CYCLES", running);
    read_perf("PERF_RD_BEATS", beats);
    read_perf("PERF_NTT_OFF", off[GATE_NTT]);
    read_perf("PERF_BCONV_OFF", off[GATE_BCONV]);
    read_perf("PERF_LANES_OFF", off[GATE_LANES]);
    read_perf("PERF_DMA_OFF", off[GATE_DMA]);
    read_perf("PERF_DEAD_BANKS", dead_banks);
    read_perf("PERF_AWAKE_BANKS", awake_banks);
    read_percent = 0.0;
    if (running == 0) begin
      fail(where, "PERF_CYCLES is zero after the run");
      return;
    end
    read_percent = 100.0 * real'(beats) / real'(running);
    note(where, $sformatf("counters: %0d cycles, %0d read beats, read data %0.1f%%", running, beats,
                          read_percent));
    foreach (names[gate]) begin
      if (off[gate] > running) fail(where, $sformatf("%s off %0d cycles of %0d", names[gate], off[gate], running));
      line = {line, $sformatf("%s%s %0d busy, %0.1f%% off", (gate == 0) ? "" : "; ", names[gate],
                              running - off[gate], 100.0 * real'(off[gate]) / real'(running))};
    end
    note(where, {"clock enables: ", line});
    note(where, $sformatf("banks: %0d dead and %0d awake bank-cycles, %0.1f banks awake on average",
                          dead_banks, awake_banks, real'(awake_banks) / real'(running)));
    note(where, $sformatf(
         "probes: %0d cycles, read data %0.1f%%, NTT off %0.1f%%, base converter off %0.1f%%, lanes off %0.1f%%, mover off %0.1f%%, %0d dead bank-cycles, peak %0d live and %0d awake banks",
         read_monitor.cycles, read_monitor.percent(), power_monitor.off_percent(GATE_NTT),
         power_monitor.off_percent(GATE_BCONV), power_monitor.off_percent(GATE_LANES),
         power_monitor.off_percent(GATE_DMA), power_monitor.dead_bank_cycles, power_monitor.peak_live,
         power_monitor.peak_awake));

    // Counters and probes must agree within a few cycles of window edges
    if (beats > read_monitor.beats + 64 || read_monitor.beats > beats + 64)
      fail(where, $sformatf("PERF_RD_BEATS %0d, monitor counted %0d", beats, read_monitor.beats));
    foreach (names[gate]) begin
      real counted = 100.0 * real'(off[gate]) / real'(running);
      if (counted > power_monitor.off_percent(gate) + 1.0 || counted < power_monitor.off_percent(gate) - 1.0)
        fail(where, $sformatf("%s off %0.1f%% by its counter, %0.1f%% by the clock-enable probe", names[gate],
                              counted, power_monitor.off_percent(gate)));
    end
    if (dead_banks < power_monitor.dead_bank_cycles)
      fail(where, $sformatf("PERF_DEAD_BANKS %0d below the probe's %0d", dead_banks,
                            power_monitor.dead_bank_cycles));
    if (power_monitor.dead_bank_cycles != 0)
      fail(where, $sformatf("probe saw %0d dead bank-cycles, first bank %0d at cycle %0d",
                            power_monitor.dead_bank_cycles, power_monitor.first_dead_bank,
                            power_monitor.first_dead_cycle));
  endtask

  // One long streamed job with the counters cleared and the monitors over its whole run
  task automatic run_stream_measured(input string where, input job_t job, input longint unsigned limit,
                                     output real read_percent);
    record_t record;
    ring_setup(4);
    poison_apart(job);
    post_job(job);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    host.write_reg("CTRL", constant_field("CTRL.PERF_CLEAR"));
    set_enable(1);
    doorbell();
    wait_status("STATUS.RUNNING", 1, 2000);
    read_monitor.start();
    power_monitor.start();
    finish_job(job, limit, record);
    read_monitor.stop();
    power_monitor.stop();
    note(where, $sformatf("job took %0d cycles, status %0d", record.cycles, record.status));
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    report_stream_run(where, read_percent);
  endtask

  // The budget run of the streamed placement: n = 32, k = 12, dnum 3, eight keyed rotations and
  // O = 1 at N = 2^16 with full bandwidth. The model's plan is J = 1, H = 1, T_d = 5 and two
  // digit buffers in 31 slots, and the call reads 17.48 M beats, so read data on 80% of cycles
  // means about 21.9 M cycles.
  task automatic test_stream_rotsum_2p16();
    job_t job;
    int handle;
    real read_percent;

    require_log_n(16);
    watchdog.set_budget(60_000_000, "stream_rotsum_2p16");
    lean_cases = 1;
    mem.set_full_bandwidth(200);
    handle = new_case(seed_value * 59 + 1);
    case_set(handle, "op", 2);
    case_set(handle, "log_n", 16);
    case_set(handle, "top", 31);
    case_set(handle, "special", 12);
    case_set(handle, "dnum", 3);
    case_set(handle, "rotations", 8);
    case_set(handle, "outputs", 1);
    for (int r = 0; r < 7; r++) case_set(handle, $sformatf("rot%0d", r), 1 << r);
    case_set(handle, "rot7", (1 << 15) - 1);
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h5216_0020);
    if (!load_case(handle, CaseBase, job)) return;
    expect_streamed(handle, "32 limbs at 2^16");
    if (workspace_size(job) != 56 * 294_912)
      fail("tb", $sformatf("the model gives %0d bytes of workspace, the plan 56 limbs (16,515,072 bytes)",
                           workspace_size(job)));
    run_stream_measured("test_stream_rotsum_2p16", job, 58_000_000, read_percent);
    if (read_percent < 80.0)
      fail("test_stream_rotsum_2p16", $sformatf("read data on %0.1f%% of cycles, aim 80%%", read_percent));
    snk_model_free(handle);
  endtask

  // A 3x3 layer at N = 2^16 on 32 limbs: one channel of 128x256 in, one out, stride 1. The
  // kernel call streams eight keyed rotations as the budget run does, and the group's rescale,
  // the placement by 0 and the final rescale stream without keys. We keep it to one keyed call
  // so that it runs about as long as the budget run. A channel sum, a second group or a
  // replication each adds a keyed call that reads about 1,600 limbs (7.4 M beats).
  task automatic test_stream_conv_2p16();
    job_t job;
    int handle;
    real read_percent;

    require_log_n(16);
    watchdog.set_budget(80_000_000, "stream_conv_2p16");
    lean_cases = 1;
    mem.set_full_bandwidth(200);
    handle = new_case(seed_value * 61 + 1);
    setup_conv(handle, 16, 31, 12, 3, 128, 256, 1, 1, 1, 3, 1, 0);
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h5216_0c01);
    if (!load_case(handle, CaseBase, job)) return;
    expect_streamed(handle, "layer on 32 limbs at 2^16");
    run_stream_measured("test_stream_conv_2p16", job, 78_000_000, read_percent);
    snk_model_free(handle);
  endtask

  // A 3x3 layer at N = 2^16 on 32 limbs with a keyed call of every kind: two channels of 64x128
  // in and out, stride 1, so p = 2, G = 1 and m = 2. The kernel call streams eight keyed
  // rotations, and the channel sum, the placement of copy 1 and the replication one each.
  task automatic test_stream_layer_2p16();
    job_t job;
    int handle;
    real read_percent;

    require_log_n(16);
    watchdog.set_budget(120_000_000, "stream_layer_2p16");
    lean_cases = 1;
    mem.set_full_bandwidth(200);
    handle = new_case(seed_value * 67 + 1);
    setup_conv(handle, 16, 31, 12, 3, 64, 128, 2, 2, 1, 3, 1, 0);
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h5216_0c02);
    if (!load_case(handle, CaseBase, job)) return;
    expect_streamed(handle, "two-channel layer on 32 limbs at 2^16");
    run_stream_measured("test_stream_layer_2p16", job, 118_000_000, read_percent);
    snk_model_free(handle);
  endtask
