// Hoisted rotation sums at N = 2^12: rotation by 0, by slots minus 1, conjugation, O <= R and O > R

  task automatic setup_rotsum(input int handle, input int unsigned top, input int unsigned special,
                              input int unsigned dnum, input int unsigned rotations,
                              input int unsigned outputs);
    case_set(handle, "op", 2);
    case_set(handle, "log_n", 12);
    case_set(handle, "top", top);
    case_set(handle, "special", special);
    case_set(handle, "dnum", dnum);
    case_set(handle, "rotations", rotations);
    case_set(handle, "outputs", outputs);
  endtask

  task automatic test_rotsum();
    record_t record;
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned job_count = 3;

    // Gate-level runs take the first job alone (+ROTSUM_JOBS=1), because the
    // three together run for hours on the netlists. The later jobs draw their
    // values after the first, so the first job is the same either way.
    void'($value$plusargs("ROTSUM_JOBS=%d", job_count));
    if (job_count < 1 || job_count > 3) begin
      fail("tb", $sformatf("ROTSUM_JOBS must be 1 to 3, not %0d", job_count));
      return;
    end

    watchdog.set_budget(4_000_000, "rotsum");
    mem.set_latency(random.range(20, 120), random.range(10, 60));
    mem.set_stalls(random.range(0, 30), random.range(0, 30), random.range(0, 30), random.range(0, 30),
                   random.range(0, 30));
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));

    // O <= R with a short final digit (5 limbs, dnum 2, so digits of 3 and 2)
    handle = new_case(seed_value * 7 + 1);
    setup_rotsum(handle, 4, 3, 2, 4, 2);
    case_set(handle, "rot0", 0);
    case_set(handle, "rot1", slots - 1);
    case_set(handle, "conj2", 1);
    case_set(handle, "rot3", random.range(1, slots - 2));
    case_set(handle, "tag", 32'h7500_0001);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);

    // O > R, weights after ModDown, with a rescale
    if (job_count > 1) begin
      handle = new_case(seed_value * 7 + 2);
      setup_rotsum(handle, 3, 2, 2, 2, 3);
      case_set(handle, "rot0", random.range(1, slots - 1));
      case_set(handle, "rot1", 0);
      case_set(handle, "rescale", 1);
      case_set(handle, "tag", 32'h7500_0002);
      if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
      jobs.push_back(job);
    end

    // A single plain rotation
    if (job_count > 2) begin
      handle = new_case(seed_value * 7 + 3);
      setup_rotsum(handle, 2, 2, 1, 1, 1);
      case_set(handle, "rot0", random.range(1, slots - 1));
      case_set(handle, "unit_weights", 1);
      case_set(handle, "tag", 32'h7500_0003);
      if (!load_case(handle, CaseBase + 2 * CaseSpacing, job)) return;
      jobs.push_back(job);
    end

    foreach (jobs[i]) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    foreach (jobs[i]) finish_job(jobs[i], 1_500_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
