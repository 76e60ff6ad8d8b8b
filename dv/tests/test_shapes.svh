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
