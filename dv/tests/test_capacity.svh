// The second example of the Capacity section at its workspace boundary

  task automatic test_capacity();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    // 5 + 2*2*3 = 17 spilled limbs of 4,608 bytes
    int unsigned need = 313_344;
    // Resident the call takes 65 slots, so only a 64-slot scratchpad spills it
    bit spills = (BANKS * BANK_ROWS) / ((1 << 12) / LANES) < 65;
    int unsigned sizes[2] = '{need, need - 64};
    int unsigned codes[2];

    codes[0] = constant("ERR_NONE");
    codes[1] = spills ? constant("ERR_CAPACITY") : constant("ERR_NONE");

    watchdog.set_budget(4_000_000, "capacity");
    mem.set_latency(random.range(20, 120), random.range(10, 60));
    mem.set_stalls(random.range(0, 20), random.range(0, 20), random.range(0, 20), random.range(0, 20),
                   random.range(0, 20));
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // N = 2^12, level 4, k = 3, dnum 2, R = 4, O = 2, no rescale
    foreach (sizes[i]) begin
      handle = new_case(seed_value * 13 + i);
      setup_rotsum(handle, 4, 3, 2, 4, 2);
      case_set(handle, "rot0", random.range(1, slots - 1));
      case_set(handle, "rot1", slots - 1);
      case_set(handle, "conj2", 1);
      case_set(handle, "rot3", random.range(1, slots - 2));
      case_set(handle, "ws_size", sizes[i]);
      case_set(handle, "tag", 32'hca9a_0001 + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, job)) return;

      // The model and the written example must agree before the engine is judged
      if (snk_model_expect_status(handle) != codes[i])
        fail("tb", $sformatf("workspace %0d: model expects status %0d, the example gives %0d",
                             sizes[i], snk_model_expect_status(handle), codes[i]));

      jobs.delete();
      jobs.push_back(job);
      poison_outputs(job);
      post_job(job);
      doorbell();
      finish_jobs(jobs, 1_500_000);
      snk_model_free(handle);
    end
  endtask
