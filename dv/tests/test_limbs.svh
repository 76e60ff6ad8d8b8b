// Rotation sums at N = 2^12 on every limb of the build and a final digit of one limb. Where the
// scratchpad streams them, a 1x1 depthwise layer on every limb follows, and with +ALL_LIMBS_LAYER
// a 3x3 layer as well

  task automatic test_all_limbs();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned top = MAX_LIMBS - 1;
    int unsigned dnum = 3;
    int unsigned special = (MAX_LIMBS + dnum - 1) / dnum + 1;
    bit streamed;

    // Streamed, each call walks the limbs once for each group and streams every key block
    watchdog.set_budget(80_000_000, "all_limbs");
    mem.set_latency(random.range(20, 120), random.range(10, 60));
    mem.set_stalls(random.range(0, 20), random.range(0, 20), random.range(0, 20), random.range(0, 20),
                   random.range(0, 20));
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // Every limb, three digits of which the last is one limb short (32 limbs: 11, 11 and 10),
    // rotation by 0, by slots minus 1 and conjugation, O <= R, and a rescale off the top level
    handle = new_case(seed_value * 17 + 1);
    setup_rotsum(handle, top, special, dnum, 3, 2);
    case_set(handle, "rot0", 0);
    case_set(handle, "rot1", slots - 1);
    case_set(handle, "conj2", 1);
    case_set(handle, "rescale", 1);
    case_set(handle, "tag", 32'ha11d_0001);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);
    streamed = snk_model_streamed_calls(handle) > 0;

    // Seven limbs in four digits of 2, 2, 2 and 1, O > R
    handle = new_case(seed_value * 17 + 2);
    setup_rotsum(handle, 6, 3, 4, 2, 3);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "conj1", 1);
    case_set(handle, "tag", 32'ha11d_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
    jobs.push_back(job);

    // A 3x3 layer over a full ciphertext of two channels, whose placement of group 0 and final
    // rescale have no keys. Streamed, its six calls take several times the rotation sums' run
    // time, so only the plusarg adds it. The full build runs both rotation sums resident and
    // leaves the layer to other tests.
    if (streamed && $test$plusargs("ALL_LIMBS_LAYER")) begin
      handle = new_case(seed_value * 17 + 3);
      setup_conv(handle, 12, top, special, dnum, 32, 32, 2, 2, 1, 3, 1, 0);
      case_set(handle, "tag", 32'ha11d_0003);
      if (!load_case(handle, CaseBase + 2 * CaseSpacing, job)) return;
      jobs.push_back(job);
    end

    // A 1x1 depthwise layer from 32x16x2 at the top level, whose four calls all stream. Only the
    // replication (R = 2, by 0 and by slots/2, with the final rescale) is keyed.
    if (streamed) begin
      handle = new_case(seed_value * 17 + 4);
      setup_conv(handle, 12, top, special, dnum, 32, 16, 2, 2, 1, 1, 1, 1);
      case_set(handle, "tag", 32'ha11d_0004);
      if (!load_case(handle, CaseBase + 3 * CaseSpacing, job)) return;
      jobs.push_back(job);
      if (snk_model_expect_status(handle) != constant("ERR_NONE") || snk_model_streamed_calls(handle) != 4)
        fail("tb", $sformatf("1x1 layer: model expects status %0d with %0d calls streamed, not 0 with 4",
                             snk_model_expect_status(handle), snk_model_streamed_calls(handle)));
    end

    foreach (jobs[i]) poison_outputs(jobs[i]);
    foreach (jobs[i]) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    finish_jobs(jobs, streamed ? 40_000_000 : 6_000_000);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

// The reduced build's largest limb counts at N = 2^12 that run spilled, then one limb more, which
// streams

  task automatic test_max_limbs();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    bit reduced = (BANKS * BANK_ROWS) / ((1 << 12) / LANES) == 64;
    int unsigned rescale_job = 0;
    int unsigned codes[$];
    int unsigned streams[$];

    // The rescale job doubles the simulated cycles, so only +MAX_LIMBS_RESCALE=1 adds it
    void'($value$plusargs("MAX_LIMBS_RESCALE=%d", rescale_job));

    watchdog.set_budget(12_000_000, "max_limbs");
    mem.set_latency(random.range(20, 120), random.range(10, 60));
    mem.set_stalls(random.range(0, 20), random.range(0, 20), random.range(0, 20), random.range(0, 20),
                   random.range(0, 20));
    ring_setup(4);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // 11 limbs, dnum 2, k = 6, one keyed rotation
    handle = new_case(seed_value * 19 + 1);
    setup_rotsum(handle, 10, 6, 2, 1, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "tag", 32'h3a11_0001);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);
    codes.push_back(constant("ERR_NONE"));
    streams.push_back(0);

    // 10 limbs, dnum 2, k = 5, one keyed rotation and a rescale
    if (rescale_job != 0) begin
      handle = new_case(seed_value * 19 + 2);
      setup_rotsum(handle, 9, 5, 2, 1, 1);
      case_set(handle, "rot0", random.range(1, slots - 1));
      case_set(handle, "rescale", 1);
      case_set(handle, "tag", 32'h3a11_0002);
      if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
      jobs.push_back(job);
      codes.push_back(constant("ERR_NONE"));
      streams.push_back(0);
    end

    // 12 limbs fit the reduced build neither resident nor spilled with any dnum, so they stream
    handle = new_case(seed_value * 19 + 3);
    setup_rotsum(handle, 11, 6, 2, 1, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "tag", 32'h3a11_0003);
    if (!load_case(handle, CaseBase + 2 * CaseSpacing, job)) return;
    jobs.push_back(job);
    codes.push_back(constant("ERR_NONE"));
    streams.push_back(reduced);

    // The model and the capacity rule must agree before the engine is judged
    foreach (jobs[i])
      if (snk_model_expect_status(jobs[i].handle) != codes[i] ||
          (snk_model_streamed_calls(jobs[i].handle) > 0) != streams[i])
        fail("tb", $sformatf("job %0d: model expects status %0d with %0d calls streamed, the rule gives %0d and %0s",
                             i, snk_model_expect_status(jobs[i].handle),
                             snk_model_streamed_calls(jobs[i].handle), codes[i],
                             streams[i] ? "streamed" : "not streamed"));

    foreach (jobs[i]) poison_outputs(jobs[i]);
    foreach (jobs[i]) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    finish_jobs(jobs, 6_000_000);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
