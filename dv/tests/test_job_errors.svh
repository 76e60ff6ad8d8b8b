// Bus errors inside a running job with jobs queued behind it, and the output header writes

  localparam longint unsigned ReferenceSpace = 64'h100_0000_0000;

  // One limb at N = 2^12
  localparam int unsigned LimbBytes = (1 << 12) * 9 / 2;

  function automatic string fault_name(input bit decode_error);
    return decode_error ? "DECERR" : "SLVERR";
  endfunction

  // Short real jobs that queue behind the one that fails
  task automatic load_followers(input int unsigned count, input int unsigned first_tag,
                                input int unsigned seed_base, inout job_t jobs[$], output bit loaded);
    job_t job;
    int   handle;
    for (int i = 0; i < int'(count); i++) begin
      handle = new_case(seed_base + i);
      setup_rotsum(handle, 2, 2, 1, 1, 1);
      case_set(handle, "rot0", random.range(0, (1 << 11) - 1));
      case_set(handle, "tag", first_tag + i);
      loaded = load_case(handle, CaseBase + jobs.size() * CaseSpacing, job);
      if (!loaded) return;
      jobs.push_back(job);
    end
    loaded = 1;
  endtask

  function automatic bit record_in_memory(input int unsigned slot);
    return snk_tb_mem_byte(RecordBase + 64 * (slot % ring_size) + constant("REC_VALID")) != 0;
  endfunction

  // Ring fetches owed their data, counted on the port while ring_watch is set
  bit ring_watch = 0;
  int unsigned ring_reads_owed = 0;

  task automatic watch_ring_reads();
    bit ring_burst[$];
    ring_reads_owed = 0;
    while (ring_watch) begin
      @(posedge clk);
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        ring_burst.push_back(m_axi_araddr >= RingBase && m_axi_araddr < RingBase + 64 * ring_size);
        if (ring_burst[$]) ring_reads_owed++;
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1) begin
        if (ring_burst.size() != 0 && ring_burst.pop_front()) ring_reads_owed--;
      end
    end
  endtask

  // Waits for the error interrupt, counting the records that are in memory by then. The failing
  // job has drained when its own record appears, though a ring fetch may still be owed.
  int unsigned fetch_owed_at_record;

  task automatic wait_error_posted(input int unsigned first_slot, input int unsigned records,
                                   input longint unsigned limit, output int unsigned written);
    longint unsigned waited = 0;
    written = 0;
    forever begin
      while (written < records && record_in_memory(first_slot + written)) begin
        if (written == 0) begin
          fetch_owed_at_record = ring_reads_owed;
          if (mem.reads_outstanding > ring_reads_owed || mem.writes_outstanding > 1)
            fail("tb", $sformatf("%0d reads (%0d ring fetches) and %0d writes owed at the record",
                                 mem.reads_outstanding, ring_reads_owed, mem.writes_outstanding));
        end
        written++;
      end
      if (irq === 1'b1) break;
      @(posedge clk_free);
      waited++;
      if (waited % 1024 == 0) check_progress("tb");
      if (waited > limit) begin
        fail("tb", $sformatf(
             "no error posted within %0d cycles, %0d of %0d records written", limit, written, records));
        diagnose("tb");
        finish_test();
      end
    end
  endtask

  // Records of a job that failed with code and of every job queued behind it, all written
  // before the error was posted
  task automatic check_failed_batch(input string where, input job_t jobs[$], input int unsigned code,
                                    input int unsigned written);
    record_t record;
    if (written != jobs.size())
      fail(where, $sformatf("error posted with %0d of %0d records written", written, jobs.size()));
    expect_halted(code);
    wait_record(record, 10);
    if (record.tag != jobs[0].tag || record.status != code)
      fail(where, $sformatf(
           "failing job's record: %s, expected tag %h status %0d", record_text(record), jobs[0].tag, code));
    if (record.level != 0 || record.scale != 0) fail(where, "failing job's record carries a level or scale");
    if (record.cycles == 0) fail(where, "failing job's record counts no cycles, but the job ran");
    for (int i = 1; i < jobs.size(); i++) begin
      wait_record(record, 10);
      if (record.tag != jobs[i].tag || record.status != constant("ERR_CANCELLED"))
        fail(where, $sformatf(
             "queued job %0d: %s, expected tag %h cancelled", i, record_text(record), jobs[i].tag));
      if (record.cycles != 0 || record.level != 0 || record.scale != 0)
        fail(where, $sformatf("cancelled job %0d carries results", i));
    end
    host.expect_reg("RING_HEAD", 32'hffff_ffff, ring_tail);
    host.expect_reg("CPL_INDEX", 32'hffff_ffff, ring_tail);
    cycles(SettleCycles);
    if (!mem.idle()) fail(where, "memory transactions outstanding after the error was posted");
    service_irq(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
  endtask

  // Runs one of the cancelled jobs again after the clear
  task automatic rerun_job(input job_t job);
    record_t record;
    job_t again = job;
    poison_outputs(again);
    post_job(again);
    doorbell();
    finish_job(again, 1_500_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
  endtask

  // A read error in a running job: AXI_RD, then CANCELLED for each queued job, then the error
  task automatic test_axi_rd_cancel();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned variant = seed_value % 3;
    longint unsigned key_entry;
    longint unsigned key_addr;
    longint unsigned bad_addr;
    int unsigned head;
    int unsigned written;
    bit loaded;
    string place;
    bit decode_error = random.chance(50);
    snk_desc desc = new();

    watchdog.set_budget(4_000_000, "axi_rd_cancel");
    mem.set_latency(random.range(40, 120), random.range(20, 60));
    mem.set_stalls(random.range(0, 15), random.range(0, 15), random.range(0, 15), random.range(0, 15),
                   random.range(0, 15));
    ring_setup(16);

    // Two keyed rotations, so the error can land in the second key while the first streams
    handle = new_case(seed_value * 41);
    setup_rotsum(handle, 3, 2, 2, 2, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "rot1", slots - 1);
    case_set(handle, "tag", 32'hd150_0000);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);
    load_followers(random.range(3, 6), 32'hd150_0001, seed_value * 41 + 1, jobs, loaded);
    if (!loaded) return;

    // Every address chosen is read only once the call's setup is done
    desc.load(job.desc);
    case (variant)
      0: begin
        place = "second weight";
        bad_addr = snk_model_addr(job.handle, "weight") + desc.get("DESC_ROTSUM_W_STRIDE", 4) + 64 +
            64 * random.range(0, LimbBytes / 64 - 1);
      end
      1: begin
        place = "second key";
        key_entry = snk_model_addr(job.handle, "keydir") + 16;
        key_addr = mem_read64(key_entry + 8) & 64'hff_ffff_ffff;
        bad_addr = key_addr + 64 + 64 * random.range(0, LimbBytes / 64 - 1);
      end
      default: begin
        place = "second limb of the first weight";
        bad_addr = snk_model_addr(job.handle, "weight") + 64 +
            64 * random.range(LimbBytes / 64, 2 * LimbBytes / 64 - 1);
      end
    endcase
    note("test_axi_rd_cancel", $sformatf("%s on the read of %h (%s), %0d jobs queued behind",
                                         fault_name(decode_error), bad_addr, place, jobs.size() - 1));

    foreach (jobs[i]) begin
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
    end
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.ERROR", 1));
    set_enable(1);
    doorbell();

    // Every job is in the queue before the fault is armed
    for (int poll = 0; poll < 200; poll++) begin
      host.read_reg("RING_HEAD", head);
      if (head == ring_tail) break;
      cycles(16);
    end
    if (head != ring_tail) fail("test_axi_rd_cancel", $sformatf("RING_HEAD %0d, tail %0d", head, ring_tail));
    mem.add_error_range(bad_addr, 64, decode_error, 1, 0);

    wait_error_posted(jobs[0].ring_index, jobs.size(), 2_000_000, written);
    check_failed_batch("test_axi_rd_cancel", jobs, constant("ERR_AXI_RD"), written);
    if (mem.error_bursts == 0) fail("test_axi_rd_cancel", "the faulty beat was never read");
    mem.clear_error_ranges();
    clear_error();
    host.expect_reg("STATUS", host.field_value("STATUS.HALTED", 1) | host.field_value("STATUS.ERROR", '1), 0);

    // Nothing is left hanging: a queued job runs cleanly
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    rerun_job(jobs[1]);

    // A read error with a ring fetch in flight. The fetch data is dropped, RING_HEAD stays at its
    // first entry, and those jobs run after the clear.
    fetch_behind_error(seed_value * 41 + 20);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

  task automatic fetch_behind_error(input int unsigned seed_base);
    job_t jobs[3];
    record_t record;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned read_latency = mem.read_latency;
    int unsigned write_latency = mem.write_latency;
    int unsigned written;
    int unsigned head;
    longint unsigned bad_addr;
    longint unsigned waited = 0;
    bit seen = 0;
    snk_desc desc = new();

    // Three jobs, the first one keyed and failing, placed apart from the first part's
    for (int i = 0; i < 3; i++) begin
      handle = new_case(seed_base + i);
      if (i == 0) begin
        setup_rotsum(handle, 3, 2, 2, 2, 1);
        case_set(handle, "rot0", random.range(1, slots - 1));
        case_set(handle, "rot1", random.range(1, slots - 1));
      end else begin
        setup_rotsum(handle, 2, 2, 1, 1, 1);
        case_set(handle, "rot0", 0);
      end
      case_set(handle, "tag", 32'hd151_0000 + i);
      if (!load_case(handle, CaseBase + (8 + i) * CaseSpacing, jobs[i])) return;
      poison_outputs(jobs[i]);
    end
    desc.load(jobs[0].desc);
    bad_addr = snk_model_addr(jobs[0].handle, "weight") + desc.get("DESC_ROTSUM_W_STRIDE", 4) + 64 +
        64 * random.range(0, LimbBytes / 64 - 1);
    mem.set_latency(300, write_latency);
    mem.set_stalls(0, 0, 0, 0, 0);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.ERROR", 1));
    post_job(jobs[0]);
    mem.add_slow_range(RingBase + 64 * ring_tail, 128, 5000);
    ring_watch = 1;
    fork
      watch_ring_reads();
      begin
        doorbell();
        wait_status("STATUS.RUNNING", 1, 20_000);
        mem.add_error_range(bad_addr, 64, random.chance(50), 1, 0);

        // The other two are rung in once the faulty beat has returned, so the failing job asks
        // for nothing behind their fetch, and that fetch takes 5,000 cycles more than the rest
        while (!seen) begin
          @(posedge clk);
          seen = m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rresp[1] === 1'b1;
          waited++;
          if (waited % 1024 == 0) check_progress("tb");
        end
        post_job(jobs[1]);
        post_job(jobs[2]);
        doorbell();
        wait_error_posted(jobs[0].ring_index, 1, 2_000_000, written);
        ring_watch = 0;
      end
    join
    mem.set_latency(read_latency, write_latency);
    mem.clear_slow_ranges();

    if (written != 1) fail("test_axi_rd_cancel", "error posted before the failing job's record was written");
    if (fetch_owed_at_record == 0)
      fail("test_axi_rd_cancel",
           "no ring fetch was owed at the failing job's record, so the case was not reached");
    else note("test_axi_rd_cancel", "a ring fetch was owed at the failing job's record");
    wait_record(record, 10);
    if (record.tag != jobs[0].tag || record.status != constant("ERR_AXI_RD"))
      fail("test_axi_rd_cancel", $sformatf("failing job's record: %s", record_text(record)));
    expect_halted(constant("ERR_AXI_RD"));
    host.read_reg("RING_HEAD", head);
    if (head != jobs[1].ring_index)
      fail("test_axi_rd_cancel", $sformatf(
           "RING_HEAD %0d after a dropped fetch, expected %0d", head, jobs[1].ring_index));
    host.expect_reg("CPL_INDEX", 32'hffff_ffff, jobs[1].ring_index);
    wait_memory_idle(20_000);
    for (int i = 1; i < 3; i++)
      if (record_in_memory(jobs[i].ring_index))
        fail("test_axi_rd_cancel", $sformatf("job %0d has a record but was never fetched", i));
    service_irq(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));

    // The entries left in the ring are fetched after the clear
    mem.clear_error_ranges();
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    clear_error();
    finish_job(jobs[1], 1_500_000, record);
    finish_job(jobs[2], 1_500_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

  // Write bursts on the port, checked against the header rules of the completion section.
  // Output o's header is kind o + 1, a record is -1, anything else is a data write.
  bit header_watch = 0;
  int header_next;
  int header_failed;
  int record_kind_seen;

  function automatic int write_kind(input job_t job, input longint unsigned addr);
    if (addr >= RecordBase && addr < RecordBase + 64 * ring_size) return -1;
    for (int out = 0; out < snk_model_outputs(job.handle); out++) begin
      if (addr == output_addr(job, out)) return out + 1;
    end
    return 0;
  endfunction

  task automatic watch_headers(input job_t job);
    int kinds[$];
    int kind;
    int data_owed = 0;
    int headers_owed = 0;
    header_next = 0;
    header_failed = -1;
    record_kind_seen = 0;
    while (header_watch) begin
      @(posedge clk);
      if (rst_n !== 1'b1) continue;

      // Address phase
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        kind = write_kind(job, m_axi_awaddr);
        if (kind < 0) begin
          if (record_kind_seen == 0 && (data_owed != 0 || headers_owed != 0))
            fail("headers", $sformatf(
                 "record written with %0d data and %0d header writes owed", data_owed, headers_owed));
          record_kind_seen++;
        end else if (kind > 0) begin
          if (m_axi_awlen !== 8'd0)
            fail("headers", $sformatf("header %0d written as %0d beats", kind - 1, m_axi_awlen + 1));
          if (data_owed != 0)
            fail("headers", $sformatf("header %0d offered with %0d data writes owed", kind - 1, data_owed));
          if (kind - 1 != header_next)
            fail("headers", $sformatf("header %0d offered, expected header %0d", kind - 1, header_next));
          if (header_failed >= 0)
            fail("headers", $sformatf(
                 "header %0d offered after the write of header %0d failed", kind - 1, header_failed));
          if (record_kind_seen != 0)
            fail("headers", $sformatf("header %0d offered after the record", kind - 1));
          header_next = kind;
          headers_owed++;
        end else begin
          if (header_next != 0 || record_kind_seen != 0)
            fail("headers", $sformatf("data write at %h after the headers started", m_axi_awaddr));
          data_owed++;
        end
        kinds.push_back(kind);
      end

      // Responses, in order because every write has ID 0
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1) begin
        if (kinds.size() == 0) begin
          fail("headers", "write response with no write outstanding");
        end else begin
          kind = kinds.pop_front();
          if (kind > 0) begin
            headers_owed--;
            if (m_axi_bresp[1] && header_failed < 0) header_failed = kind - 1;
          end else if (kind == 0) begin
            data_owed--;
          end
        end
      end
    end
  endtask

  function automatic bit header_written(input job_t job, input int unsigned out, output bit untouched);
    longint unsigned addr = output_addr(job, out);
    longint unsigned reference = 64'h0 + out * 64'h1000_0000;
    bit same = 1;
    untouched = 1;
    snk_tb_model_expected(job.handle, out, reference);
    for (int i = 0; i < 64; i++) begin
      if (snk_tb_mem_byte(addr + i) != snk_tb_mem_byte(ReferenceSpace + reference + i)) same = 0;
      if (snk_tb_mem_byte(addr + i) != 8'hff) untouched = 0;
    end
    return same;
  endfunction

  // Jobs run with the header watch on the first. With an error expected, it returns once the
  // error is posted, with the records written by then in posted_records. With abort_on_header
  // set, CTRL.ABORT is written as soon as the first header is offered, and abort_landed tells
  // whether that write completed before the record was offered.
  int unsigned posted_records;
  bit abort_landed;

  task automatic run_watched(input job_t jobs[$], input bit error_expected, input bit abort_on_header);
    longint unsigned waited = 0;
    foreach (jobs[i]) begin
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
    end
    header_watch = 1;
    abort_landed = 0;
    fork
      watch_headers(jobs[0]);
      begin
        doorbell();
        if (abort_on_header) begin
          while (header_next == 0) begin
            @(posedge clk_free);
            waited++;
            if (waited % 1024 == 0) check_progress("tb");
          end
          host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT"));
          abort_landed = record_kind_seen == 0;
        end
        if (error_expected) begin
          wait_error_posted(jobs[0].ring_index, jobs.size(), 2_000_000, posted_records);
        end else begin
          while (!record_in_memory(jobs[0].ring_index)) begin
            cycles(64);
            check_progress("tb");
          end
        end
        wait_memory_idle(200_000);
        header_watch = 0;
      end
    join
  endtask

  task automatic test_axi_wr_job();
    job_t jobs[$];
    job_t single[$];
    job_t job;
    record_t record;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned out;
    longint unsigned bad_addr;
    bit decode_error;
    bit untouched;
    bit loaded;

    watchdog.set_budget(5_000_000, "axi_wr_job");
    mem.set_latency(random.range(20, 80), random.range(20, 80));
    mem.set_stalls(random.range(0, 15), random.range(0, 15), random.range(0, 15), random.range(0, 15),
                   random.range(0, 15));
    ring_setup(16);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // Three outputs, one keyed rotation and one by 0
    handle = new_case(seed_value * 43);
    setup_rotsum(handle, 2, 2, 1, 2, 3);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "rot1", 0);
    case_set(handle, "tag", 32'hd170_0000);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);
    load_followers(random.range(1, 3), 32'hd170_0001, seed_value * 43 + 1, jobs, loaded);
    if (!loaded) return;

    // A data write fails: AXI_WR, and no header is written
    out = random.range(0, 2);
    decode_error = random.chance(50);
    bad_addr = output_addr(job, out) + 64 * random.range(1, snk_model_output_size(job.handle) / 64 - 1);
    note("test_axi_wr_job", $sformatf(
         "%s on the data write of %h (output %0d)", fault_name(decode_error), bad_addr, out));
    mem.add_error_range(bad_addr, 64, decode_error, 0, 1);
    run_watched(jobs, 1, 0);
    check_failed_batch("test_axi_wr_job", jobs, constant("ERR_AXI_WR"), posted_records);
    if (header_next != 0)
      fail("test_axi_wr_job", $sformatf("%0d headers offered by a failed job", header_next));
    for (int o = 0; o < 3; o++) begin
      void'(header_written(job, o, untouched));
      if (!untouched) fail("test_axi_wr_job", $sformatf("header of output %0d written by a failed job", o));
    end
    mem.clear_error_ranges();
    clear_error();

    // The header of output 1 fails: header 0 is written, header 2 may be, then an AXI_WR record
    decode_error = random.chance(50);
    note("test_axi_wr_job", $sformatf("%s on the header write of output 1", fault_name(decode_error)));
    mem.add_error_range(output_addr(job, 1), 64, decode_error, 0, 1);
    run_watched(jobs, 1, 0);
    check_failed_batch("test_axi_wr_job", jobs, constant("ERR_AXI_WR"), posted_records);
    if (header_failed != 1)
      fail("test_axi_wr_job", $sformatf("failed header seen as %0d, expected 1", header_failed));
    if (!header_written(job, 0, untouched))
      fail("test_axi_wr_job", "header of output 0 not written as the model's");
    if (!header_written(job, 2, untouched) && !untouched)
      fail("test_axi_wr_job", "header of output 2 is neither the model's nor left alone");
    note("test_axi_wr_job", $sformatf(
         "%0d headers offered, header 2 %s", header_next, untouched ? "not written" : "written"));
    mem.clear_error_ranges();
    clear_error();

    // An abort while the headers are written leaves the job's own result alone. The slow write
    // responses hold the headers open for hundreds of cycles, long enough for the register write.
    mem.set_latency(random.range(20, 80), 600);
    run_watched(jobs, 1, 1);
    if (!abort_landed)
      fail("test_axi_wr_job", "the record was offered before the abort landed, so the case was not reached");
    if (posted_records != jobs.size())
      fail("test_axi_wr_job", $sformatf(
           "ABORT posted with %0d of %0d records written", posted_records, jobs.size()));
    finish_job(job, 10, record);
    for (int i = 1; i < jobs.size(); i++) begin
      wait_record(record, 10);
      if (record.tag != jobs[i].tag || record.status != constant("ERR_CANCELLED"))
        fail("test_axi_wr_job", $sformatf(
             "queued job %0d: %s, expected tag %h cancelled", i, record_text(record), jobs[i].tag));
    end
    if (header_next != 3 || header_failed >= 0)
      fail("test_axi_wr_job", $sformatf(
           "aborted headers: %0d offered, failed header %0d", header_next, header_failed));
    expect_halted(constant("ERR_ABORT"));
    host.expect_reg("CPL_INDEX", 32'hffff_ffff, ring_tail);
    service_irq(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    clear_error();
    mem.set_latency(random.range(20, 80), random.range(20, 80));

    // The same job with no fault: every header after the data, in order, then the record
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    single.push_back(job);
    run_watched(single, 0, 0);
    finish_job(job, 10, record);
    if (header_next != 3 || header_failed >= 0 || record_kind_seen != 1)
      fail("test_axi_wr_job", $sformatf("clean job: %0d headers, failed header %0d, %0d records", header_next,
                                        header_failed, record_kind_seen));
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
