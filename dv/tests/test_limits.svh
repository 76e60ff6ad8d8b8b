// Descriptor and capacity limits of rotation sums and layers

  // Runs a loaded job that the model and the specification both expect to stop with code
  task automatic expect_model_error(input string what, input job_t job, input int unsigned code);
    record_t record;
    int unsigned pending = host.field_value("IRQ.ERROR", 1);
    if (job_irq(job)) pending |= host.field_value("IRQ.DONE", 1);
    if (snk_model_expect_status(job.handle) != code) begin
      fail("test_limits", $sformatf("%s: the model expects code %0d, the specification %0d", what,
                                    snk_model_expect_status(job.handle), code));
      return;
    end
    poison_outputs(job);
    post_job(job);
    doorbell();
    expect_record(job.tag, code, 1_000_000, record);
    expect_quiet("test_limits");
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(code);
    wait_irq(200);
    service_irq(pending);
    clear_error();
    if (!outputs_untouched(job)) fail("test_limits", $sformatf("%s: the stopped job wrote its output", what));
    note("test_limits", $sformatf("%s: status %0d after %0d cycles", what, record.status, record.cycles));
  endtask

  // Layers that stop before their first call: LEVEL, and G or m above 64
  task automatic test_layer_limits();
    job_t job;
    int handle;

    watchdog.set_budget(2_000_000, "layer_limits");
    mem.set_latency(random.range(20, 60), random.range(10, 30));
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // A layer takes two levels, so an input at level 1 is refused
    handle = new_case(seed_value * 43 + 1);
    setup_conv(handle, 12, 3, 2, 2, 4, 4, 4, 4, 1, 3, 1, 0);
    case_set(handle, "level", 1);
    case_set(handle, "tag", 32'h1a00_0001);
    if (!load_case(handle, CaseBase, job)) return;
    expect_model_error("layer at level 1", job, constant("ERR_LEVEL"));
    snk_model_free(handle);

    // 2x2x1 to 2x2x128: p = 512 copies, so m = 128 channels in the one group
    handle = new_case(seed_value * 43 + 2);
    setup_conv(handle, 12, 3, 2, 2, 2, 2, 1, 128, 1, 1, 1, 0);
    case_set(handle, "tag", 32'h1a00_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
    expect_model_error("m of 128", job, constant("ERR_CAPACITY"));
    snk_model_free(handle);

    // 8x8x32 to 4x4x128 with stride 2: one copy, so G = 128 groups
    handle = new_case(seed_value * 43 + 3);
    setup_conv(handle, 12, 3, 2, 2, 8, 8, 32, 128, 1, 1, 2, 0);
    case_set(handle, "tag", 32'h1a00_0003);
    if (!load_case(handle, CaseBase + 2 * CaseSpacing, job)) return;
    expect_model_error("G of 128", job, constant("ERR_CAPACITY"));
    snk_model_free(handle);
  endtask
