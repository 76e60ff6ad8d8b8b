// Layer descriptors that the command unit passes and the sequencer refuses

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
