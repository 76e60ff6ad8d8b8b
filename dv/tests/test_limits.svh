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

  // R and O at their largest, and F = 2D + O above 12, which only streams
  task automatic test_rotsum_limits();
    job_t jobs[$];
    job_t job;
    record_t record;
    snk_desc desc;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned max_rotations = constant("ROTSUM_MAX_ROTATIONS");
    int unsigned max_outputs = constant("ROTSUM_MAX_OUTPUTS");

    watchdog.set_budget(8_000_000, "rotsum_limits");
    mem.set_latency(random.range(20, 60), random.range(10, 30));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    ring_setup(16);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // R = 64, O = 1 on one Q limb: three keyed rotations among rotations by 0
    handle = new_case(seed_value * 41 + 1);
    setup_rotsum(handle, 0, 1, 1, max_rotations, 1);
    case_set(handle, "rot7", slots - 1);
    case_set(handle, "conj31", 1);
    case_set(handle, "rot50", random.range(1, slots - 2));
    case_set(handle, "tag", 32'hb100_0001);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);

    // R = 1, O = 64, weights after ModDown
    handle = new_case(seed_value * 41 + 2);
    setup_rotsum(handle, 0, 1, 1, 1, max_outputs);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "tag", 32'hb100_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
    jobs.push_back(job);

    // R = O = 9 with two digits: F = 2*2 + 9 = 13 is more key ring than one ring set has, so
    // the call skips the resident and spilled placements, which would fit on the full build,
    // and streams in groups of outputs
    handle = new_case(seed_value * 41 + 3);
    setup_rotsum(handle, 3, 2, 2, 9, 9);
    case_set(handle, "rot4", random.range(1, slots - 1));
    case_set(handle, "tag", 32'hb100_0003);
    if (!load_case(handle, CaseBase + 2 * CaseSpacing, job)) return;
    if (snk_model_streamed_calls(handle) != 1 || snk_model_expect_status(handle) != constant("ERR_NONE"))
      fail("test_limits", $sformatf("F = 13: the model streams %0d calls and expects code %0d",
                                    snk_model_streamed_calls(handle), snk_model_expect_status(handle)));
    jobs.push_back(job);

    foreach (jobs[i]) begin
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
    end
    doorbell();
    finish_jobs(jobs, 4_000_000);

    // O and R outside 1 to 64 fail the command unit's check
    desc = new();
    desc.load(jobs[0].desc);
    desc.set("DESC_ROTSUM_ROTATIONS", 0, 2);
    expect_layer_error("R of 0", desc, 32'hb100_0010, constant("ERR_DESC"));
    desc.set("DESC_ROTSUM_ROTATIONS", max_rotations + 1, 2);
    expect_layer_error("R above 64", desc, 32'hb100_0011, constant("ERR_DESC"));
    desc.load(jobs[1].desc);
    desc.set("DESC_ROTSUM_OUTPUTS", 0, 2);
    expect_layer_error("O of 0", desc, 32'hb100_0012, constant("ERR_DESC"));
    desc.set("DESC_ROTSUM_OUTPUTS", max_outputs + 1, 2);
    expect_layer_error("O above 64", desc, 32'hb100_0013, constant("ERR_DESC"));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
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
