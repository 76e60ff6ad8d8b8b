// Aborts aimed at the reads and stores between the calls of a layer, and a failed layer header write

  typedef enum int {
    CallKeydir,
    CallKeyHeader,
    CallWeightHeader,
    CallMaskHeader,
    CallTable,
    CallStore,
    CallOther
  } call_event_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
  } span_t;

  // Conversion tables named by the context's conversion directory
  function automatic void table_spans(input longint unsigned context_addr, output span_t spans[$]);
    int unsigned top = snk_tb_mem_byte(context_addr + 1);
    int unsigned special = snk_tb_mem_byte(context_addr + 2);
    int unsigned dnum = snk_tb_mem_byte(context_addr + 3);
    int unsigned primes = top + 1 + special;
    longint unsigned levels = context_addr + 64 + 64 * primes;
    longint unsigned directory = levels + (((top + 1) * primes * 32 + 63) / 64) * 64;
    longint unsigned entry;
    span_t span;
    spans.delete();
    for (int level = 0; level <= int'(top); level++) begin
      for (int conversion = 0; conversion < int'(dnum) + 2; conversion++) begin
        entry = directory + (level * (dnum + 2) + conversion) * 16;
        span.low = mem_read64(entry) & 64'hff_ffff_ffff;
        if (span.low == 0) continue;
        span.high = span.low + ((mem_read32(entry + 8) * 9 / 2 + 63) / 64) * 64;
        spans.push_back(span);
      end
    end
  endfunction

  function automatic call_event_t classify(input job_t job, input port_event_t entry, input int unsigned entries,
                                           input span_t tables[$]);
    longint unsigned keydir = snk_model_addr(job.handle, "keydir");
    longint unsigned ct_out = snk_model_addr(job.handle, "ct_out");
    longint unsigned workspace = snk_model_addr(job.handle, "ws");
    snk_desc desc = new();
    desc.load(job.desc);
    if (entry.kind == PortAw) begin
      if ((entry.addr >= ct_out && entry.addr < ct_out + snk_model_output_size(job.handle)) ||
          (entry.addr >= workspace && entry.addr < workspace + desc.get("DESC_WS_SIZE", 4)))
        return CallStore;
      return CallOther;
    end
    if (entry.kind != PortAr) return CallOther;
    if (entry.addr >= keydir && entry.addr < keydir + 16 * entries) return CallKeydir;
    for (int i = 0; i < int'(entries); i++) begin
      longint unsigned key = mem_read64(keydir + 16 * i + 8) & 64'hff_ffff_ffff;
      if (key != 0 && entry.addr == key) return CallKeyHeader;
    end
    if (entry.addr == snk_model_addr(job.handle, "weight")) return CallWeightHeader;
    if (entry.addr == snk_model_addr(job.handle, "mask")) return CallMaskHeader;
    foreach (tables[i]) if (entry.addr >= tables[i].low && entry.addr < tables[i].high) return CallTable;
    return CallOther;
  endfunction

  // A 1x1 layer, 16x32x2 to 16x32x2 with two copies of the input, runs four calls: the kernel,
  // one channel sum, the placement (two rotations) and one replication. Its directory has
  // 1 + 2 + 2 + 2 entries. A 3x3 kernel took 292,000 cycles on its own, most of the row's budget.
  localparam int unsigned CallLayerEntries = 7;
  localparam int unsigned CallLayerCalls = 4;

  task automatic test_abort_calls();
    job_t jobs[$];
    job_t job;
    record_t record;
    port_event_t reference[$];
    span_t tables[$];
    call_event_t kind;
    int targets[$];
    int gap_of[$];
    int last_store;
    int calls;
    int handle;
    int header_response;
    int header_offer;
    int record_offer;
    string names[call_event_t];
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    int unsigned abort_value = constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT");
    longint unsigned ct_out;
    bit stored;
    bit loaded;

    names[CallKeydir] = "directory read";
    names[CallKeyHeader] = "key header read";
    names[CallWeightHeader] = "weight header read";
    names[CallMaskHeader] = "mask header read";
    names[CallTable] = "conversion table read";
    names[CallStore] = "store";
    names[CallOther] = "other event";
    watchdog.set_budget(4_000_000, "abort_calls");
    mem.set_latency(30, 20);
    calibrate_fire();
    handle = new_case(seed_value * 73);
    setup_conv(handle, 12, 2, 1, 1, 16, 32, 2, 2, 1, 1, 1, 0);
    case_set(handle, "tag", 32'hca11_0000);
    if (!load_case(handle, CaseBase, job)) return;
    jobs.push_back(job);
    short_rotsum(seed_value * 73 + 1, 32'hca11_0001, CaseBase + CaseSpacing, job, loaded);
    if (!loaded) return;
    jobs.push_back(job);
    ct_out = output_addr(jobs[0], 0);

    // Reference run, bit-exact
    restart_ring(jobs, both);
    watch_start();
    doorbell();
    finish_job(jobs[0], 2_000_000, record);
    if (record.status != constant("ERR_NONE")) return;
    finish_job(jobs[1], 400_000, record);
    wait_memory_idle(20_000);
    watch_stop();
    reference = port_events;
    service_irq(host.field_value("IRQ.DONE", 1));

    // Each later call starts with a directory read after the previous call's stores. Its gap runs
    // from the last of those stores to that read, and each gap gets an abort at both ends.
    table_spans(jobs[0].context_addr, tables);
    last_store = -1;
    stored = 0;
    calls = 1;
    foreach (reference[i]) begin
      kind = classify(jobs[0], reference[i], CallLayerEntries, tables);
      if (kind == CallStore) begin
        last_store = i;
        stored = 1;
      end else if (kind == CallKeydir && stored) begin
        note("test_abort_calls", $sformatf("call %0d: last store at %0d, directory read at %0d", calls,
                                           reference[last_store].cycle, reference[i].cycle));
        targets.push_back(last_store);
        targets.push_back(i);
        gap_of.push_back(calls);
        gap_of.push_back(calls);
        calls++;
        stored = 0;
      end
    end
    note("test_abort_calls", $sformatf("%0d calls told apart by their directory reads, %0d expected", calls,
                                       CallLayerCalls));
    if (calls == 1)
      fail("test_abort_calls", "no directory read after a store, so the calls were not told apart");

    // Abort fired in the cycle of each event. The layer has not completed, so it ends with
    // ABORT, writes no header and has nothing in flight at its record.
    foreach (targets[t]) begin
      restart_ring(jobs, both);
      watch_start();
      aim_write(reference, longint'(reference[targets[t]].cycle) + fire_latency, "CTRL", abort_value);
      doorbell();
      expect_record(jobs[0].tag, constant("ERR_ABORT"), 2_000_000, record);
      expect_quiet("test_abort_calls");
      if (!fire_done) fail("test_abort_calls", "the layer has its record before the abort was written");
      note("test_abort_calls", $sformatf("abort before call %0d at the %s to %h, %0d cycles from event %0d of %0d: %s",
                                         gap_of[t],
                                         names[classify(jobs[0], reference[targets[t]], CallLayerEntries, tables)],
                                         reference[targets[t]].addr, aimed_accept(reference) -
                                         longint'(reference[targets[t]].cycle), targets[t], reference.size(),
                                         record_text(record)));
      if (record.cycles == 0) fail("test_abort_calls", "aborted layer's record counts no cycles");
      if (!headers_untouched(jobs[0])) fail("test_abort_calls", "aborted layer wrote its header");
      expect_record(jobs[1].tag, constant("ERR_CANCELLED"), 20_000, record);
      wait_status("STATUS.HALTED", 1, 20_000);
      expect_halted(constant("ERR_ABORT"));
      host.expect_reg("RING_HEAD", 32'hffff_ffff, 2);
      host.expect_reg("CPL_INDEX", 32'hffff_ffff, 2);
      wait_memory_idle(20_000);
      watch_stop();
      service_irq(both);
      clear_error();
    end

    // The layer's header write fails: AXI_WR in its record and posted, the queued job cancelled,
    // and the record offered only once the header has its response
    mem.add_error_range(ct_out, 64, random.chance(50), 0, 1);
    restart_ring(jobs, both);
    watch_start();
    doorbell();
    expect_record(jobs[0].tag, constant("ERR_AXI_WR"), 2_000_000, record);
    expect_quiet("test_abort_calls");
    if (record.cycles == 0) fail("test_abort_calls", "layer with a failed header write counts no cycles");
    expect_record(jobs[1].tag, constant("ERR_CANCELLED"), 20_000, record);
    wait_status("STATUS.HALTED", 1, 20_000);
    expect_halted(constant("ERR_AXI_WR"));
    host.expect_reg("RING_HEAD", 32'hffff_ffff, 2);
    host.expect_reg("CPL_INDEX", 32'hffff_ffff, 2);
    wait_memory_idle(20_000);
    watch_stop();
    header_offer = find_event(port_events, PortAw, ct_out, 64, 0);
    header_response = find_event(port_events, PortB, ct_out, 64, 0);
    record_offer = find_event(port_events, PortAw, RecordBase, 64, 0);
    if (header_offer < 0 || header_response < 0 || record_offer < 0)
      fail("test_abort_calls", "the header write, its response or the record write is missing");
    else begin
      if (port_events[header_response].resp < 2)
        fail("test_abort_calls", "the header write was answered OKAY");
      if (record_offer < header_response)
        fail("test_abort_calls", "the record was offered before the header write had its response");
      if (find_event(port_events, PortAw, ct_out, 64, header_offer + 1) >= 0)
        fail("test_abort_calls", "the header was offered twice");
    end
    service_irq(both);
    mem.clear_error_ranges();
    clear_error();
    set_enable(0);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask
