// Rings above 4 GiB, and a doorbell that meets a ring fetch in flight

  localparam longint unsigned HighRingBase = 64'ha5_4000_0000;
  localparam longint unsigned HighRecordBase = 64'h5a_8000_0000;

  task automatic wait_high_record(input int unsigned index, input longint unsigned limit,
                                  output record_t record);
    longint unsigned addr = HighRecordBase + 64 * index;
    longint unsigned waited = 0;
    while (snk_tb_mem_byte(addr + constant("REC_VALID")) == 0) begin
      @(posedge clk_free);
      waited++;
      if (waited % 1024 == 0) check_progress("test_ring_high");
      if (waited > limit) begin
        fail("test_ring_high", $sformatf("no completion record in slot %0d after %0d cycles", index, limit));
        diagnose("test_ring_high");
        finish_test();
      end
    end
    record = read_record(addr);
    note("test_ring_high", $sformatf("record %0d: %s", index, record_text(record)));
    if (record.valid != 1 || record.index != index || !record.reserved_clear)
      fail("test_ring_high", $sformatf("record in slot %0d is malformed", index));
  endtask

  task automatic test_ring_high();
    record_t record;
    job_t jobs[4];
    snk_desc desc;
    int handle;
    int unsigned size = 8;
    bit in_flight;

    watchdog.set_budget(2_000_000, "ring_high");
    mem.set_latency(random.range(20, 60), random.range(10, 30));

    // Address bits [39:32] of both rings are nonzero
    host.write_reg("RING_BASE_LO", HighRingBase[31:0]);
    host.write_reg("RING_BASE_HI", 32'(HighRingBase >> 32));
    host.write_reg("CPL_BASE_LO", HighRecordBase[31:0]);
    host.write_reg("CPL_BASE_HI", 32'(HighRecordBase >> 32));
    host.write_reg("RING_SIZE", size);
    mem_fill(HighRingBase, 64 * size, 0);
    mem_fill(HighRecordBase, 64 * size, 0);
    mem.add_write_window(HighRecordBase, 64 * size);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // Short unkeyed rotation sums, the last with the IRQ flag
    for (int i = 0; i < 4; i++) begin
      handle = new_case(seed_value * 53 + i);
      setup_rotsum(handle, 2, 2, 1, 1, 1);
      case_set(handle, "rot0", 0);
      case_set(handle, "irq", i == 3);
      case_set(handle, "tag", 32'h41ab_0000 + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, jobs[i])) return;
      poison_outputs(jobs[i]);
    end

    // Ring reads take 800 cycles, so the second doorbell lands while the first fetch is owed
    mem.add_slow_range(HighRingBase, 64 * size, 800);
    for (int i = 0; i < 2; i++) begin
      desc = new();
      desc.load(jobs[i].desc);
      desc.store(HighRingBase + 64 * i);
    end
    set_enable(1);
    host.write_reg("RING_TAIL", 2);
    for (int waited = 0; mem.reads_outstanding == 0; waited++) begin
      if (waited == 2000) begin
        fail("test_ring_high", "no ring fetch after the first doorbell");
        break;
      end
      @(posedge clk_free);
    end
    for (int i = 2; i < 4; i++) begin
      desc = new();
      desc.load(jobs[i].desc);
      desc.store(HighRingBase + 64 * i);
    end
    host.write_reg("RING_TAIL", 4);
    in_flight = mem.reads_outstanding != 0 && snk_tb_mem_byte(HighRecordBase + constant("REC_VALID")) == 0;
    if (!in_flight) fail("test_ring_high", "the first fetch had returned before the second doorbell");

    // Each entry fetched exactly once: one record per job in ring order, bit-exact
    foreach (jobs[i]) begin
      wait_high_record(i, 600_000, record);
      if (record.tag != jobs[i].tag || record.status != snk_model_expect_status(jobs[i].handle))
        fail("test_ring_high", $sformatf("record %0d: %s, expected tag %h status %0d", i, record_text(record),
                                         jobs[i].tag, snk_model_expect_status(jobs[i].handle)));
      else if (record.level != snk_model_expect_level(jobs[i].handle) ||
               record.scale != longint'(snk_model_expect_scale(jobs[i].handle)))
        fail("test_ring_high", $sformatf("record %0d level %0d scale %h, model level %0d scale %h", i,
                                         record.level, record.scale, snk_model_expect_level(jobs[i].handle),
                                         snk_model_expect_scale(jobs[i].handle)));
      else void'(check_outputs(jobs[i]));
    end
    wait_irq(500);
    service_irq(host.field_value("IRQ.DONE", 1));
    wait_status("STATUS.BUSY", 0, 2000);
    host.expect_reg("RING_HEAD", 32'hffff_ffff, 4);
    host.expect_reg("CPL_INDEX", 32'hffff_ffff, 4);
    for (int i = 4; i < int'(size); i++)
      if (snk_tb_mem_byte(HighRecordBase + 64 * i + constant("REC_VALID")) != 0)
        fail("test_ring_high", $sformatf("record slot %0d written with four jobs rung in", i));
    if (snk_tb_mem_byte(RecordBase + constant("REC_VALID")) != 0)
      fail("test_ring_high", "a record was written below 4 GiB");
    mem.clear_slow_ranges();
    set_enable(0);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
