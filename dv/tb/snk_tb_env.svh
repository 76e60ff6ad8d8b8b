// Reset, ring, completion, interrupt and scoreboard methods of the testbench class

  localparam longint unsigned RingBase = 64'h0010_0000;
  localparam longint unsigned RecordBase = 64'h0020_0000;
  localparam longint unsigned CaseBase = 64'h1000_0000;
  localparam longint unsigned CaseSpacing = 64'h1000_0000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  snk_rand random;
  int unsigned ring_size = 16;
  int unsigned ring_tail = 0;
  int unsigned next_record = 0;

  // Cases at N = 2^16 on 32 limbs hold about 2 GB of keys and image in the model. With this
  // set, load_case releases them as soon as device memory holds the image.
  bit lean_cases = 0;

  // One reference-model job
  typedef struct {
    int              handle;
    longint unsigned base;
    longint unsigned desc;
    longint unsigned context_addr;
    int unsigned     op;
    int unsigned     tag;
    int unsigned     ring_index;
  } job_t;

  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk_free);
  endtask

  // Resets
  task automatic power_on_reset();
    rst_n <= 1'b0;
    mem_rst_n <= 1'b0;
    cycles(70);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    cycles(2);
    ring_size = constant("RING_SIZE_RESET");
    ring_tail = 0;
    next_record = 0;
  endtask

  // Reset of the engine alone; the memory keeps what it owes
  task automatic engine_reset(input int unsigned length);
    rst_n <= 1'b0;
    cycles(length);
    rst_n <= 1'b1;
    ring_size = constant("RING_SIZE_RESET");
    ring_tail = 0;
    next_record = 0;
  endtask

  // Ring setup and submission
  task automatic ring_setup(input int unsigned size);
    host.write_reg("RING_BASE_LO", RingBase[31:0]);
    host.write_reg("RING_BASE_HI", 32'(RingBase >> 32));
    host.write_reg("CPL_BASE_LO", RecordBase[31:0]);
    host.write_reg("CPL_BASE_HI", 32'(RecordBase >> 32));
    host.write_reg("RING_SIZE", size);
    mem_fill(RingBase, 64 * size, 0);
    mem_fill(RecordBase, 64 * size, 0);
    ring_size = size;
    ring_tail = 0;
    next_record = 0;
    open_record_window();
  endtask

  task automatic set_enable(input bit on);
    host.write_reg("CTRL", on ? constant_field("CTRL.ENABLE") : 0);
  endtask

  function automatic int unsigned constant_field(input string name);
    return host.field_value(name, 32'hffff_ffff);
  endfunction

  // Copies a descriptor into the next ring entry; returns its index
  function automatic int unsigned post(input snk_desc desc);
    int unsigned index = ring_tail;
    desc.store(RingBase + 64 * index);
    mem_fill(RecordBase + 64 * index, 64, 0);
    ring_tail = (ring_tail + 1) % ring_size;
    return index;
  endfunction

  task automatic doorbell();
    host.write_reg("RING_TAIL", ring_tail);
  endtask

  // A job that has moved no memory beat for this long has hung; no layer computes that long
  // between two loads or stores
  localparam longint unsigned StallCycles = 400_000;

  task automatic check_progress(input string where);
    longint unsigned last = (mem.last_read_cycle > mem.last_write_cycle) ? mem.last_read_cycle :
        mem.last_write_cycle;
    if (mem.cycle > last + StallCycles && rst_n === 1'b1) begin
      fail(where, $sformatf("no memory beat for %0d cycles", mem.cycle - last));
      diagnose(where);
      finish_test();
    end
  endtask

  // Completion records, in ring order
  task automatic wait_record(output record_t record, input longint unsigned limit);
    longint unsigned addr = RecordBase + 64 * next_record;
    longint unsigned waited = 0;
    while (snk_tb_mem_byte(addr + constant("REC_VALID")) == 0) begin
      @(posedge clk_free);
      waited++;
      if (waited % 1024 == 0) check_progress("tb");
      if (waited > limit) begin
        // Later records cannot come in order, so end the test here
        fail("tb", $sformatf("no completion record in slot %0d after %0d cycles", next_record, limit));
        diagnose("tb");
        finish_test();
      end
    end
    record = read_record(addr);
    if (record.valid != 1) fail("tb", $sformatf("record %0d valid byte %0d", next_record, record.valid));
    if (record.index != next_record)
      fail("tb", $sformatf("record in slot %0d names ring index %0d", next_record, record.index));
    if (!record.reserved_clear)
      fail("tb", $sformatf("record %0d has reserved bytes set", next_record));
    note("tb", $sformatf("record %0d: %s", next_record, record_text(record)));
    next_record = (next_record + 1) % ring_size;
  endtask

  // A stopped job has nothing in flight once its record is written; the record's own write
  // response may still be owed
  function automatic void expect_quiet(input string where);
    if (mem.reads_outstanding != 0 || mem.writes_outstanding > 1)
      fail(where, $sformatf("%0d reads and %0d writes outstanding at the record", mem.reads_outstanding,
                            mem.writes_outstanding));
  endfunction

  task automatic expect_record(input int unsigned tag, input int unsigned status,
                               input longint unsigned limit, output record_t record);
    wait_record(record, limit);
    if (record.tag != tag || record.status != status)
      fail("tb", $sformatf("record has tag %h status %0d, expected tag %h status %0d", record.tag,
                           record.status, tag, status));
    if (status != constant("ERR_NONE") && (record.level != 0 || record.scale != 0))
      fail("tb", "failed job's record carries a level or scale");
    if (status == constant("ERR_CANCELLED") && record.cycles != 0)
      fail("tb", "cancelled job's record counts cycles");
  endtask

  // Status and interrupts
  task automatic read_status(output int unsigned status);
    host.read_reg("STATUS", status);
  endtask

  task automatic wait_status(input string field, input int unsigned value, input longint unsigned limit);
    int unsigned status;
    longint unsigned waited = 0;
    forever begin
      read_status(status);
      if (host.field(field, status) == value) return;
      cycles(8);
      waited += 8;
      if (waited > limit) begin
        fail("tb", $sformatf("%s did not reach %0d within %0d cycles (STATUS %h)", field, value, limit,
                             status));
        return;
      end
    end
  endtask

  task automatic wait_irq(input longint unsigned limit);
    longint unsigned waited = 0;
    while (irq !== 1'b1) begin
      @(posedge clk_free);
      waited++;
      if (waited % 1024 == 0) check_progress("tb");
      if (waited > limit) begin
        fail("tb", $sformatf("no interrupt within %0d cycles", limit));
        return;
      end
    end
  endtask

  // Nothing owed on the memory port and no request waiting
  function automatic bit memory_quiet();
    return mem.idle() && m_axi_arvalid !== 1'b1 && m_axi_awvalid !== 1'b1 && m_axi_wvalid !== 1'b1;
  endfunction

  // DONE rises only when the record's write response arrives, which can be long after the record
  // is seen in memory. Wait for the port to drain, then give the status register and irq time to
  // follow.
  localparam int unsigned SettleCycles = 8;

  task automatic wait_memory_idle(input longint unsigned limit);
    longint unsigned waited = 0;
    while (!memory_quiet()) begin
      @(posedge clk_free);
      waited++;
      if (waited > limit) begin
        fail("tb", $sformatf("memory still busy after %0d cycles", limit));
        diagnose("tb");
        return;
      end
    end
    cycles(SettleCycles);
  endtask

  // Reads IRQ_STATUS, checks the expected bits are pending, clears them. Every caller has the
  // engine stopped or idle, so the memory settles first.
  task automatic service_irq(input int unsigned expected);
    int unsigned pending;
    wait_memory_idle(200_000);
    host.read_reg("IRQ_STATUS", pending);
    if (pending != expected)
      fail("tb", $sformatf("IRQ_STATUS %h, expected %h", pending, expected));
    host.write_reg("IRQ_STATUS", pending);
    cycles(3);
    host.read_reg("IRQ_STATUS", pending);
    if (pending != 0) fail("tb", $sformatf("IRQ_STATUS %h after write-one-to-clear", pending));
    if (irq !== 1'b0) fail("tb", "irq still high after clearing IRQ_STATUS");
  endtask

  task automatic clear_error();
    int unsigned control;
    host.read_reg("CTRL", control);
    host.write_reg("CTRL", control | constant_field("CTRL.CLEAR_ERROR"));
  endtask

  task automatic expect_halted(input int unsigned code);
    int unsigned status;
    read_status(status);
    if (host.field("STATUS.HALTED", status) != 1 || host.field("STATUS.ERROR", status) != code)
      fail("tb", $sformatf("STATUS %h, expected halted with error %0d", status, code));
  endtask

  // 64-bit counter, low word first
  task automatic read_perf(input string name, output longint unsigned value);
    int unsigned low;
    int unsigned high;
    logic [1:0] resp;
    host.read_reg(name, low);
    host.read(host.offset(name) + constant("PERF_HI"), high, resp);
    if (resp !== RespOkay) fail("tb", $sformatf("read of %s high word answered %b", name, resp));
    value = {high, low};
  endtask

  // A test that needs a larger ring than the build has fails rather than skips
  task automatic require_log_n(input int unsigned log_n);
    if (MAX_LOG_N < log_n) begin
      fail("tb", $sformatf("test needs N = 2^%0d, this build stops at 2^%0d", log_n, MAX_LOG_N));
      finish_test();
    end
  endtask

  // Reference-model jobs
  // Every case knows the build, so the model predicts DESC and CAPACITY as this engine must,
  // and it logs the plan of every call
  function automatic int new_case(input int unsigned seed);
    int handle = snk_model_new(int'(seed));
    if (handle < 0) begin
      fail("tb", "reference model refused a new case");
      return handle;
    end
    case_set(handle, "lanes", LANES);
    case_set(handle, "banks", BANKS);
    case_set(handle, "bank_rows", BANK_ROWS);
    case_set(handle, "max_log_n", MAX_LOG_N);
    case_set(handle, "max_limbs", MAX_LIMBS);
    case_set(handle, "show_plan", 1);
    return handle;
  endfunction

  function automatic void case_set(input int handle, input string name, input longint value);
    if (snk_model_set(handle, name, value) != 0)
      fail("tb", $sformatf("reference model has no parameter %s", name));
  endfunction

  // Builds the case, loads its image and opens the regions the job may write
  function automatic bit load_case(input int handle, input longint unsigned base, output job_t job);
    snk_desc desc = new();
    longint unsigned ct_out;
    longint unsigned out_stride;
    longint unsigned workspace;
    longint unsigned beats;
    job.handle = handle;
    job.base = base;
    case_set(handle, "base", longint'(base));
    if (snk_model_build(handle) != 0) begin
      fail("tb", "reference model could not build the case");
      return 0;
    end
    if (lean_cases) snk_model_drop_keys(handle);
    beats = snk_tb_model_load(handle, base);
    if (lean_cases) snk_model_drop_image(handle);
    job.desc = snk_model_addr(handle, "desc");
    job.context_addr = snk_model_addr(handle, "ctx");
    desc.load(job.desc);
    job.op = desc.get("DESC_OPCODE", 1);
    job.tag = desc.get("DESC_TAG", 4);
    ct_out = snk_model_addr(handle, "ct_out");
    out_stride = (job.op == constant("OP_ROTSUM")) ? desc.get("DESC_ROTSUM_OUT_STRIDE", 4) : 0;
    workspace = snk_model_addr(handle, "ws");
    mem.add_write_window(ct_out, out_stride * (snk_model_outputs(handle) - 1) +
                                 ((snk_model_output_size(handle) + 63) / 64) * 64);
    if (desc.get("DESC_WS_SIZE", 4) != 0) mem.add_write_window(workspace, desc.get("DESC_WS_SIZE", 4));
    note("tb", $sformatf(
         "case loaded: %0d beats at %h, %0d outputs of %0d bytes at %h, workspace %0d bytes at %h, expected status %0d",
         beats, base, snk_model_outputs(handle), snk_model_output_size(handle), ct_out,
         desc.get("DESC_WS_SIZE", 4), workspace, snk_model_expect_status(handle)));
    return 1;
  endfunction

  // Windows add up over a test; the completion ring is always one of them
  function automatic void open_record_window();
    mem.add_write_window(RecordBase, 64 * 32768);
  endfunction

  function automatic void post_job(inout job_t job);
    snk_desc desc = new();
    desc.load(job.desc);
    job.ring_index = post(desc);
  endfunction

  // Output o of a job: ROTSUM outputs lie out_stride apart
  function automatic longint unsigned output_addr(input job_t job, input int unsigned out);
    snk_desc desc = new();
    desc.load(job.desc);
    if (job.op == constant("OP_ROTSUM"))
      return snk_model_addr(job.handle, "ct_out") + out * desc.get("DESC_ROTSUM_OUT_STRIDE", 4);
    return snk_model_addr(job.handle, "ct_out");
  endfunction

  // Fills the outputs with words above every prime, so a limb the engine never writes is caught
  function automatic void poison_outputs(input job_t job);
    for (int out = 0; out < snk_model_outputs(job.handle); out++)
      mem_fill(output_addr(job, out), snk_model_output_size(job.handle), 8'hff);
  endfunction

  // Scoreboard: every output limb bit-exact with the model and below its prime
  function automatic bit check_outputs(input job_t job);
    int poly;
    int limb;
    int coeff;
    int count;
    int header_byte;
    longint got;
    longint want;
    int result;
    longint unsigned addr;
    bit clean = 1;
    for (int out = 0; out < snk_model_outputs(job.handle); out++) begin
      longint unsigned reference = 64'h0 + out * 64'h1000_0000;
      addr = output_addr(job, out);
      snk_tb_model_expected(job.handle, out, reference);
      result = snk_tb_compare_ct(addr, reference, job.context_addr, poly, limb, coeff, got, want, count,
                                 header_byte);
      if (header_byte >= 0)
        fail("scoreboard", $sformatf("output %0d at %h: header byte %0d is %h, model %h", out, addr,
                                     header_byte, snk_tb_mem_byte(addr + header_byte),
                                     snk_tb_mem_byte(64'h100_0000_0000 + reference + header_byte)));
      case (result)
        0: note("scoreboard", $sformatf("output %0d matches the model", out));
        1: note("scoreboard", $sformatf("output %0d limbs match the model", out));
        2:
        fail("scoreboard", $sformatf(
             "output %0d: %0d faults, first at poly %0d limb %0d coefficient %0d: %h, model %h", out,
             count, poly, limb, coeff, got, want));
        3:
        fail("scoreboard", $sformatf(
             "output %0d: %0d faults, first at poly %0d limb %0d coefficient %0d: %h not below its prime",
             out, count, poly, limb, coeff, got));
        default:
        fail("scoreboard", $sformatf("output %0d: context prime %0d is %h, not a 36-bit prime", out, limb,
                                     want));
      endcase
      if (result != 0) clean = 0;
    end
    return clean;
  endfunction

  // State of the engine and the memory when a wait runs out
  task automatic diagnose(input string where);
    int unsigned status;
    int unsigned head;
    int unsigned index;
    host.read_reg("STATUS", status);
    host.read_reg("RING_HEAD", head);
    host.read_reg("CPL_INDEX", index);
    note(where, $sformatf(
         "STATUS %h RING_HEAD %0d CPL_INDEX %0d, memory: %0d reads and %0d writes outstanding, last read beat at cycle %0d, last write beat at cycle %0d of %0d",
         status, head, index, mem.reads_outstanding, mem.writes_outstanding, mem.last_read_cycle,
         mem.last_write_cycle, mem.cycle));
  endtask

  // Waits for the job's record and checks it and the outputs against the model
  task automatic finish_job(input job_t job, input longint unsigned limit, output record_t record);
    int unsigned status = snk_model_expect_status(job.handle);
    expect_record(job.tag, status, limit, record);
    if (status == constant("ERR_NONE") && record.status == status) begin
      if (record.level != snk_model_expect_level(job.handle) ||
          record.scale != longint'(snk_model_expect_scale(job.handle)))
        fail("tb", $sformatf("record level %0d scale %h, model level %0d scale %h", record.level,
                             record.scale, snk_model_expect_level(job.handle),
                             snk_model_expect_scale(job.handle)));
      void'(check_outputs(job));
    end
  endtask

  // Decrypted output against the model's float64 result, after the limbs have matched
  function automatic void check_decoded(input job_t job, input string where, input real bound);
    real mean_error;
    real max_error;

    // A job that wrote no output has already failed on its record
    if (snk_tb_mem_byte(output_addr(job, 0)) == 8'hff) begin
      note(where, "no output header to decode");
      return;
    end
    void'(snk_tb_model_collect(job.handle, 0, output_addr(job, 0)));
    mean_error = snk_model_decode_error(job.handle, 0, 0);
    max_error = snk_model_decode_error(job.handle, 0, 1);
    note(where, $sformatf("decoded output: mean absolute error 2^%0.2f, maximum 2^%0.2f",
                          $ln(mean_error) / $ln(2.0), $ln(max_error) / $ln(2.0)));
    if (!(max_error <= bound))
      fail(where, $sformatf("decoded output off by up to %g against float64, bound %g", max_error, bound));
  endfunction

  function automatic bit job_irq(input job_t job);
    snk_desc desc = new();
    desc.load(job.desc);
    return (desc.get("DESC_FLAGS", 1) & constant("FLAG_IRQ")) != 0;
  endfunction

  // Records of jobs posted together, in ring order, each checked against the model. The first
  // job that ends with an error halts the engine. The jobs fetched behind it must be cancelled,
  // and those not yet fetched stay in the ring with no record. The test then drops them and
  // clears the error. Callers enable both interrupts.
  task automatic finish_jobs(input job_t jobs[$], input longint unsigned limit);
    record_t record;
    int unsigned head;
    int unsigned index;
    int unsigned code = constant("ERR_NONE");
    bit done_expected = 0;
    int stopped = -1;

    foreach (jobs[i]) begin
      finish_job(jobs[i], limit, record);
      note("tb", $sformatf("job %0d took %0d cycles", i, record.cycles));
      done_expected |= job_irq(jobs[i]);
      if (record.status != constant("ERR_NONE") ||
          snk_model_expect_status(jobs[i].handle) != constant("ERR_NONE")) begin
        stopped = i;
        code = record.status;
        expect_quiet("tb");
        break;
      end
    end
    if (stopped < 0) begin
      if (done_expected) begin
        wait_irq(200);
        service_irq(host.field_value("IRQ.DONE", 1));
      end
      return;
    end

    // Cancelled behind the failure, or never fetched
    wait_status("STATUS.HALTED", 1, 20_000);
    host.read_reg("RING_HEAD", head);
    host.read_reg("CPL_INDEX", index);
    if (index != head) fail("tb", $sformatf("halted with RING_HEAD %0d and CPL_INDEX %0d", head, index));
    for (int i = stopped + 1; i < jobs.size(); i++) begin
      if (jobs[i].ring_index == head) begin
        for (int j = i; j < jobs.size(); j++) begin
          if (snk_tb_mem_byte(RecordBase + 64 * jobs[j].ring_index + constant("REC_VALID")) != 0)
            fail("tb", $sformatf("job %0d was never fetched but has a record", j));
        end
        note("tb", $sformatf("jobs %0d to %0d stay in the ring", i, jobs.size() - 1));
        break;
      end
      wait_record(record, 10);
      if (record.tag != jobs[i].tag || record.status != constant("ERR_CANCELLED"))
        fail("tb", $sformatf("job %0d behind the failure: %s, expected tag %h cancelled", i,
                             record_text(record), jobs[i].tag));
      if (record.cycles != 0 || record.level != 0 || record.scale != 0)
        fail("tb", $sformatf("cancelled job %0d carries results", i));
      done_expected |= job_irq(jobs[i]);
    end
    expect_halted(code);
    wait_irq(200);
    service_irq(host.field_value("IRQ.ERROR", 1) | (done_expected ? host.field_value("IRQ.DONE", 1) : 0));

    // Drop what is left in the ring and resume
    host.write_reg("RING_TAIL", head);
    ring_tail = head;
    clear_error();
    host.expect_reg("STATUS", host.field_value("STATUS.HALTED", 1) | host.field_value("STATUS.ERROR", '1), 0);
  endtask

  // Test end
  task automatic finish_test();
    cycles(4);
    mem.report();
    ntt_monitor.report();
    if (error_count == 0) begin
      $display("TEST PASSED: %s seed %0d", test_name, seed_value);
      $finish;
    end else begin
      $display("TEST FAILED: %s seed %0d, %0d errors", test_name, seed_value, error_count);
      $fatal(1, "test failed");
    end
  endtask
