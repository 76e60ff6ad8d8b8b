// Layer shapes at the edges of the geometry, on any build with N = 2^12

  // A standard 5x5 layer, 8x8x2 to 8x8x2 with stride 1: 25 kernel rotations, one channel sum
  // and four replications
  task automatic test_kernel5();
    job_t job;
    record_t record;
    watchdog.set_budget(6_000_000, "kernel5");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    run_conv("test_kernel5", 12, 2, 1, 1, 8, 8, 2, 2, 1, 5, 1, 0, 5_500_000, job, record);
    if (record.status != constant("ERR_NONE"))
      fail("test_kernel5", $sformatf("the layer ended with %0d, so no output was compared", record.status));
    snk_model_free(job.handle);
  endtask

  // The largest gap that N = 2^12 allows: gap^2 <= channels_in <= 2048 slots, so gap 32 on a
  // 1x1x1024 input. The channel sum then runs ten calls (five row and five column steps).
  task automatic test_gap_max();
    job_t job;
    record_t record;
    watchdog.set_budget(6_000_000, "gap_max");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    run_conv("test_gap_max", 12, 2, 1, 1, 1, 1, 1024, 1, 32, 1, 1, 0, 5_500_000, job, record);
    if (record.status != constant("ERR_NONE"))
      fail("test_gap_max", $sformatf("the layer ended with %0d, so no output was compared", record.status));
    snk_model_free(job.handle);
  endtask
