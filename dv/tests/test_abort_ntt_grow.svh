// Aborts in the NTT transforms of a job, each followed by a clean job at another ring degree

  // Every cycle of a window early in pass 1 of transform 0 at N = 2^12. A flush in these cycles can
  // leave seeds of a later pass ready for the larger transform that follows.
  function automatic void abort_ntt_grow_points(output abort_point_t points[$]);
    points.delete();
    for (longint unsigned offset = 140; offset <= 147; offset++) add_abort_point(points, 0, offset);
  endfunction

  // The other way round, at N = 2^13 followed by 2^12
  function automatic void abort_ntt_shrink_points(output abort_point_t points[$]);
    points.delete();
    add_abort_point(points, 0, pass_middle(0, 0));
    add_abort_point(points, 0, pass_middle(0, 1));
    add_abort_point(points, 1, pass_middle(1, 1));
  endfunction

  // The first transform after the aborted job's must be the checked job's, at its own size
  task automatic abort_ntt_expect_next(input int unsigned history, input int unsigned transform,
                                       input int unsigned aborted_log_n, input int unsigned checked_log_n);
    int unsigned index = history;
    while (index < ntt_monitor.history_log_n.size() && ntt_monitor.history_log_n[index] == aborted_log_n)
      index++;
    if (index < history + transform + 1 || index >= ntt_monitor.history_log_n.size() ||
        ntt_monitor.history_log_n[index] != checked_log_n)
      fail("test_abort_ntt_grow", $sformatf("%0d transforms at N = 2^%0d before the checked job, then %s",
                                            index - history, aborted_log_n,
                                            (index < ntt_monitor.history_log_n.size()) ?
                                            $sformatf("N = 2^%0d", ntt_monitor.history_log_n[index]) :
                                            "none"));
  endtask

  task automatic abort_ntt_sweep(input job_t aborted[$], input job_t checked[$], input abort_point_t sweep[$],
                                 input longint unsigned aborted_cycles, input longint unsigned checked_cycles,
                                 input int unsigned aborted_log_n, input int unsigned checked_log_n);
    foreach (sweep[index]) begin
      int unsigned history = ntt_monitor.history_log_n.size();
      int hangs = abort_ntt_hangs;
      abort_ntt_point(aborted, checked[index % checked.size()], sweep[index], aborted_cycles,
                      4 * checked_cycles);
      if (abort_ntt_hangs == hangs)
        abort_ntt_expect_next(history, sweep[index].transform, aborted_log_n, checked_log_n);
    end
  endtask

  task automatic test_abort_ntt_grow();
    job_t jobs_2p12[$];
    job_t jobs_2p13[$];
    job_t job;
    bit loaded;
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    longint unsigned cycles_2p12;
    longint unsigned cycles_2p13;
    longint unsigned start_2p13[$];
    longint unsigned span_2p13[$];
    int unsigned log_n_2p13[$];
    abort_point_t sweep[$];

    require_log_n(13);
    watchdog.set_budget(400_000, "abort_ntt_grow reference");
    host.max_delay = 0;
    mem.set_latency(1, 1);
    mem.set_jitter(11, 11);
    ring_setup(32);
    host.write_reg("IRQ_ENABLE", both);
    set_enable(1);
    for (int i = 0; i < 3; i++) begin
      abort_ntt_case(seed_value * 73 + i, 32'had71_0000 + i, CaseBase + i * CaseSpacing, job, loaded, 12);
      if (!loaded) return;
      jobs_2p12.push_back(job);
      abort_ntt_case(seed_value * 73 + 8 + i, 32'had71_0010 + i, CaseBase + (3 + i) * CaseSpacing, job,
                     loaded, 13);
      if (!loaded) return;
      jobs_2p13.push_back(job);
    end

    // References, the larger job's kept for the second sweep
    abort_ntt_reference(jobs_2p13[0], cycles_2p13);
    start_2p13 = ntt_ref_start;
    span_2p13 = ntt_ref_span;
    log_n_2p13 = ntt_ref_log_n;
    abort_ntt_reference(jobs_2p12[0], cycles_2p12);
    if (ntt_ref_start.size() < 2 || start_2p13.size() < 2) begin
      fail("test_abort_ntt_grow", "a reference job ran fewer than two transforms");
      return;
    end

    // Aborts at N = 2^12, checked jobs at 2^13
    abort_ntt_clear_tally();
    abort_ntt_grow_points(sweep);
    abort_ntt_sweep(jobs_2p12, jobs_2p13, sweep, cycles_2p12, cycles_2p13, 12, 13);
    abort_ntt_report();
    if (abort_ntt_landed[1] == 0) fail("test_abort_ntt_grow", "no abort landed in pass 1");

    // Aborts at N = 2^13, checked jobs at 2^12
    ntt_ref_start = start_2p13;
    ntt_ref_span = span_2p13;
    ntt_ref_log_n = log_n_2p13;
    abort_ntt_clear_tally();
    abort_ntt_shrink_points(sweep);
    abort_ntt_sweep(jobs_2p13, jobs_2p12, sweep, cycles_2p13, cycles_2p12, 13, 12);
    abort_ntt_report();

    foreach (jobs_2p12[i]) snk_model_free(jobs_2p12[i].handle);
    foreach (jobs_2p13[i]) snk_model_free(jobs_2p13[i].handle);
  endtask
