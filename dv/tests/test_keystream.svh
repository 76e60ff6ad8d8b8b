// Key streaming: the read-bandwidth and power targets, and an abort with bursts in flight

  task automatic setup_keystream(input int handle, input int unsigned log_n);
    case_set(handle, "op", 2);
    case_set(handle, "log_n", log_n);
    case_set(handle, "top", 11);
    case_set(handle, "special", 4);
    case_set(handle, "dnum", 3);
    case_set(handle, "rotations", 8);
    case_set(handle, "outputs", 1);
    for (int r = 0; r < 8; r++) case_set(handle, $sformatf("rot%0d", r), 1 << r);
  endtask

  // Targets: read data on at least 90% of cycles, NTT and base converter clocks off at least 60%,
  // and no bank awake without live data beyond sleep entry
  task automatic test_keystream();
    record_t record;
    job_t job;
    int handle;
    longint unsigned running;
    longint unsigned beats;
    longint unsigned ntt_off;
    longint unsigned bconv_off;
    longint unsigned dead_banks;
    longint unsigned awake_banks;
    real read_percent;
    real ntt_percent;
    real bconv_percent;

    watchdog.set_budget(4_000_000, "keystream");
    require_log_n(14);
    mem.set_full_bandwidth(200);
    handle = new_case(seed_value);
    setup_keystream(handle, 14);
    if (!load_case(handle, CaseBase, job)) return;
    ring_setup(4);
    post_job(job);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    host.write_reg("CTRL", constant_field("CTRL.PERF_CLEAR"));
    set_enable(1);
    doorbell();
    wait_status("STATUS.RUNNING", 1, 2000);
    read_monitor.start();
    power_monitor.start();
    wait_irq(3_900_000);
    if (irq !== 1'b1) diagnose("test_keystream");
    read_monitor.stop();
    power_monitor.stop();
    finish_job(job, 100, record);
    service_irq(host.field_value("IRQ.DONE", 1));

    // Counters of the engine
    read_perf("PERF_CYCLES", running);
    read_perf("PERF_RD_BEATS", beats);
    read_perf("PERF_NTT_OFF", ntt_off);
    read_perf("PERF_BCONV_OFF", bconv_off);
    read_perf("PERF_DEAD_BANKS", dead_banks);
    read_perf("PERF_AWAKE_BANKS", awake_banks);
    if (running == 0) begin
      fail("test_keystream", "PERF_CYCLES is zero after the run");
      return;
    end
    read_percent = 100.0 * real'(beats) / real'(running);
    ntt_percent = 100.0 * real'(ntt_off) / real'(running);
    bconv_percent = 100.0 * real'(bconv_off) / real'(running);
    note("test_keystream", $sformatf(
         "counters: %0d cycles, read data %0.1f%%, NTT off %0.1f%%, base converter off %0.1f%%, %0d dead and %0d awake bank-cycles",
         running, read_percent, ntt_percent, bconv_percent, dead_banks, awake_banks));
    note("test_keystream", $sformatf(
         "probes: %0d cycles, read data %0.1f%%, NTT off %0.1f%%, base converter off %0.1f%%, %0d dead bank-cycles, peak %0d live and %0d awake banks",
         read_monitor.cycles, read_monitor.percent(), power_monitor.off_percent(GATE_NTT),
         power_monitor.off_percent(GATE_BCONV), power_monitor.dead_bank_cycles, power_monitor.peak_live,
         power_monitor.peak_awake));

    // Targets, from the counters
    if (read_percent < 90.0) fail("test_keystream", $sformatf("read data on %0.1f%% of cycles, target 90%%", read_percent));
    if (ntt_percent < 60.0) fail("test_keystream", $sformatf("NTT clock off %0.1f%%, target 60%%", ntt_percent));
    if (bconv_percent < 60.0)
      fail("test_keystream", $sformatf("base converter clock off %0.1f%%, target 60%%", bconv_percent));

    // Counters and probes must agree within a few cycles of window edges
    if (beats != read_monitor.beats && (beats > read_monitor.beats + 64 || read_monitor.beats > beats + 64))
      fail("test_keystream", $sformatf("PERF_RD_BEATS %0d, monitor counted %0d", beats, read_monitor.beats));
    if (ntt_percent > power_monitor.off_percent(GATE_NTT) + 1.0 ||
        ntt_percent < power_monitor.off_percent(GATE_NTT) - 1.0)
      fail("test_keystream", "PERF_NTT_OFF disagrees with the clock-enable probe");
    if (bconv_percent > power_monitor.off_percent(GATE_BCONV) + 1.0 ||
        bconv_percent < power_monitor.off_percent(GATE_BCONV) - 1.0)
      fail("test_keystream", "PERF_BCONV_OFF disagrees with the clock-enable probe");
    // The counter also counts sleep entry, so it may only exceed the probe
    if (dead_banks < power_monitor.dead_bank_cycles)
      fail("test_keystream", $sformatf("PERF_DEAD_BANKS %0d below the probe's %0d", dead_banks,
                                       power_monitor.dead_bank_cycles));
    if (power_monitor.dead_bank_cycles != 0)
      fail("test_keystream", $sformatf("probe saw %0d dead bank-cycles, first bank %0d at cycle %0d",
                                       power_monitor.dead_bank_cycles, power_monitor.first_dead_bank,
                                       power_monitor.first_dead_cycle));
    snk_model_free(handle);
  endtask

  // Abort while keys stream with many bursts outstanding, then a clean job
  task automatic test_abort_keystream();
    record_t record;
    job_t jobs[2];
    int handle;
    int unsigned log_n = (MAX_LOG_N < 14) ? MAX_LOG_N : 14;

    watchdog.set_budget(3_000_000, "abort_keystream");
    mem.set_full_bandwidth(200);
    handle = new_case(seed_value);
    setup_keystream(handle, log_n);

    // The target run's 12 limbs do not fit a 2^12 build, so it streams the keys of 5 limbs
    if (log_n < 14) begin
      case_set(handle, "top", 4);
      case_set(handle, "special", 3);
      case_set(handle, "dnum", 2);
    end
    case_set(handle, "tag", 32'hab5e_0001);
    if (!load_case(handle, CaseBase, jobs[0])) return;
    handle = new_case(seed_value + 1);
    case_set(handle, "op", 2);
    case_set(handle, "log_n", 12);
    case_set(handle, "rotations", 2);
    case_set(handle, "tag", 32'hab5e_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, jobs[1])) return;
    ring_setup(4);
    post_job(jobs[0]);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);
    doorbell();

    // Into the rotation loop, then wait for a deep read queue
    wait_status("STATUS.RUNNING", 1, 2000);
    cycles(random.range(20_000, 120_000));
    for (int waited = 0; mem.reads_outstanding < MaxReadBursts / 2; waited++) begin
      if (waited == 200_000) begin
        fail("test_abort_keystream", "the read queue never filled halfway");
        diagnose("test_abort_keystream");
        break;
      end
      @(posedge clk_free);
    end
    note("test_abort_keystream", $sformatf("abort with %0d reads and %0d writes outstanding",
                                           mem.reads_outstanding, mem.writes_outstanding));
    host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT"));
    expect_record(jobs[0].tag, constant("ERR_ABORT"), 20_000, record);

    // Nothing of the aborted job arrives after its record
    expect_quiet("test_abort_keystream");
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(constant("ERR_ABORT"));
    service_irq(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    clear_error();

    mem.set_latency(50, 25);
    post_job(jobs[1]);
    doorbell();
    finish_job(jobs[1], 600_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

  // NTT speed: every 2^16 transform within 17,000 cycles of issue
  task automatic test_ntt_speed();
    record_t record;
    job_t job;
    int handle;

    watchdog.set_budget(3_000_000, "ntt_speed");
    require_log_n(16);
    mem.set_full_bandwidth(100);
    handle = new_case(seed_value);
    case_set(handle, "op", 2);
    case_set(handle, "log_n", 16);
    case_set(handle, "top", 1);
    case_set(handle, "special", 2);
    case_set(handle, "dnum", 1);
    case_set(handle, "rotations", 1);
    case_set(handle, "rot0", 1);
    if (!load_case(handle, CaseBase, job)) return;
    ring_setup(4);
    post_job(job);
    set_enable(1);
    doorbell();
    finish_job(job, 2_800_000, record);
    ntt_monitor.report();
    if (ntt_monitor.transforms[16] == 0) fail("test_ntt_speed", "no 2^16 transform was seen");
    else if (ntt_monitor.worst[16] > 17000)
      fail("test_ntt_speed", $sformatf("slowest 2^16 transform took %0d cycles, target 17,000",
                                       ntt_monitor.worst[16]));
    snk_model_free(handle);
  endtask
