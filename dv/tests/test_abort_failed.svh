// CTRL.ABORT written while a job that has already failed drains

  task automatic test_abort_failed();
    record_t record;
    job_t jobs[3];
    int handle;
    int unsigned slots = (1 << 12) / 2;
    bit abort_done = 0;
    bit error_seen = 0;
    bit abort_first = 0;
    int unsigned delay = 0;
    longint unsigned error_cycle;

    watchdog.set_budget(3_000_000, "abort_failed");
    void'($value$plusargs("ABORT_DELAY=%d", delay));

    // A slow memory keeps the failed job draining long after its error beat
    mem.set_latency(400, 60);
    mem.set_stalls(0, 10, 0, 0, 0);
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    for (int i = 0; i < 3; i++) begin
      handle = new_case(seed_value * 61 + i);
      setup_rotsum(handle, 3, 2, 2, 2, 1);
      case_set(handle, "rot0", random.range(1, slots - 1));
      case_set(handle, "conj1", 1);
      case_set(handle, "tag", 32'hab0f_0000 + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, jobs[i])) return;
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
    end

    // The first weight beat of job 0 fails; the abort is written once that beat has arrived
    mem.add_error_range(snk_model_addr(jobs[0].handle, "weight") + 64, 64, random.chance(50), 1, 0);
    set_enable(1);
    doorbell();
    fork
      begin
        do @(posedge clk_free);
        while (!(m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rresp[1] === 1'b1));
        error_seen = 1;
        error_cycle = mem.cycle;
        note("test_abort_failed", $sformatf("error beat at memory cycle %0d with %0d reads outstanding",
                                            error_cycle, mem.reads_outstanding));
        cycles(delay);
        host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT"));
        abort_done = 1;
        note("test_abort_failed", $sformatf("abort written by memory cycle %0d, %0d cycles after the error beat",
                                            mem.cycle, mem.cycle - error_cycle));
      end
      begin
        expect_record(jobs[0].tag, constant("ERR_AXI_RD"), 1_500_000, record);
        abort_first = abort_done;
        note("test_abort_failed", $sformatf("record of job 0 seen at memory cycle %0d", mem.cycle));
      end
    join
    if (!abort_first)
      fail("test_abort_failed", "the record came before the abort was written, so the case was not reached");
    expect_quiet("test_abort_failed");

    // The failed job's code is posted, not ABORT, and the queue is cancelled
    for (int i = 1; i < 3; i++) expect_record(jobs[i].tag, constant("ERR_CANCELLED"), 20_000, record);
    wait_status("STATUS.HALTED", 1, 20_000);
    expect_halted(constant("ERR_AXI_RD"));
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    mem.clear_error_ranges();
    clear_error();

    // A cancelled job runs bit-exact afterwards
    mem.set_latency(40, 20);
    post_job(jobs[1]);
    doorbell();
    finish_job(jobs[1], 800_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
