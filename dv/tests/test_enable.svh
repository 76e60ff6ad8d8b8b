// CTRL.ENABLE cleared while a job runs with jobs queued behind it

  task automatic test_enable_pause();
    record_t record;
    job_t jobs[4];
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned status;
    int unsigned value;
    logic [1:0] resp;

    watchdog.set_budget(3_000_000, "enable_pause");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // A keyed first job that runs long enough to be paused, and three short unkeyed ones
    for (int i = 0; i < 4; i++) begin
      handle = new_case(seed_value * 29 + i);
      if (i == 0) begin
        setup_rotsum(handle, 3, 2, 2, 2, 1);
        case_set(handle, "rot0", random.range(1, slots - 1));
        case_set(handle, "rot1", slots - 1);
      end else begin
        setup_rotsum(handle, 2, 2, 1, 1, 1);
        case_set(handle, "rot0", 0);
      end
      case_set(handle, "irq", i == 3);
      case_set(handle, "tag", 32'hea00_0000 + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, jobs[i])) return;
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
    end
    set_enable(1);
    doorbell();

    // Every job fetched, the first one running; then ENABLE is cleared
    wait_status("STATUS.QUEUE_LEVEL", 3, 20_000);
    read_status(status);
    if (host.field("STATUS.RUNNING", status) != 1)
      fail("test_enable_pause", $sformatf("STATUS %h: the first job is not running", status));
    set_enable(0);

    // The ring registers stay locked while jobs are queued, although ENABLE is clear
    host.write(host.offset("RING_SIZE"), 16, resp);
    if (resp !== RespSlverr) fail("test_enable_pause", "RING_SIZE written while busy");
    host.write(host.offset("CPL_BASE_LO"), 32'h0040_0000, resp);
    if (resp !== RespSlverr) fail("test_enable_pause", "CPL_BASE_LO written while busy");
    host.expect_reg("RING_SIZE", 32'hffff_ffff, 8);
    host.expect_reg("CPL_BASE_LO", 32'hffff_ffff, RecordBase[31:0]);

    // The running job completes and the queued ones stay queued
    finish_job(jobs[0], 1_000_000, record);
    cycles(5000);
    read_status(status);
    if (host.field("STATUS.RUNNING", status) != 0 || host.field("STATUS.QUEUE_LEVEL", status) != 3 ||
        host.field("STATUS.BUSY", status) != 1 || host.field("STATUS.HALTED", status) != 0)
      fail("test_enable_pause", $sformatf("STATUS %h while disabled with three jobs queued", status));
    host.expect_reg("CPL_INDEX", 32'hffff_ffff, 1);
    host.expect_reg("RING_HEAD", 32'hffff_ffff, 4);
    for (int i = 1; i < 4; i++)
      if (snk_tb_mem_byte(RecordBase + 64 * jobs[i].ring_index + constant("REC_VALID")) != 0)
        fail("test_enable_pause", $sformatf("job %0d has a record while the engine is disabled", i));
    host.read_reg("IRQ_STATUS", value);
    if (value != 0) fail("test_enable_pause", $sformatf("IRQ_STATUS %h while paused", value));

    // Enabled again, the queued jobs run in order, bit-exact
    set_enable(1);
    for (int i = 1; i < 4; i++) finish_job(jobs[i], 600_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    wait_status("STATUS.BUSY", 0, 2000);

    // Disabled and idle, the ring registers take writes again
    set_enable(0);
    host.write(host.offset("RING_SIZE"), 16, resp);
    if (resp !== RespOkay) fail("test_enable_pause", "RING_SIZE refused while disabled and idle");
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
