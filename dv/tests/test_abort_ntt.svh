// Aborts swept over the NTT transforms of a running job, each followed by a clean job

  // Transforms of the reference job, in cycles from its doorbell
  longint unsigned ntt_ref_start[$];
  longint unsigned ntt_ref_span[$];
  int unsigned ntt_ref_log_n[$];

  // Tally of a sweep
  int abort_ntt_point_count;
  int abort_ntt_hangs;
  int abort_ntt_finished;
  int abort_ntt_outside;
  int abort_ntt_landed[32];

  // Keyed rotation sum on one limb: k = 1, dnum 1, Galois element 5^2, O = 1
  task automatic abort_ntt_case(input int unsigned seed, input int unsigned tag, input longint unsigned base,
                                output job_t job, output bit loaded, input int unsigned log_n = 12);
    int handle = new_case(seed);
    setup_rotsum(handle, 0, 1, 1, 1, 1);
    case_set(handle, "log_n", log_n);
    case_set(handle, "rot0", 2);
    case_set(handle, "irq", 1);
    case_set(handle, "tag", tag);
    loaded = load_case(handle, base, job);
  endtask

  // Unlike wait_record, a record that does not come leaves the test running, so the sweep can
  // reset the engine and go on to its next point
  task automatic wait_record_within(input longint unsigned limit, output bit arrived);
    longint unsigned addr = RecordBase + 64 * next_record;
    longint unsigned waited = 0;
    arrived = 0;
    while (snk_tb_mem_byte(addr + constant("REC_VALID")) == 0) begin
      if (waited >= limit) return;
      @(posedge clk_free);
      waited++;
    end
    arrived = 1;
  endtask

  task automatic abort_ntt_restart(input int unsigned irq_enable);
    engine_reset(16);
    cycles(2 * DrainCycles);
    ring_setup(32);
    host.write_reg("IRQ_ENABLE", irq_enable);
    set_enable(1);
  endtask

  typedef struct {
    int unsigned     transform;
    longint unsigned offset;
  } abort_point_t;

  // Cycles from the write to its acceptance, with the host's delays off
  localparam int unsigned AbortNttLead = 2;

  // Offset of the middle of a pass of a reference transform
  function automatic longint unsigned pass_middle(input int unsigned transform, input int unsigned pass);
    return ntt_ref_span[transform] * (2 * pass + 1) / (2 * ntt_ref_log_n[transform]);
  endfunction

  function automatic void add_abort_point(inout abort_point_t points[$], input int unsigned transform,
                                          input longint unsigned offset);
    abort_point_t point;
    if (transform >= ntt_ref_span.size()) return;
    point.transform = transform;
    point.offset = offset;
    points.push_back(point);
  endfunction

  // Every cycle of a window late in the last pass of the second transform, and on the full build
  // of one early in its pass 1, then the middles of passes 0 to 2 and of a later pass elsewhere.
  // An abort meets twiddle chains in flight in only a few cycles of a pass, so the windows are
  // swept cycle by cycle. The reduced build's passes are eight times as long, and its pass 1
  // window is left out to keep the row short.
  function automatic void abort_ntt_points(output abort_point_t points[$]);
    longint unsigned span = (ntt_ref_span.size() > 1) ? ntt_ref_span[1] : 0;
    points.delete();
    if (LANES == 64)
      for (longint unsigned offset = 120; offset <= 138; offset++) add_abort_point(points, 1, offset);
    for (longint unsigned offset = span - 100; offset <= span - 92; offset++)
      add_abort_point(points, 1, offset);
    if (LANES == 64) begin
      add_abort_point(points, 0, pass_middle(0, 0));
      add_abort_point(points, 2, pass_middle(2, 2));
      add_abort_point(points, 3, pass_middle(3, 1));
      add_abort_point(points, 5, pass_middle(5, 7));
    end else begin
      for (int unsigned transform = 0; transform < 2; transform++)
        for (int unsigned pass = 0; pass < 3; pass++)
          add_abort_point(points, transform, pass_middle(transform, pass));
      add_abort_point(points, 2, pass_middle(2, 5));
      add_abort_point(points, 4, pass_middle(4, 11));
    end
  endfunction

  // Pass of a reference transform that an offset from its start falls in
  function automatic int unsigned ntt_pass(input int unsigned transform, input longint unsigned offset);
    longint unsigned pass = offset * ntt_ref_log_n[transform] / ntt_ref_span[transform];
    return (pass >= ntt_ref_log_n[transform]) ? ntt_ref_log_n[transform] - 1 : int'(pass);
  endfunction

  // Runs a job alone and keeps the start, length and size of each of its transforms
  task automatic abort_ntt_reference(input job_t job, output longint unsigned job_cycles);
    record_t record;
    int unsigned first;
    longint unsigned doorbell_cycle;

    ntt_ref_start.delete();
    ntt_ref_span.delete();
    ntt_ref_log_n.delete();
    poison_outputs(job);
    post_job(job);
    first = ntt_monitor.history_start.size();
    doorbell_cycle = ntt_monitor.cycle;
    doorbell();
    finish_job(job, 200_000, record);
    job_cycles = ntt_monitor.cycle - doorbell_cycle;
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    for (int i = first; i < ntt_monitor.history_start.size(); i++) begin
      ntt_ref_start.push_back(ntt_monitor.history_start[i] - doorbell_cycle);
      ntt_ref_span.push_back(ntt_monitor.history_retire[i] - ntt_monitor.history_start[i]);
      ntt_ref_log_n.push_back(ntt_monitor.history_log_n[i]);
      note("test_abort_ntt", $sformatf("transform %0d: N = 2^%0d from cycle %0d for %0d cycles", i - first,
                                       ntt_ref_log_n[$], ntt_ref_start[$], ntt_ref_span[$]));
    end
    note("test_abort_ntt", $sformatf("reference job: %0d cycles from doorbell to record, %0d transforms",
                                     job_cycles, ntt_ref_start.size()));
  endtask

  function automatic void abort_ntt_clear_tally();
    abort_ntt_point_count = 0;
    abort_ntt_hangs = 0;
    abort_ntt_finished = 0;
    abort_ntt_outside = 0;
    foreach (abort_ntt_landed[i]) abort_ntt_landed[i] = 0;
  endfunction

  // One sweep point. The records of the aborted jobs must come within four times job_cycles and
  // the checked job's record within checked_limit.
  task automatic abort_ntt_point(input job_t jobs[$], input job_t checked, input abort_point_t point,
                                 input longint unsigned job_cycles, input longint unsigned checked_limit);
    record_t record;
    bit arrived;
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    int unsigned abort_value = constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT");
    longint unsigned recovery_limit = 4 * job_cycles;
    int unsigned head;
    int unsigned transform = point.transform;
    longint unsigned target = point.offset;
    longint unsigned base;
    longint unsigned waited = 0;
    longint unsigned accept_cycle = 0;
    longint unsigned accept_start = 0;
    longint unsigned accept_started = 0;
    int unsigned accept_in_flight = 0;
    int unsigned landing;
    bit on_target;
    bit stopped = 0;
    string where;

    where = $sformatf("point %0d (transform %0d, offset %0d)", abort_ntt_point_count, transform, target);
    watchdog.set_budget(recovery_limit + checked_limit + 4 * DrainCycles + 100_000, "abort_ntt point");
    abort_ntt_point_count++;
    foreach (jobs[i]) begin
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
    end
    base = ntt_monitor.started;
    doorbell();

    // Wait for the transform, then abort at the aimed offset into it
    while (ntt_monitor.started < base + transform + 1 && waited < 2 * job_cycles) begin
      @(posedge clk_free);
      waited++;
    end
    if (ntt_monitor.started < base + transform + 1) begin
      fail("test_abort_ntt", $sformatf("%s: the transform did not start within %0d cycles", where,
                                       2 * job_cycles));
      abort_ntt_restart(both);
      return;
    end
    cycles((target > AbortNttLead) ? int'(target - AbortNttLead) : 0);
    fork
      host.write_reg("CTRL", abort_value);
      begin
        do @(posedge clk_free); while (!(s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1));
        accept_cycle = ntt_monitor.cycle;
        accept_start = ntt_monitor.start_cycle;
        accept_started = ntt_monitor.started;
        accept_in_flight = ntt_monitor.in_flight();
      end
    join
    on_target = accept_in_flight != 0 && accept_started == base + transform + 1;
    landing = ntt_pass(transform, accept_cycle - accept_start);
    if (on_target) abort_ntt_landed[landing]++;
    else abort_ntt_outside++;
    note("test_abort_ntt", $sformatf("%s: abort taken %0d cycles into transform %0d, pass %0d%s", where,
                                     accept_cycle - accept_start, accept_started - base - 1, landing,
                                     on_target ? "" : ", outside the aimed transform"));
    if (!on_target) fail("test_abort_ntt", $sformatf("%s: the abort missed the aimed transform", where));

    // The running job ends with ABORT, or NONE if it had finished; the rest are cancelled
    foreach (jobs[i]) begin
      wait_record_within(recovery_limit, arrived);
      if (!arrived) break;
      wait_record(record, 1);
      if (record.tag != jobs[i].tag) begin
        fail("test_abort_ntt", $sformatf("%s: record %s, expected tag %h", where, record_text(record),
                                         jobs[i].tag));
      end else if (stopped) begin
        if (record.status != constant("ERR_CANCELLED") || record.cycles != 0 || record.level != 0 ||
            record.scale != 0)
          fail("test_abort_ntt", $sformatf("%s: queued job %0d: %s, expected CANCELLED", where, i,
                                           record_text(record)));
      end else if (record.status == constant("ERR_NONE")) begin
        void'(check_outputs(jobs[i]));
        abort_ntt_finished++;
      end else begin
        if (record.status != constant("ERR_ABORT") || record.level != 0 || record.scale != 0)
          fail("test_abort_ntt", $sformatf("%s: running job %0d: %s, expected ABORT", where, i,
                                           record_text(record)));
        expect_quiet("test_abort_ntt");
        stopped = 1;
      end
    end
    if (!arrived) begin
      fail("test_abort_ntt", $sformatf("%s: no record in slot %0d within %0d cycles of the abort", where,
                                       next_record, recovery_limit));
      diagnose("test_abort_ntt");
      abort_ntt_hangs++;
      abort_ntt_restart(both);
      return;
    end

    // Posted ABORT and the interrupt; drop what is left in the ring, clear, then a clean job
    wait_status("STATUS.HALTED", 1, 20_000);
    expect_halted(constant("ERR_ABORT"));
    wait_irq(200);
    host.read_reg("RING_HEAD", head);
    host.write_reg("RING_TAIL", head);
    ring_tail = head;
    clear_error();
    service_irq(both);
    host.expect_reg("STATUS", host.field_value("STATUS.HALTED", 1) | host.field_value("STATUS.ERROR", '1), 0);

    poison_outputs(checked);
    post_job(checked);
    doorbell();
    wait_record_within(checked_limit, arrived);
    if (!arrived) begin
      fail("test_abort_ntt", $sformatf("%s: the job after the abort did not complete within %0d cycles",
                                       where, checked_limit));
      diagnose("test_abort_ntt");
      abort_ntt_hangs++;
      abort_ntt_restart(both);
      return;
    end
    finish_job(checked, 1, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
  endtask

  function automatic void abort_ntt_report();
    foreach (abort_ntt_landed[i])
      if (abort_ntt_landed[i] != 0)
        note("test_abort_ntt", $sformatf("pass %0d: %0d aborts", i, abort_ntt_landed[i]));
    note("test_abort_ntt", $sformatf("%0d points, %0d outside a transform, %0d finished first, %0d hangs",
                                     abort_ntt_point_count, abort_ntt_outside, abort_ntt_finished,
                                     abort_ntt_hangs));
  endfunction

  task automatic test_abort_ntt();
    job_t jobs[$];
    job_t job;
    bit loaded;
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    longint unsigned job_cycles;
    abort_point_t sweep[$];

    watchdog.set_budget(400_000, "abort_ntt reference");
    host.max_delay = 0;
    mem.set_latency(1, 1);
    mem.set_jitter(11, 11);
    ring_setup(32);
    host.write_reg("IRQ_ENABLE", both);
    set_enable(1);
    for (int i = 0; i < 3; i++) begin
      abort_ntt_case(seed_value * 71 + i, 32'had70_0000 + i, CaseBase + i * CaseSpacing, job, loaded);
      if (!loaded) return;
      jobs.push_back(job);
    end

    // Reference run: the first job alone, with its transforms as the monitor saw them
    abort_ntt_reference(jobs[0], job_cycles);
    if (ntt_ref_start.size() == 0) begin
      fail("test_abort_ntt", "the reference job ran no transform");
      return;
    end

    // Sweep, each point followed by the second or third job
    abort_ntt_points(sweep);
    abort_ntt_clear_tally();
    foreach (sweep[index])
      abort_ntt_point(jobs, jobs[2 - index % 2], sweep[index], job_cycles, 4 * job_cycles);

    abort_ntt_report();
    for (int pass = 0; pass < 3; pass++)
      if (abort_ntt_landed[pass] == 0) fail("test_abort_ntt", $sformatf("no abort landed in pass %0d", pass));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
