// Layers that the sequencer refuses or stops

  // Posts a changed copy of a loaded layer and expects it to stop with code, writing nothing
  task automatic expect_layer_error(input string what, input snk_desc desc, input int unsigned tag,
                                    input int unsigned code);
    record_t record;
    int unsigned pending = host.field_value("IRQ.ERROR", 1);
    if ((desc.get("DESC_FLAGS", 1) & constant("FLAG_IRQ")) != 0) pending |= host.field_value("IRQ.DONE", 1);
    desc.set("DESC_TAG", tag, 4);
    void'(post(desc));
    doorbell();
    expect_record(tag, code, 200_000, record);
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(code);
    wait_irq(200);
    service_irq(pending);
    clear_error();
    note("test_layer_errors", $sformatf("%s: status %0d", what, record.status));
  endtask

  task automatic test_layer_errors();
    job_t job;
    snk_desc desc;
    int handle;
    watchdog.set_budget(2_000_000, "layer_errors");

    // The strided 3x3 layer of the conv test: 8x8x4 to 4x4x8 at N = 2^12
    handle = new_case(seed_value * 11 + 12);
    setup_conv(handle, 12, 3, 2, 2, 8, 8, 4, 8, 1, 3, 2, 0);
    if (!load_case(handle, CaseBase, job)) return;
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // 8x8x64 is twice the 2,048 slots of N = 2^12. The full build's command unit checks
    // against its largest ring only, so there the sequencer refuses the layer.
    desc = new();
    desc.load(job.desc);
    desc.set("DESC_CONV_CHANNELS_IN", 64, 2);
    expect_layer_error("input larger than the slots", desc, 32'h1e00_0001, constant("ERR_DESC"));

    // The layer's own case with no workspace
    desc = new();
    desc.load(job.desc);
    desc.set("DESC_WS_SIZE", 0, 4);
    expect_layer_error("no workspace", desc, 32'h1e00_0002, constant("ERR_CAPACITY"));
    snk_model_free(job.handle);
  endtask

  // A read error on a layer's input ciphertext with two jobs queued behind it. The
  // failing load retires while the next load waits in its issue slot, so the flush
  // meets a micro-op that the mover has not taken yet.
  task automatic test_layer_axi_error();
    job_t jobs[3];
    record_t record;
    int handle;
    int unsigned top;
    int unsigned head;
    int unsigned index;
    int unsigned pending;
    longint unsigned limb_beats;
    longint unsigned fault_addr;
    watchdog.set_budget(3_000_000, "layer_axi_error");
    mem.set_latency(130, 83);
    mem.set_jitter(40, 119);
    mem.set_stalls(0, 15, 27, 31, 0);

    // 4x4x4 to 4x4x4 with a 1x1 kernel at N = 2^12 on the top level, with 4 special limbs
    // and dnum 3 where it fits without streaming, and with 2 and dnum 2 on the reduced build's
    // scratchpad
    top = 6;
    for (int i = 0; i < 3; i++) begin
      handle = new_case(3441 + i);
      setup_conv(handle, 12, top, (top == 6) ? 4 : 2, (top == 6) ? 3 : 2, 4, 4, 4, 4, 1, 1, 1, 0);
      case_set(handle, "level", top);
      case_set(handle, "tag", 32'h1e10_0000 + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, jobs[i])) return;
      if (snk_model_streamed_calls(handle) > 0 && i == 0 && top == 6) begin
        snk_model_free(handle);
        top = 3;
        i--;
        continue;
      end
      if (snk_model_expect_status(handle) != constant("ERR_NONE")) begin
        fail("test_layer_axi_error", $sformatf("the model expects code %0d for job %0d",
                                               snk_model_expect_status(handle), i));
        return;
      end
    end

    // DECERR on beat 31 of the fourth c1 limb (the second at top 3), after the header and c0
    limb_beats = (64'd9 << 11) / 64;
    fault_addr = snk_model_addr(jobs[0].handle, "ct_in") +
        64 * (1 + ((top == 6) ? 10 : 5) * limb_beats + 31);
    mem.add_error_range(fault_addr, 64, 1, 1, 0);
    note("test_layer_axi_error", $sformatf("top level %0d, DECERR at %h", top, fault_addr));

    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    foreach (jobs[i]) begin
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
    end
    set_enable(1);
    doorbell();

    // AXI_RD after draining, then both queued jobs cancelled, then the error posted
    expect_record(jobs[0].tag, constant("ERR_AXI_RD"), 1_000_000, record);
    expect_quiet("test_layer_axi_error");
    for (int i = 1; i < 3; i++) expect_record(jobs[i].tag, constant("ERR_CANCELLED"), 20_000, record);
    wait_status("STATUS.HALTED", 1, 20_000);
    expect_halted(constant("ERR_AXI_RD"));
    host.read_reg("RING_HEAD", head);
    host.read_reg("CPL_INDEX", index);
    if (head != 3 || index != 3)
      fail("test_layer_axi_error", $sformatf("halted with RING_HEAD %0d and CPL_INDEX %0d, not 3",
                                             head, index));
    pending = host.field_value("IRQ.ERROR", 1);
    foreach (jobs[i]) if (job_irq(jobs[i])) pending |= host.field_value("IRQ.DONE", 1);
    wait_irq(200);
    service_irq(pending);

    // With the fault gone the same layer runs bit-exact
    mem.clear_error_ranges();
    clear_error();
    post_job(jobs[0]);
    doorbell();
    finish_job(jobs[0], 2_000_000, record);
    if (job_irq(jobs[0])) begin
      // The record's write response can take 83 + 119 cycles of this memory, after stalls
      wait_irq(1000);
      service_irq(host.field_value("IRQ.DONE", 1));
    end
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
