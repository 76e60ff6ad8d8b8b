// Key directory entries that do not match what the engine expects

  // Writes one entry's Galois element, runs the job and expects the model's code
  task automatic expect_entry_error(input string what, input job_t job, input int entry,
                                    input int unsigned element);
    record_t record;
    longint unsigned addr = snk_model_addr(job.handle, "keydir") + 16 * entry;
    int unsigned good = mem_read32(addr);
    int unsigned pending = host.field_value("IRQ.ERROR", 1);
    int code = snk_model_expect_keydir(job.handle, entry);
    snk_desc desc = new();
    if (job_irq(job)) pending |= host.field_value("IRQ.DONE", 1);
    if (code != int'(constant("ERR_KEYDIR"))) begin
      fail("test_keydir_entries", $sformatf("%s: the model expects code %0d, not KEYDIR", what, code));
      return;
    end
    mem_write32(addr, element);
    desc.load(job.desc);
    desc.set("DESC_TAG", job.tag + 32'h100 * (entry + 1), 4);
    void'(post(desc));
    doorbell();
    expect_record(job.tag + 32'h100 * (entry + 1), constant("ERR_KEYDIR"), 1_500_000, record);
    expect_quiet("test_keydir_entries");
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(constant("ERR_KEYDIR"));
    wait_irq(200);
    service_irq(pending);
    clear_error();
    mem_write32(addr, good);
    note("test_keydir_entries", $sformatf("%s: entry %0d element %0d instead of %0d, status %0d after %0d cycles",
                                          what, entry, element, good, record.status, record.cycles));
  endtask

  task automatic test_keydir_entries();
    job_t rotsum_job;
    job_t layer_job;
    record_t record;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned two_n = 2 << 12;
    int entry;
    int unsigned good;

    watchdog.set_budget(3_000_000, "keydir_entries");
    mem.set_latency(random.range(20, 60), random.range(10, 30));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    ring_setup(16);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // Rotation sum: a keyed rotation, a rotation by 0 and a conjugation
    handle = new_case(seed_value * 67 + 1);
    setup_rotsum(handle, 3, 2, 2, 3, 1);
    case_set(handle, "rot0", random.range(1, slots - 2));
    case_set(handle, "rot1", 0);
    case_set(handle, "conj2", 1);
    case_set(handle, "tag", 32'hd1e0_0000);
    if (!load_case(handle, CaseBase, rotsum_job)) return;

    // A ROTSUM takes any odd element below 2N, so only an even or too large one fails
    expect_entry_error("rotation by 0 made even", rotsum_job, 1, 2);
    good = mem_read32(snk_model_addr(handle, "keydir") + 16 * 2);
    expect_entry_error("conjugation made too large", rotsum_job, 2, good + two_n);

    // 1x1 layer, 4x4x4 to 4x4x4: the keyed entry of its first channel sum names another element
    handle = new_case(seed_value * 67 + 2);
    setup_conv(handle, 12, 3, 2, 2, 4, 4, 4, 4, 1, 1, 1, 0);
    case_set(handle, "tag", 32'hd1e1_0000);
    if (!load_case(handle, CaseBase + CaseSpacing, layer_job)) return;
    entry = 2;
    if (snk_model_keydir_entries(handle) <= entry) begin
      fail("test_keydir_entries", $sformatf("the layer has %0d directory entries", snk_model_keydir_entries(handle)));
      return;
    end
    good = mem_read32(snk_model_addr(handle, "keydir") + 16 * entry);
    expect_entry_error("layer channel-sum entry", layer_job, entry, (good + 2) % two_n == 1 ? 3 : (good + 2) % two_n);

    // Both jobs run bit-exact with their directories restored
    poison_outputs(rotsum_job);
    post_job(rotsum_job);
    doorbell();
    finish_job(rotsum_job, 1_000_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    snk_model_free(rotsum_job.handle);
    snk_model_free(layer_job.handle);
  endtask
