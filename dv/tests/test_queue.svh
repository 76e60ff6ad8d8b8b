// More jobs rung in than the job queue holds

  // RING_HEAD is read before CPL_INDEX, so the distance seen is never above the true one
  task automatic queue_limits(input string where);
    int unsigned status;
    int unsigned head;
    int unsigned index;
    int unsigned level;
    int unsigned ahead;
    int unsigned depth = constant("JOB_QUEUE_DEPTH");

    host.read_reg("RING_HEAD", head);
    host.read_reg("CPL_INDEX", index);
    read_status(status);
    level = host.field("STATUS.QUEUE_LEVEL", status);
    ahead = (head + ring_size - index) % ring_size;
    if (level > depth) fail(where, $sformatf("QUEUE_LEVEL %0d above the queue depth %0d", level, depth));
    if (ahead > depth + 1)
      fail(where, $sformatf("RING_HEAD %0d runs %0d entries ahead of CPL_INDEX %0d", head, ahead, index));
  endtask

  localparam int unsigned FirstBatch = 20;
  localparam int unsigned QueueJobs = 24;

  task automatic test_queue_full();
    job_t jobs[QueueJobs];
    record_t record;
    snk_desc stale = new();
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned depth = constant("JOB_QUEUE_DEPTH");
    int unsigned head;
    int unsigned index;

    watchdog.set_budget(6_000_000, "queue_full");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    ring_setup(32);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));

    // A keyed first job holds the queue full; the rest are short unkeyed rotation sums
    for (int i = 0; i < QueueJobs; i++) begin
      handle = new_case(seed_value * 37 + i);
      if (i == 0) begin
        setup_rotsum(handle, 3, 2, 2, 2, 1);
        case_set(handle, "rot0", random.range(1, slots - 1));
        case_set(handle, "rot1", slots - 1);
      end else begin
        setup_rotsum(handle, 2, 2, 1, 1, 1);
        case_set(handle, "rot0", 0);
      end
      case_set(handle, "irq", i == QueueJobs - 1);
      case_set(handle, "tag", 32'h9f00_0000 + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, jobs[i])) return;
      poison_outputs(jobs[i]);
    end

    for (int i = 0; i < FirstBatch; i++) post_job(jobs[i]);
    set_enable(1);
    doorbell();

    // The first job runs while sixteen wait behind it
    wait_status("STATUS.QUEUE_LEVEL", depth, 20_000);
    queue_limits("test_queue_full");
    host.read_reg("RING_HEAD", head);
    host.read_reg("CPL_INDEX", index);
    if (index != 0)
      fail("test_queue_full", $sformatf("CPL_INDEX %0d before the queue filled", index));
    if (head != depth + 1)
      fail("test_queue_full", $sformatf("RING_HEAD %0d with the queue full, expected %0d", head, depth + 1));

    // Entries before RING_HEAD are the host's again, so a fetch of one of them would fail with DESC
    stale.header(8'h7f, 0, 32'hdead_0000);
    for (int i = 0; i < int'(head); i++) stale.store(RingBase + 64 * i);

    // More jobs rung in while the queue is full
    for (int i = FirstBatch; i < QueueJobs; i++) post_job(jobs[i]);
    doorbell();
    cycles(random.range(200, 2000));
    queue_limits("test_queue_full");
    host.read_reg("RING_HEAD", head);
    host.read_reg("CPL_INDEX", index);
    if (index == 0 && head != depth + 1)
      fail("test_queue_full", $sformatf(
           "RING_HEAD %0d after the second doorbell with the first job running", head));

    // One record per job, in ring order
    foreach (jobs[i]) begin
      finish_job(jobs[i], 1_500_000, record);
      queue_limits("test_queue_full");
    end
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    host.expect_reg("RING_HEAD", 32'hffff_ffff, QueueJobs);
    host.expect_reg("CPL_INDEX", 32'hffff_ffff, QueueJobs);
    for (int i = QueueJobs; i < int'(ring_size); i++)
      if (snk_tb_mem_byte(RecordBase + 64 * i + constant("REC_VALID")) != 0)
        fail("test_queue_full", $sformatf("record slot %0d written with %0d jobs rung in", i, QueueJobs));
    wait_status("STATUS.BUSY", 0, 2000);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
