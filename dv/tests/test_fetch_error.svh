// A ring fetch that fails while a job runs with jobs queued behind it

  task automatic test_fetch_error_job();
    record_t record;
    job_t jobs[5];
    job_t rerun[$];
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned status;

    watchdog.set_budget(3_000_000, "fetch_error_job");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    mem.set_stalls(random.range(0, 10), random.range(0, 10), random.range(0, 10), random.range(0, 10),
                   random.range(0, 10));
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // A keyed first job, then four short unkeyed ones
    for (int i = 0; i < 5; i++) begin
      handle = new_case(seed_value * 59 + i);
      if (i == 0) begin
        setup_rotsum(handle, 3, 2, 2, 2, 1);
        case_set(handle, "rot0", random.range(1, slots - 1));
        case_set(handle, "rot1", slots - 1);
      end else begin
        setup_rotsum(handle, 2, 2, 1, 1, 1);
        case_set(handle, "rot0", 0);
      end
      case_set(handle, "tag", 32'hfe70_0000 + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, jobs[i])) return;
      poison_outputs(jobs[i]);
    end

    // Jobs 0 to 2 are fetched, then the fetch of entries 3 and 4 fails while job 0 runs
    for (int i = 0; i < 3; i++) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    wait_status("STATUS.QUEUE_LEVEL", 2, 20_000);
    mem.add_error_range(RingBase + 64 * 3, 64 * 2, random.chance(50), 1, 0);
    for (int i = 3; i < 5; i++) post_job(jobs[i]);
    doorbell();
    read_status(status);
    if (host.field("STATUS.RUNNING", status) != 1)
      fail("test_fetch_error_job", $sformatf("STATUS %h: job 0 no longer runs at the second doorbell", status));

    // Job 0 completes with its own code, the queued jobs are cancelled, AXI_RD is posted,
    // and RING_HEAD stays at the entry whose fetch failed
    finish_job(jobs[0], 1_000_000, record);
    for (int i = 1; i < 3; i++) expect_record(jobs[i].tag, constant("ERR_CANCELLED"), 20_000, record);
    wait_status("STATUS.HALTED", 1, 20_000);
    expect_halted(constant("ERR_AXI_RD"));
    host.expect_reg("RING_HEAD", 32'hffff_ffff, 3);
    host.expect_reg("CPL_INDEX", 32'hffff_ffff, 3);
    for (int i = 3; i < 5; i++)
      if (snk_tb_mem_byte(RecordBase + 64 * jobs[i].ring_index + constant("REC_VALID")) != 0)
        fail("test_fetch_error_job", $sformatf("job %0d has a record although its fetch failed", i));
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // After the clear, entries 3 and 4 are fetched again and run bit-exact
    mem.clear_error_ranges();
    clear_error();
    rerun.push_back(jobs[3]);
    rerun.push_back(jobs[4]);
    finish_jobs(rerun, 600_000);
    host.expect_reg("RING_HEAD", 32'hffff_ffff, 5);
    host.expect_reg("CPL_INDEX", 32'hffff_ffff, 5);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
