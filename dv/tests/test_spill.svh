// Spilled rotation sums at N = 2^12 whose workspace holds more than 2,048 limbs

  // One shape with exactly the workspace its spills need, then with one beat less
  task automatic run_wide_spill(input string name, input int unsigned seed_base, input int unsigned tag,
                                input int unsigned top, input int unsigned special,
                                input int unsigned dnum, input int unsigned rotations,
                                input int unsigned outputs, input bit rescale);
    job_t jobs[$];
    job_t job;
    snk_desc desc = new();
    int handle;
    int unsigned slots = (1 << 12) / 2;
    longint unsigned limb_bytes = (1 << 12) * 9 / 2;
    longint unsigned n = top + 1;
    longint unsigned inner = (outputs > rotations) ? rotations : outputs;
    longint unsigned limbs = n + 2 * inner * special + (rescale ? 2 * outputs * n : 0);
    longint unsigned sizes[2] = '{limbs * limb_bytes, limbs * limb_bytes - 64};
    int unsigned codes[2];

    codes[0] = constant("ERR_NONE");
    codes[1] = constant("ERR_CAPACITY");
    if (limbs <= 2048) begin
      fail(name, $sformatf("the shape spills only %0d limbs", limbs));
      return;
    end

    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    ring_setup(4);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    foreach (sizes[i]) begin
      handle = new_case(seed_base + i);
      setup_rotsum(handle, top, special, dnum, rotations, outputs);
      for (int r = 0; r < rotations; r++)
        case_set(handle, $sformatf("rot%0d", r), random.range(1, slots - 1));
      case_set(handle, "rescale", rescale);
      case_set(handle, "ws_size", (i == 0) ? -2 : -3);
      case_set(handle, "tag", tag + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, job)) return;

      // The model must place the call spilled, with the pools the shape is meant to spill
      desc.load(job.desc);
      if (desc.get("DESC_WS_SIZE", 4) != sizes[i])
        fail(name, $sformatf("workspace %0d: the model sized it %0d bytes, not %0d spilled limbs",
                             i, desc.get("DESC_WS_SIZE", 4), limbs));
      if (snk_model_expect_status(handle) != codes[i])
        fail(name, $sformatf("workspace of %0d bytes: the model expects status %0d, the rule %0d",
                             sizes[i], snk_model_expect_status(handle), codes[i]));
      note(name, $sformatf("%0d spilled limbs, workspace of %0d bytes", limbs, sizes[i]));

      jobs.delete();
      jobs.push_back(job);
      poison_outputs(job);
      post_job(job);
      doorbell();
      finish_jobs(jobs, 8_000_000);
      snk_model_free(handle);
    end
  endtask

  // R = 1, O = 64 and a rescale on 17 limbs, so 2*64*17 = 2,176 output limbs spill
  task automatic test_spill_outputs();
    watchdog.set_budget(12_000_000, "spill_outputs");
    run_wide_spill("spill_outputs", seed_value * 97, 32'h5b11_0001, 16, 9, 2, 1, 64, 1);
  endtask

  // R = 36, O = 37 and k = 32 on one limb, so 2*36*32 = 2,304 special accumulators spill
  task automatic test_spill_special();
    watchdog.set_budget(12_000_000, "spill_special");
    run_wide_spill("spill_special", seed_value * 101, 32'h5b11_0011, 0, 32, 1, 36, 37, 0);
  endtask
