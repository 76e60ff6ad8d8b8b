// Convolution layers: strided and depthwise at N = 2^12, and the accuracy layer at N = 2^14

  task automatic setup_conv(input int handle, input int unsigned log_n, input int unsigned top,
                            input int unsigned special, input int unsigned dnum, input int unsigned height,
                            input int unsigned width, input int unsigned channels_in,
                            input int unsigned channels_out, input int unsigned gap,
                            input int unsigned kernel, input int unsigned stride, input bit depthwise);
    case_set(handle, "op", 1);
    case_set(handle, "log_n", log_n);
    case_set(handle, "top", top);
    case_set(handle, "special", special);
    case_set(handle, "dnum", dnum);
    case_set(handle, "height", height);
    case_set(handle, "width", width);
    case_set(handle, "channels_in", channels_in);
    case_set(handle, "channels_out", channels_out);
    case_set(handle, "gap", gap);
    case_set(handle, "kernel", kernel);
    case_set(handle, "stride", stride);
    case_set(handle, "depthwise", depthwise);
  endtask

  task automatic run_conv(input string name, input int unsigned log_n, input int unsigned top,
                          input int unsigned special, input int unsigned dnum, input int unsigned height,
                          input int unsigned width, input int unsigned channels_in,
                          input int unsigned channels_out, input int unsigned gap,
                          input int unsigned kernel, input int unsigned stride, input bit depthwise,
                          input longint unsigned limit, output job_t job, output record_t record);
    int handle = new_case(seed_value * 11 + log_n);
    setup_conv(handle, log_n, top, special, dnum, height, width, channels_in, channels_out, gap, kernel,
               stride, depthwise);
    if (!load_case(handle, CaseBase, job)) return;
    ring_setup(4);
    post_job(job);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    set_enable(1);
    doorbell();
    finish_job(job, limit, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    note(name, $sformatf("layer took %0d cycles", record.cycles));
  endtask

  task automatic test_conv();
    job_t job;
    record_t record;
    watchdog.set_budget(8_000_000, "conv");
    mem.set_latency(random.range(20, 200), random.range(10, 80));
    mem.set_stalls(random.range(0, 20), random.range(0, 20), random.range(0, 20), random.range(0, 20),
                   random.range(0, 20));
    run_conv("test_conv", 12, 3, 2, 2, 8, 8, 4, 8, 1, 3, 2, 0, 7_500_000, job, record);
    snk_model_free(job.handle);
  endtask

  task automatic test_depthwise();
    job_t job;
    record_t record;
    watchdog.set_budget(6_000_000, "depthwise");
    mem.set_latency(random.range(20, 200), random.range(10, 80));
    mem.set_stalls(random.range(0, 20), random.range(0, 20), random.range(0, 20), random.range(0, 20),
                   random.range(0, 20));
    run_conv("test_depthwise", 12, 3, 2, 2, 8, 8, 8, 8, 1, 3, 1, 1, 5_500_000, job, record);
    snk_model_free(job.handle);
  endtask

  // Target: mean error at most 2^-20 and maximum at most 2^-16 against float64
  task automatic test_accuracy();
    job_t job;
    record_t record;
    real mean_error;
    real max_error;
    string dump_path;
    longint unsigned running;
    longint unsigned beats;
    watchdog.set_budget(60_000_000, "accuracy");
    require_log_n(14);
    mem.set_full_bandwidth(100);
    host.write_reg("CTRL", constant_field("CTRL.PERF_CLEAR"));
    run_conv("test_accuracy", 14, 11, 4, 4, 16, 16, 16, 32, 1, 3, 2, 0, 55_000_000, job, record);
    if (record.status != 0) return;

    // Whole-layer counters
    read_perf("PERF_CYCLES", running);
    read_perf("PERF_RD_BEATS", beats);
    if (running == 0) fail("test_accuracy", "PERF_CYCLES is zero after the layer");
    else
      note("test_accuracy", $sformatf("counters: %0d cycles, read data on %0.1f%% of them", running,
                                      100.0 * real'(beats) / real'(running)));
    void'(snk_tb_model_collect(job.handle, 0, output_addr(job, 0)));
    mean_error = snk_model_decode_error(job.handle, 0, 0);
    max_error = snk_model_decode_error(job.handle, 0, 1);
    note("test_accuracy", $sformatf("mean absolute error 2^%0.2f, maximum 2^%0.2f", $ln(mean_error) / $ln(2.0),
                                    $ln(max_error) / $ln(2.0)));
    if (!(mean_error <= 2.0 ** -20)) fail("test_accuracy", $sformatf("mean error %g above 2^-20", mean_error));
    if (!(max_error <= 2.0 ** -16)) fail("test_accuracy", $sformatf("maximum error %g above 2^-16", max_error));
    if ($value$plusargs("DUMP=%s", dump_path))
      if (snk_model_dump(job.handle, 0, dump_path) != 0) fail("test_accuracy", "dump failed");
    snk_model_free(job.handle);
  endtask
