// Rotation sums at N = 2^12 on every limb of the build, and a final digit of one limb

  task automatic test_all_limbs();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned top = MAX_LIMBS - 1;
    int unsigned dnum = 3;
    int unsigned special = (MAX_LIMBS + dnum - 1) / dnum + 1;

    watchdog.set_budget(12_000_000, "all_limbs");
    mem.set_latency(random.range(20, 120), random.range(10, 60));
    mem.set_stalls(random.range(0, 20), random.range(0, 20), random.range(0, 20), random.range(0, 20),
                   random.range(0, 20));
    ring_setup(4);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // Every limb, three digits of which the last is one limb short (32 limbs: 11, 11 and 10),
    // rotation by 0, by slots minus 1 and conjugation, O <= R, and a rescale off the top level
    handle = new_case(seed_value * 17 + 1);
    setup_rotsum(handle, top, special, dnum, 3, 2);
    case_set(handle, "rot0", 0);
    case_set(handle, "rot1", slots - 1);
    case_set(handle, "conj2", 1);
    case_set(handle, "rescale", 1);
    case_set(handle, "tag", 32'ha11d_0001);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);

    // Seven limbs in four digits of 2, 2, 2 and 1, O > R
    handle = new_case(seed_value * 17 + 2);
    setup_rotsum(handle, 6, 3, 4, 2, 3);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "conj1", 1);
    case_set(handle, "tag", 32'ha11d_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
    jobs.push_back(job);

    foreach (jobs[i]) poison_outputs(jobs[i]);
    foreach (jobs[i]) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    // On a build whose scratchpad cannot hold every limb the model expects CAPACITY
    finish_jobs(jobs, 6_000_000);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

// The reduced build's largest limb counts at N = 2^12 by the capacity rule, then one limb more

  task automatic test_max_limbs();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    bit reduced = (BANKS * BANK_ROWS) / ((1 << 12) / LANES) == 64;
    int unsigned rescale_job = 0;
    int unsigned codes[$];

    // The rescale job doubles the simulated cycles, so only +MAX_LIMBS_RESCALE=1 adds it
    void'($value$plusargs("MAX_LIMBS_RESCALE=%d", rescale_job));

    watchdog.set_budget(12_000_000, "max_limbs");
    mem.set_latency(random.range(20, 120), random.range(10, 60));
    mem.set_stalls(random.range(0, 20), random.range(0, 20), random.range(0, 20), random.range(0, 20),
                   random.range(0, 20));
    ring_setup(4);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // 11 limbs, dnum 2, k = 6, one keyed rotation
    handle = new_case(seed_value * 19 + 1);
    setup_rotsum(handle, 10, 6, 2, 1, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "tag", 32'h3a11_0001);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);
    codes.push_back(constant("ERR_NONE"));

    // 10 limbs, dnum 2, k = 5, one keyed rotation and a rescale
    if (rescale_job != 0) begin
      handle = new_case(seed_value * 19 + 2);
      setup_rotsum(handle, 9, 5, 2, 1, 1);
      case_set(handle, "rot0", random.range(1, slots - 1));
      case_set(handle, "rescale", 1);
      case_set(handle, "tag", 32'h3a11_0002);
      if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
      jobs.push_back(job);
      codes.push_back(constant("ERR_NONE"));
    end

    // 12 limbs no longer fit the reduced build with any dnum, so this one goes last
    handle = new_case(seed_value * 19 + 3);
    setup_rotsum(handle, 11, 6, 2, 1, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "tag", 32'h3a11_0003);
    if (!load_case(handle, CaseBase + 2 * CaseSpacing, job)) return;
    jobs.push_back(job);
    codes.push_back(reduced ? constant("ERR_CAPACITY") : constant("ERR_NONE"));

    // The model and the limits table must agree before the engine is judged
    foreach (jobs[i])
      if (snk_model_expect_status(jobs[i].handle) != codes[i])
        fail("tb", $sformatf("job %0d: model expects status %0d, the limits table gives %0d", i,
                             snk_model_expect_status(jobs[i].handle), codes[i]));

    foreach (jobs[i]) poison_outputs(jobs[i]);
    foreach (jobs[i]) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    finish_jobs(jobs, 6_000_000);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
