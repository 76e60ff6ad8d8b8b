// EXOKAY answers on the memory port are success

  task automatic test_exokay();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;

    watchdog.set_budget(2_000_000, "exokay");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    mem.set_exokay(50);
    ring_setup(4);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // A keyed rotation sum with a rescale, then an unkeyed one, so ring fetches, operand
    // reads, output and header writes and records all meet EXOKAY
    handle = new_case(seed_value * 23 + 1);
    setup_rotsum(handle, 3, 2, 2, 2, 1);
    case_set(handle, "rot0", random.range(1, slots - 2));
    case_set(handle, "conj1", 1);
    case_set(handle, "rescale", 1);
    case_set(handle, "tag", 32'hec00_0001);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);
    handle = new_case(seed_value * 23 + 2);
    setup_rotsum(handle, 2, 2, 1, 1, 1);
    case_set(handle, "rot0", 0);
    case_set(handle, "tag", 32'hec00_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
    jobs.push_back(job);

    foreach (jobs[i]) begin
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
    end
    set_enable(1);
    doorbell();
    finish_jobs(jobs, 1_000_000);
    host.expect_reg("STATUS", host.field_value("STATUS.HALTED", 1) | host.field_value("STATUS.ERROR", '1), 0);
    note("test_exokay", $sformatf("%0d read beats and %0d write responses answered EXOKAY", mem.exokay_beats,
                                  mem.exokay_responses));
    if (mem.exokay_beats == 0 || mem.exokay_responses == 0)
      fail("test_exokay", "no EXOKAY was given on one of the channels, so the case was not reached");
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
