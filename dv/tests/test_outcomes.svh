// Weight and mask headers, LEVEL ahead of the directory, DONE on a lost record, and units that
// meet a sleeping bank or a context reload

  // Runs one job that must stop with the given code and write no output, then clears the halt
  task automatic expect_stop(input string where, input string what, inout job_t job,
                             input int unsigned code);
    record_t record;
    int unsigned pending = host.field_value("IRQ.ERROR", 1);
    if (job_irq(job)) pending |= host.field_value("IRQ.DONE", 1);
    if (snk_model_expect_status(job.handle) != code)
      fail(where, $sformatf("%s: the model expects status %0d, not %0d", what,
                            snk_model_expect_status(job.handle), code));
    poison_outputs(job);
    post_job(job);
    doorbell();
    expect_record(job.tag, code, 1_500_000, record);
    expect_quiet(where);
    if (record.level != 0 || record.scale != 0)
      fail(where, $sformatf("%s: record carries level %0d scale %h", what, record.level,
                            record.scale));
    for (int out = 0; out < snk_model_outputs(job.handle); out++) begin
      for (int i = 0; i < 64; i += 4) begin
        if (mem_read32(output_addr(job, out) + i) != 32'hffff_ffff) begin
          fail(where, $sformatf("%s: output %0d header written", what, out));
          break;
        end
      end
    end
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(code);
    wait_irq(200);
    service_irq(pending);
    clear_error();
    note(where, $sformatf("%s: status %0d after %0d cycles", what, record.status, record.cycles));
  endtask

  // Header field f (1 log_n, 2 q_limbs, 3 p_limbs) as the model wrote it and as the call expects
  function automatic void check_spoiled(input string what, input longint unsigned addr,
                                        input int unsigned field, input int unsigned expected);
    int unsigned value = snk_tb_mem_byte(addr + field - 1);
    if (value == expected)
      fail("test_weight_headers", $sformatf("%s: header byte %0d is %0d, the fault is missing", what,
                                            field - 1, value));
    else
      note("test_weight_headers", $sformatf("%s: header byte %0d is %0d, the call expects %0d", what,
                                            field - 1, value, expected));
  endfunction

  task automatic test_weight_headers();
    string names[3] = '{"log_n", "q_limbs", "p_limbs"};
    int order[3] = '{2, 3, 1};
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned spacing = 0;

    watchdog.set_budget(6_000_000, "weight_headers");
    mem.set_latency(random.range(20, 60), random.range(10, 30));
    ring_setup(16);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // ROTSUM with the weights before ModDown (level 2, k = 2), each field in turn
    foreach (order[i]) begin
      int field = order[i];
      handle = new_case(seed_value * 71 + field);
      setup_rotsum(handle, 3, 2, 2, 2, 1);
      case_set(handle, "level", 2);
      case_set(handle, "rot1", random.range(1, slots - 1));
      case_set(handle, "bad_header", field);
      case_set(handle, "tag", 32'h4ead_0000 + field);
      if (!load_case(handle, CaseBase + (spacing++) * CaseSpacing, job)) return;
      check_spoiled($sformatf("rotation sum weight %s", names[field-1]),
                    snk_model_addr(handle, "weight"), field, (field == 1) ? 12 : (field == 2) ? 3 : 2);
      expect_stop("test_weight_headers", $sformatf("rotation sum weight %s", names[field-1]), job,
                  constant("ERR_DESC"));
      snk_model_free(handle);
    end

    // ROTSUM with the weights after ModDown: p_limbs must be 0
    handle = new_case(seed_value * 71 + 4);
    setup_rotsum(handle, 3, 2, 2, 1, 2);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "bad_header", 3);
    case_set(handle, "tag", 32'h4ead_0004);
    if (!load_case(handle, CaseBase + (spacing++) * CaseSpacing, job)) return;
    check_spoiled("rotation sum after ModDown, weight p_limbs", snk_model_addr(handle, "weight"), 3, 0);
    expect_stop("test_weight_headers", "rotation sum after ModDown, weight p_limbs", job,
                constant("ERR_DESC"));
    snk_model_free(handle);

    // 1x1 layer 4x4x4 to 4x4x4 at level 3: the first mask belongs to the placement at level 2
    foreach (order[i]) begin
      int field = order[i];
      handle = new_case(seed_value * 71 + 8 + field);
      setup_conv(handle, 12, 3, 2, 2, 4, 4, 4, 4, 1, 1, 1, 0);
      case_set(handle, "bad_header", field);
      case_set(handle, "bad_header_call", 1);
      case_set(handle, "tag", 32'h4eae_0000 + field);
      if (!load_case(handle, CaseBase + (spacing++) * CaseSpacing, job)) return;
      check_spoiled($sformatf("layer mask %s", names[field-1]), snk_model_addr(handle, "mask"),
                    field, (field == 1) ? 12 : (field == 2) ? 3 : 2);
      expect_stop("test_weight_headers", $sformatf("layer mask %s", names[field-1]), job,
                  constant("ERR_DESC"));
      snk_model_free(handle);
    end
  endtask

  // Addresses of read bursts while a job runs, for checks of what a job reads
  longint unsigned read_log[$];
  longint unsigned read_log_cycle[$];
  int unsigned read_log_writes[$];
  int unsigned read_log_reads[$];
  int unsigned read_log_beats[$];
  int unsigned read_log_ntt[$];
  logic [NumGates-1:0] read_log_gates[$];
  bit read_log_on;

  task automatic start_read_log();
    read_log.delete();
    read_log_cycle.delete();
    read_log_writes.delete();
    read_log_reads.delete();
    read_log_beats.delete();
    read_log_ntt.delete();
    read_log_gates.delete();
    read_log_on = 1;
    fork
      while (read_log_on) begin
        @(posedge clk_free);
        if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
          read_log.push_back(longint'(m_axi_araddr));
          read_log_cycle.push_back(mem.cycle);
          read_log_writes.push_back(mem.writes_outstanding);
          read_log_reads.push_back(mem.reads_outstanding);
          read_log_beats.push_back(int'(m_axi_arlen) + 1);
          read_log_ntt.push_back(ntt_monitor.in_flight());
          read_log_gates.push_back(dut.pwr.clk_en);
        end
      end
    join_none
  endtask

  function automatic int read_log_hits(input longint unsigned low, input longint unsigned bytes);
    int hits = 0;
    foreach (read_log[i]) if (read_log[i] + 64 * 16 > low && read_log[i] < low + bytes) hits++;
    return hits;
  endfunction

  // A ROTSUM that rescales at level 0 stops with LEVEL at its input header, ahead of a bad
  // directory entry or key header, and never reads its directory
  task automatic test_level_keydir();
    job_t job;
    int handle;
    int unsigned slots = (1 << 12) / 2;
    longint unsigned keydir;
    longint unsigned key;
    int unsigned good;

    watchdog.set_budget(2_000_000, "level_keydir");
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    handle = new_case(seed_value * 73 + 1);
    setup_rotsum(handle, 3, 2, 2, 2, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "rot1", random.range(1, slots - 1));
    case_set(handle, "level", 0);
    case_set(handle, "rescale", 1);
    case_set(handle, "bad_keydir", 1);
    case_set(handle, "tag", 32'h1e7e_0001);
    if (!load_case(handle, CaseBase, job)) return;
    keydir = snk_model_addr(handle, "keydir");
    if (snk_model_expect_keydir(handle, 0) != int'(constant("ERR_LEVEL")))
      fail("test_level_keydir", "the model does not give LEVEL ahead of a directory fault");

    // Bad entry 1 from the model's image
    start_read_log();
    expect_stop("test_level_keydir", "bad directory entry", job, constant("ERR_LEVEL"));
    read_log_on = 0;
    if (read_log_hits(keydir, 64) != 0)
      fail("test_level_keydir", $sformatf("the directory at %h was read", keydir));

    // Entry 0's key header names another element as well
    key = mem_read64(keydir + 8) & 64'hff_ffff_ffff;
    good = mem_read32(key);
    mem_write32(key, (good + 2) % (2 << 12) == 1 ? 3 : (good + 2) % (2 << 12));
    job.tag += 32'h10;
    mem_write32(job.desc + constant("DESC_TAG"), job.tag);
    start_read_log();
    expect_stop("test_level_keydir", "bad directory entry and key header", job, constant("ERR_LEVEL"));
    read_log_on = 0;
    if (read_log_hits(keydir, 64) != 0 || read_log_hits(key, 64) != 0)
      fail("test_level_keydir", "the directory or a key header was read");
    mem_write32(key, good);
    snk_model_free(handle);
  endtask

  // A record write that fails on a job with the IRQ flag sets DONE and ERROR, and one without
  // the flag sets ERROR alone
  task automatic test_record_irq();
    job_t job;
    record_t record;
    int handle;
    int unsigned status;
    int unsigned pending;
    int unsigned done = host.field_value("IRQ.DONE", 1);
    int unsigned error = host.field_value("IRQ.ERROR", 1);
    snk_desc desc = new();

    watchdog.set_budget(3_000_000, "record_irq");
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", done | error);
    set_enable(1);

    handle = new_case(seed_value * 79 + 1);
    setup_rotsum(handle, 3, 2, 2, 2, 1);
    case_set(handle, "rot1", random.range(1, (1 << 11) - 1));
    case_set(handle, "tag", 32'h1ac0_0001);
    if (!load_case(handle, CaseBase, job)) return;

    for (int flagged = 1; flagged >= 0; flagged--) begin
      int unsigned slot;
      desc.load(job.desc);
      desc.set("DESC_FLAGS", flagged ? constant("FLAG_IRQ") : 0, 1);
      desc.set("DESC_TAG", job.tag + flagged * 32'h100, 4);
      poison_outputs(job);
      slot = post(desc);
      mem.add_error_range(RecordBase + 64 * slot, 64, random.chance(50), 0, 1);
      doorbell();
      wait_status("STATUS.HALTED", 1, 1_500_000);
      expect_halted(constant("ERR_AXI_WR"));
      if (snk_tb_mem_byte(RecordBase + 64 * slot + constant("REC_VALID")) != 0)
        fail("test_record_irq", "record written through a failing write");
      host.read_reg("CPL_INDEX", status);
      if (status != (slot + 1) % ring_size)
        fail("test_record_irq", $sformatf("CPL_INDEX %0d after the lost record of slot %0d", status, slot));
      void'(check_outputs(job));
      next_record = (slot + 1) % ring_size;
      wait_memory_idle(200_000);
      wait_irq(200);
      host.read_reg("IRQ_STATUS", pending);
      note("test_record_irq", $sformatf("IRQ flag %0d: IRQ_STATUS %h after the lost record", flagged,
                                        pending));
      service_irq(flagged ? (done | error) : error);
      mem.clear_error_ranges();
      clear_error();
    end
    snk_model_free(handle);
  endtask

  // Accesses that wait on a bank that is asleep or still waking while every unit is gated off,
  // and the unit that starts first after each such wait. With every clock enable off no unit
  // has work or is busy, so the waiting micro-op sits at the dispatcher and the first unit to
  // start takes it. The NTT starts when it takes a micro-op or its enable rises, the others
  // when their enables rise. Two units starting in one cycle leave the access unattributed.
  longint unsigned wake_wait_cycles;
  longint unsigned wake_idle_cycles;
  int unsigned wake_ntt;
  int unsigned wake_lanes;
  int unsigned wake_mover;
  int unsigned wake_other;
  bit wake_probe_on;

  task automatic start_wake_probe();
    wake_wait_cycles = 0;
    wake_idle_cycles = 0;
    wake_ntt = 0;
    wake_lanes = 0;
    wake_mover = 0;
    wake_other = 0;
    wake_probe_on = 1;
    fork
      begin
        bit waited = 0;
        logic [NumGates-1:0] started;
        while (wake_probe_on) begin
          @(posedge clk_free);
          started = dut.pwr.clk_en;
          if (dut.ntt_uop.valid === 1'b1 && dut.ntt_uop.ready === 1'b1) started[GATE_NTT] = 1'b1;
          if ((dut.pwr.bank_wanted & ~dut.pwr.bank_awake) != 0) wake_wait_cycles++;

          // First start after a wait with every unit idle
          if (waited && started != '0) begin
            case (started)
              NumGates'(1) << GATE_NTT: wake_ntt++;
              NumGates'(1) << GATE_LANES: wake_lanes++;
              NumGates'(1) << GATE_DMA: wake_mover++;
              default: wake_other++;
            endcase
            waited = 0;
          end

          if ((dut.pwr.bank_wanted & ~dut.pwr.bank_awake) != 0 && started === '0) begin
            wake_idle_cycles++;
            waited = 1;
          end
        end
      end
    join_none
  endtask

  // A rotation sum behind a slow memory, whose NTT and lane micro-ops may meet banks that went
  // to sleep while the job waited, and one whose weights arrive late, so that its lanes may
  // write the outputs into banks that slept meanwhile, both bit-exact
  task automatic test_sleep_compute();
    record_t record;
    job_t jobs[2];
    int handle;
    longint unsigned awake;
    longint unsigned weight;

    watchdog.set_budget(4_000_000, "sleep_compute");
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    set_enable(1);

    handle = new_case(seed_value * 83 + 1);
    setup_rotsum(handle, 3, 2, 2, 3, 2);
    case_set(handle, "rot1", random.range(1, (1 << 11) - 1));
    case_set(handle, "rescale", 1);
    case_set(handle, "tag", 32'h51ee_0001);
    if (!load_case(handle, CaseBase, jobs[0])) return;
    handle = new_case(seed_value * 83 + 3);
    setup_rotsum(handle, 2, 2, 2, 1, 3);
    case_set(handle, "rot0", random.range(1, (1 << 11) - 1));
    case_set(handle, "tag", 32'h51ee_0003);
    if (!load_case(handle, CaseBase + CaseSpacing, jobs[1])) return;

    foreach (jobs[i]) begin
      mem.clear_slow_ranges();
      if (i == 0) begin
        mem.set_latency(1500, 200);
        mem.set_jitter(500, 100);
      end else begin
        // Weights after ModDown, held back far longer than the rest of the call takes
        mem.set_latency(200, 100);
        mem.set_jitter(0, 0);
        weight = snk_model_addr(jobs[i].handle, "weight");
        mem.add_slow_range(weight, snk_model_addr(jobs[i].handle, "ct_out") - weight, 20_000);
      end

      host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.PERF_CLEAR"));
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
      power_monitor.start();
      start_wake_probe();
      doorbell();
      finish_job(jobs[i], 2_000_000, record);
      wake_probe_on = 0;
      power_monitor.stop();
      wait_memory_idle(200_000);
      wait_irq(200);
      service_irq(host.field_value("IRQ.DONE", 1));
      read_perf("PERF_AWAKE_BANKS", awake);
      note("test_sleep_compute", $sformatf(
           "job %0d: %0d cycles, %0d bank-cycles awake of %0d, %0d asleep, %0d cycles an access waited on a bank, %0d of them with every unit gated off, after which the first to start was the NTT %0d times, the lanes %0d, the mover %0d and two units at once %0d",
           i, record.cycles, awake, longint'(record.cycles) * BANKS,
           power_monitor.sleeping_bank_cycles, wake_wait_cycles, wake_idle_cycles, wake_ntt,
           wake_lanes, wake_mover, wake_other));
      if (i == 0 && wake_ntt + wake_lanes == 0)
        fail("test_sleep_compute", "job 0: no NTT or lane access met a sleeping bank, so the case was not reached");
      if (i == 1 && wake_lanes == 0)
        fail("test_sleep_compute", "job 1: no lane access met a sleeping bank, so the case was not reached");
      if (awake >= longint'(record.cycles) * BANKS)
        fail("test_sleep_compute", $sformatf("job %0d: PERF_AWAKE_BANKS shows no bank asleep", i));
      snk_model_free(jobs[i].handle);
    end
    mem.clear_slow_ranges();
  endtask

  // A layer whose later calls read the context's level constants and conversion tables while
  // micro-ops are still pending, bit-exact. The testbench sees a pending micro-op as a transfer
  // of the job still outstanding, an NTT micro-op issued and not retired, or a compute clock
  // enable on, which the power controller holds on while its domain has work. For a table read,
  // outstanding reads do not count, because the other bursts of the same table are among them.
  function automatic bit read_in(input int i, input longint unsigned low, input longint unsigned bytes);
    return read_log[i] + 64 * read_log_beats[i] > low && read_log[i] < low + bytes;
  endfunction

  function automatic bit compute_pending(input int i);
    return read_log_writes[i] != 0 || read_log_ntt[i] != 0 || read_log_gates[i][GATE_NTT] === 1'b1 ||
           read_log_gates[i][GATE_BCONV] === 1'b1 || read_log_gates[i][GATE_LANES] === 1'b1;
  endfunction

  task automatic test_context_refill();
    record_t record;
    job_t job;
    int handle;
    longint unsigned context_base;
    longint unsigned bytes;
    longint unsigned directory;
    longint unsigned entry;
    longint unsigned table_low[$];
    longint unsigned table_bytes[$];
    int primes;
    int top = 2;
    int special = 2;
    int dnum = 2;
    int first = -1;
    int constants = 0;
    int constants_pending = 0;
    int tables = 0;
    int tables_pending = 0;
    bit is_table;

    // Slow write responses and held-back read data keep the stores and loads of each call
    // outstanding for as long as the engine lets them be
    watchdog.set_budget(6_000_000, "context_refill");
    mem.set_latency(60, 1000);
    mem.set_stalls(0, 20, 0, 0, 30);
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    set_enable(1);

    handle = new_case(seed_value * 89 + 1);
    setup_conv(handle, 12, top, special, dnum, 4, 4, 4, 4, 1, 1, 1, 0);
    case_set(handle, "tag", 32'hc0e0_0001);
    if (!load_case(handle, CaseBase, job)) return;

    // Conversion directory and the tables it names
    context_base = snk_model_addr(handle, "ctx");
    primes = top + 1 + special;
    bytes = 64 + 64 * primes + 32 * (top + 1) * primes;
    directory = context_base + ((bytes + 63) / 64) * 64;
    table_low.push_back(directory);
    table_bytes.push_back(16 * (top + 1) * (dnum + 2));
    for (int i = 0; i < (top + 1) * (dnum + 2); i++) begin
      entry = mem_read64(directory + 16 * i) & 64'hff_ffff_ffff;
      if (entry == 0) continue;
      table_low.push_back(entry);
      table_bytes.push_back((longint'(mem_read32(directory + 16 * i + 8)) * 9 + 1) / 2);
    end

    poison_outputs(job);
    post_job(job);
    start_read_log();
    doorbell();
    finish_job(job, 4_000_000, record);
    read_log_on = 0;
    wait_memory_idle(200_000);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));

    foreach (read_log[i]) begin
      is_table = 0;
      foreach (table_low[t]) if (read_in(i, table_low[t], table_bytes[t])) is_table = 1;

      // Prime table and level constants
      if (read_in(i, context_base + 64, bytes - 64)) begin
        constants++;
        if (first < 0) begin
          first = i;
        end else if (read_log_reads[i] != 0 || compute_pending(i)) begin
          constants_pending++;
          note("test_context_refill", $sformatf(
               "constants read at %h in memory cycle %0d: %0d writes and %0d reads outstanding, %0d NTT micro-ops in flight, clock enables %b",
               read_log[i], read_log_cycle[i], read_log_writes[i], read_log_reads[i], read_log_ntt[i],
               read_log_gates[i]));
        end
      end else if (is_table) begin
        tables++;
        if (first >= 0 && compute_pending(i)) begin
          tables_pending++;
          note("test_context_refill", $sformatf(
               "table read at %h in memory cycle %0d: %0d writes outstanding, %0d NTT micro-ops in flight, clock enables %b",
               read_log[i], read_log_cycle[i], read_log_writes[i], read_log_ntt[i], read_log_gates[i]));
        end
      end
    end
    note("test_context_refill", $sformatf(
         "%0d read bursts of the job, %0d in the prime table or level constants (%0d after the first with a micro-op pending), %0d in the conversion directory or tables (%0d with a micro-op pending)",
         read_log.size(), constants, constants_pending, tables, tables_pending));
    if (tables_pending == 0)
      fail("test_context_refill", "no read of the conversion directory or tables met a pending micro-op");
    if (constants_pending == 0)
      fail("test_context_refill", "no later read of the prime table or level constants met a pending micro-op, so the case was not reached");
    snk_model_free(handle);
  endtask
