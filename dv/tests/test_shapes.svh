// Layer shapes that the other tests do not draw

  // A standard 7x7 layer with stride 2 at N = 2^12: 8x8x2 to 4x4x4, two levels and one
  // special prime
  task automatic test_kernel7();
    job_t job;
    record_t record;
    watchdog.set_budget(4_000_000, "kernel7");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    run_conv("test_kernel7", 12, 2, 1, 1, 8, 8, 2, 4, 1, 7, 2, 0, 3_500_000, job, record);
    snk_model_free(job.handle);
  endtask

  // A standard 3x3 layer on an input packed with gap 4 at N = 2^12: 2x2x16 to 2x2x1, so the
  // kernel offsets move by multiples of 4 slots and the channel sum runs four calls
  task automatic test_gap4();
    job_t job;
    record_t record;
    watchdog.set_budget(4_000_000, "gap4");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    run_conv("test_gap4", 12, 2, 1, 1, 2, 2, 16, 1, 4, 3, 1, 0, 3_500_000, job, record);
    snk_model_free(job.handle);
  endtask
