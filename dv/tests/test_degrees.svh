// Rotation sums at the ring degrees that the other tests skip

  // A rotation sum at N = 2^LOG_N (13 or 15) with one special prime: rotation by slots minus 1,
  // then conjugation below 2^15 only to keep the row short, and a rescale
  task automatic test_ring_degree();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned log_n = 13;
    int unsigned slots;

    void'($value$plusargs("LOG_N=%d", log_n));
    watchdog.set_budget(3_000_000, "ring_degree");
    require_log_n(log_n);
    slots = (1 << log_n) / 2;
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    ring_setup(4);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    handle = new_case(seed_value * 47 + log_n);
    case_set(handle, "op", 2);
    case_set(handle, "log_n", log_n);
    case_set(handle, "top", 1);
    case_set(handle, "special", 1);
    case_set(handle, "dnum", 1);
    case_set(handle, "rotations", (log_n < 15) ? 2 : 1);
    case_set(handle, "outputs", 1);
    case_set(handle, "rot0", slots - 1);
    if (log_n < 15) case_set(handle, "conj1", 1);
    case_set(handle, "rescale", 1);
    case_set(handle, "tag", 32'hde00_0000 + log_n);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);
    poison_outputs(job);
    post_job(job);
    set_enable(1);
    doorbell();
    finish_jobs(jobs, 2_500_000);
    snk_model_free(handle);
  endtask
