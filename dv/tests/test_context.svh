// Context headers that the sequencer refuses with DESC

  // Every byte of every output still holds the fill that poison_outputs wrote
  function automatic bit outputs_untouched(input job_t job);
    longint unsigned addr;
    for (int out = 0; out < snk_model_outputs(job.handle); out++) begin
      addr = output_addr(job, out);
      for (longint unsigned i = 0; i < snk_model_output_size(job.handle); i++)
        if (snk_tb_mem_byte(addr + i) != 8'hff) return 0;
    end
    return 1;
  endfunction

  task automatic test_context_errors();
    record_t record;
    job_t job;
    snk_desc desc;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned top = 3;
    int unsigned special = 2;
    int unsigned dnum = 2;
    int unsigned pending;
    string names[$];
    string fields[$];
    int unsigned values[$];
    int alphas[$];
    byte unsigned saved[5];
    longint unsigned header;

    watchdog.set_budget(1_500_000, "context_errors");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));

    // A keyed rotation sum that the model runs cleanly: L = 3, k = 2, dnum 2, alpha 2
    handle = new_case(seed_value * 19 + 1);
    setup_rotsum(handle, top, special, dnum, 2, 1);
    case_set(handle, "rot0", random.range(1, slots - 2));
    case_set(handle, "rot1", slots - 1);
    case_set(handle, "tag", 32'hc7c0_0000);
    if (!load_case(handle, CaseBase, job)) return;
    if (snk_model_expect_status(handle) != constant("ERR_NONE")) begin
      fail("test_context_errors", $sformatf("the model expects code %0d for the clean job",
                                            snk_model_expect_status(handle)));
      return;
    end
    header = job.context_addr;

    // One field a case, the others kept consistent, so each case breaks exactly one rule.
    // L + 1 + k above 64 cannot be made alone, because L + 1 and k are each at most 32.
    names = '{"log N below 12", "log N above MAX_LOG_N", "L + 1 above MAX_LIMBS", "k of 0",
              "k above 32", "dnum of 0", "dnum above 4", "alpha not ceil((L+1)/dnum)"};
    fields = '{"CTX_LOG_N", "CTX_LOG_N", "CTX_TOP", "CTX_SPECIAL", "CTX_SPECIAL", "CTX_DNUM",
               "CTX_DNUM", "CTX_ALPHA"};
    values = '{11, MAX_LOG_N + 1, MAX_LIMBS, 0, 33, 0, 5, 3};
    alphas = '{-1, -1, (MAX_LIMBS + 1 + dnum - 1) / dnum, -1, -1, -1, 1, -1};

    ring_setup(16);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);
    pending = host.field_value("IRQ.ERROR", 1) | (job_irq(job) ? host.field_value("IRQ.DONE", 1) : 0);

    foreach (names[i]) begin
      for (int b = 0; b < 5; b++) saved[b] = byte'(snk_tb_mem_byte(header + b));
      snk_tb_mem_put_byte(header + constant(fields[i]), values[i]);
      if (alphas[i] >= 0) snk_tb_mem_put_byte(header + constant("CTX_ALPHA"), alphas[i]);
      poison_outputs(job);

      desc = new();
      desc.load(job.desc);
      desc.set("DESC_TAG", 32'hc7c0_0001 + i, 4);
      void'(post(desc));
      doorbell();
      expect_record(32'hc7c0_0001 + i, constant("ERR_DESC"), 300_000, record);
      expect_quiet("test_context_errors");
      wait_status("STATUS.HALTED", 1, 2000);
      expect_halted(constant("ERR_DESC"));
      wait_irq(200);
      service_irq(pending);
      clear_error();
      if (!outputs_untouched(job))
        fail("test_context_errors", $sformatf("%s: the refused job wrote its output", names[i]));
      note("test_context_errors", $sformatf("%s: status %0d after %0d cycles", names[i], record.status,
                                            record.cycles));

      for (int b = 0; b < 5; b++) snk_tb_mem_put_byte(header + b, saved[b]);
    end

    // The restored context runs bit-exact
    poison_outputs(job);
    post_job(job);
    doorbell();
    finish_job(job, 1_000_000, record);
    if (job_irq(job)) begin
      wait_irq(200);
      service_irq(host.field_value("IRQ.DONE", 1));
    end
    snk_model_free(handle);
  endtask
