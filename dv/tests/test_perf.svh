// Performance counters against the records and the probes

  typedef longint unsigned perf_set_t[8];

  function automatic string perf_name(input int unsigned index);
    string names[8] = '{"PERF_CYCLES", "PERF_RD_BEATS", "PERF_NTT_OFF", "PERF_BCONV_OFF", "PERF_LANES_OFF",
                        "PERF_DMA_OFF", "PERF_DEAD_BANKS", "PERF_AWAKE_BANKS"};
    return names[index];
  endfunction

  task automatic read_perf_set(output perf_set_t values);
    for (int i = 0; i < 8; i++) read_perf(perf_name(i), values[i]);
  endtask

  // A counter and its probe may differ by the cycles in which one window is open and the
  // other is not, scaled by the most the counter can add in a cycle, plus the counter's lag
  function automatic void expect_near(input string name, input longint unsigned counter,
                                      input longint unsigned probe, input longint unsigned slack);
    longint unsigned gap = (counter > probe) ? counter - probe : probe - counter;
    note("test_perf_counters", $sformatf("%s %0d, probe %0d", name, counter, probe));
    if (gap > slack)
      fail("test_perf_counters", $sformatf("%s is %0d, the probe counted %0d (allowed gap %0d)", name, counter,
                                           probe, slack));
  endfunction

  task automatic test_perf_counters();
    record_t record;
    job_t jobs[2];
    int handle;
    int unsigned slots = (1 << 12) / 2;
    perf_set_t first;
    perf_set_t second;
    perf_set_t later;
    longint unsigned window;
    longint unsigned total_cycles;
    int unsigned gates[4] = '{GATE_NTT, GATE_BCONV, GATE_LANES, GATE_DMA};

    watchdog.set_budget(3_000_000, "perf_counters");
    mem.set_full_bandwidth(20);
    ring_setup(4);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));

    handle = new_case(seed_value * 31 + 1);
    setup_rotsum(handle, 3, 2, 2, 2, 1);
    case_set(handle, "rot0", random.range(1, slots - 2));
    case_set(handle, "conj1", 1);
    case_set(handle, "tag", 32'hfe00_0001);
    if (!load_case(handle, CaseBase, jobs[0])) return;
    handle = new_case(seed_value * 31 + 2);
    setup_rotsum(handle, 2, 2, 1, 1, 1);
    case_set(handle, "rot0", 0);
    case_set(handle, "tag", 32'hfe00_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, jobs[1])) return;

    // Idle cycles count nothing
    cycles(2000);
    read_perf_set(first);
    foreach (first[i]) if (first[i] != 0) fail("test_perf_counters", $sformatf("%s is %0d with no job run", perf_name(i), first[i]));

    // First job, with the probes open while it runs
    post_job(jobs[0]);
    set_enable(1);
    doorbell();
    wait_status("STATUS.RUNNING", 1, 5000);
    read_monitor.start();
    power_monitor.start();
    wait_record(record, 1_000_000);
    read_monitor.stop();
    power_monitor.stop();
    if (record.tag != jobs[0].tag || record.status != constant("ERR_NONE"))
      fail("test_perf_counters", $sformatf("first job: %s", record_text(record)));
    void'(check_outputs(jobs[0]));
    wait_irq(500);
    service_irq(host.field_value("IRQ.DONE", 1));
    read_perf_set(first);
    total_cycles = record.cycles;

    // PERF_CYCLES is exactly the record's cycles; the other counters follow the probes
    if (first[0] != record.cycles)
      fail("test_perf_counters", $sformatf("PERF_CYCLES %0d, the record counts %0d cycles", first[0], record.cycles));
    window = (power_monitor.cycles > first[0]) ? power_monitor.cycles - first[0] : first[0] - power_monitor.cycles;
    note("test_perf_counters", $sformatf("job of %0d cycles, probes open for %0d", first[0], power_monitor.cycles));
    expect_near("PERF_RD_BEATS", first[1], read_monitor.beats, window + 64);
    foreach (gates[i]) expect_near(perf_name(2 + i), first[2 + i], power_monitor.off_cycles[gates[i]], window + 8);
    // The specification does not say whether a waking bank counts as awake, so this pair is
    // only reported
    note("test_perf_counters", $sformatf("PERF_AWAKE_BANKS %0d, probe %0d", first[7],
                                         power_monitor.awake_bank_cycles));
    if (first[6] > first[7]) fail("test_perf_counters", "PERF_DEAD_BANKS above PERF_AWAKE_BANKS");
    if (first[7] > first[0] * BANKS) fail("test_perf_counters", "PERF_AWAKE_BANKS above BANKS times PERF_CYCLES");
    if (first[1] == 0 || first[7] == 0) fail("test_perf_counters", "no read beat or awake bank counted");

    // Nothing counts between jobs
    cycles(3000);
    read_perf_set(later);
    foreach (later[i])
      if (later[i] != first[i])
        fail("test_perf_counters", $sformatf("%s moved from %0d to %0d while idle", perf_name(i), first[i], later[i]));

    // The second job adds its own cycles
    post_job(jobs[1]);
    doorbell();
    finish_job(jobs[1], 600_000, record);
    wait_irq(500);
    service_irq(host.field_value("IRQ.DONE", 1));
    total_cycles += record.cycles;
    read_perf_set(second);
    if (second[0] != total_cycles)
      fail("test_perf_counters", $sformatf("PERF_CYCLES %0d, the two records count %0d cycles", second[0],
                                           total_cycles));
    foreach (second[i])
      if (second[i] < first[i]) fail("test_perf_counters", $sformatf("%s went down", perf_name(i)));

    // PERF_CLEAR sets every counter to zero and leaves CTRL.ENABLE as written
    host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.PERF_CLEAR"));
    read_perf_set(later);
    foreach (later[i]) if (later[i] != 0) fail("test_perf_counters", $sformatf("%s is %0d after PERF_CLEAR", perf_name(i), later[i]));
    host.expect_reg("CTRL", 32'hffff_ffff, constant_field("CTRL.ENABLE"));
    set_enable(0);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
