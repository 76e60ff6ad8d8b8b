// Rotation sums that the sequencer stops: a key header that does not match its directory
// entry (KEYDIR) and a rescale with no level left (LEVEL)

  // Runs a loaded job that the model expects to fail, then checks the posted error
  task automatic expect_job_error(input string what, inout job_t job, input int unsigned code);
    record_t record;
    snk_desc desc = new();
    int unsigned pending = host.field_value("IRQ.ERROR", 1);
    desc.load(job.desc);
    if ((desc.get("DESC_FLAGS", 1) & constant("FLAG_IRQ")) != 0) pending |= host.field_value("IRQ.DONE", 1);
    if (snk_model_expect_status(job.handle) != code)
      fail("test_rotsum_errors", $sformatf("%s: the model expects status %0d, not %0d", what,
                                           snk_model_expect_status(job.handle), code));
    post_job(job);
    doorbell();
    finish_job(job, 1_500_000, record);
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(code);
    wait_irq(200);
    service_irq(pending);
    clear_error();
    note("test_rotsum_errors", $sformatf("%s: status %0d", what, record.status));
  endtask

  task automatic test_rotsum_errors();
    job_t jobs[2];
    int handle;
    int unsigned slots = (1 << 12) / 2;

    watchdog.set_budget(3_000_000, "rotsum_errors");
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // The key of the second rotation carries another Galois element in its header
    handle = new_case(seed_value * 13 + 1);
    setup_rotsum(handle, 3, 2, 2, 2, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "rot1", random.range(1, slots - 1));
    case_set(handle, "bad_keydir", 1);
    case_set(handle, "tag", 32'h5e00_0001);
    if (!load_case(handle, CaseBase, jobs[0])) return;
    expect_job_error("key header mismatch", jobs[0], constant("ERR_KEYDIR"));

    // A rescale asked of a ciphertext at level 0
    handle = new_case(seed_value * 13 + 2);
    setup_rotsum(handle, 3, 2, 2, 1, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "level", 0);
    case_set(handle, "rescale", 1);
    case_set(handle, "tag", 32'h5e00_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, jobs[1])) return;
    expect_job_error("rescale at level 0", jobs[1], constant("ERR_LEVEL"));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
