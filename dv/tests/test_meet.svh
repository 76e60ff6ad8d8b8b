// Meeting cases aimed at port events: aborts, stop causes and interrupt clears swept around them

  typedef enum int {
    PortAr,
    PortR,
    PortReadError,
    PortAw,
    PortB,
    PortIrqRise,
    PortIrqFall
  } port_kind_t;

  typedef struct {
    port_kind_t      kind;
    longint unsigned addr;
    int unsigned     resp;
    longint unsigned cycle;
  } port_event_t;

  // Port log, counted in cycles from the start of the watch
  port_event_t port_events[$];
  bit port_watch = 0;
  longint unsigned port_cycle = 0;
  longint unsigned register_accept = 0;

  // One register write fired by the watcher, a number of cycles after an anchor event
  bit fire_armed = 0;
  bit fire_done = 0;
  int fire_anchor = -1;
  port_kind_t fire_anchor_kind;
  longint unsigned fire_anchor_addr;
  longint unsigned fire_delay = 0;
  string fire_register;
  int unsigned fire_value;
  longint unsigned fire_cycle;
  longint unsigned fire_anchor_cycle;
  longint unsigned fire_accept;
  int unsigned fire_latency = 1;

  function automatic void log_port(input port_kind_t kind, input longint unsigned addr, input int unsigned resp);
    port_event_t entry;
    entry.kind = kind;
    entry.addr = addr;
    entry.resp = resp;
    entry.cycle = port_cycle;
    port_events.push_back(entry);
  endfunction

  task automatic watch_ports();
    longint unsigned reads[$];
    longint unsigned writes[$];
    longint unsigned addr;
    bit first_beat = 1;
    bit irq_before = (irq === 1'b1);
    bit address_taken = 0;
    bit data_taken = 0;
    longint unsigned anchor_cycle;

    port_events.delete();
    port_cycle = 0;
    while (port_watch) begin
      @(posedge clk_free);
      port_cycle++;

      // Memory port
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        log_port(PortAr, m_axi_araddr, 0);
        reads.push_back(m_axi_araddr);
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1) begin
        addr = (reads.size() != 0) ? reads[0] : '1;
        if (first_beat) log_port(m_axi_rresp[1] ? PortReadError : PortR, addr, m_axi_rresp);
        first_beat = (m_axi_rlast === 1'b1);
        if (first_beat && reads.size() != 0) void'(reads.pop_front());
      end
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        log_port(PortAw, m_axi_awaddr, 0);
        writes.push_back(m_axi_awaddr);
      end
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1) begin
        log_port(PortB, (writes.size() != 0) ? writes[0] : '1, m_axi_bresp);
        if (writes.size() != 0) void'(writes.pop_front());
      end
      if (irq === 1'b1 && !irq_before) log_port(PortIrqRise, 0, 0);
      if (irq === 1'b0 && irq_before) log_port(PortIrqFall, 0, 0);
      irq_before = (irq === 1'b1);

      // Register port, one write at a time
      if (s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) address_taken = 1;
      if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1) data_taken = 1;
      if (address_taken && data_taken) begin
        register_accept = port_cycle;
        address_taken = 0;
        data_taken = 0;
      end

      // Armed write
      if (fire_armed && (fire_anchor < 0 || port_events.size() > fire_anchor)) begin
        anchor_cycle = (fire_anchor < 0) ? 0 : port_events[fire_anchor].cycle;
        if (port_cycle >= anchor_cycle + fire_delay) begin
          if (fire_anchor >= 0 && (port_events[fire_anchor].kind != fire_anchor_kind ||
                                   port_events[fire_anchor].addr != fire_anchor_addr))
            fail("tb", $sformatf("port event %0d differs from the reference run, so the aim is off",
                                 fire_anchor));
          fire_armed = 0;
          fire_cycle = port_cycle;
          fire_anchor_cycle = anchor_cycle;
          fork
            begin
              host.write_reg(fire_register, fire_value);
              fire_accept = register_accept;
              fire_done = 1;
            end
          join_none
        end
      end
    end
  endtask

  task automatic watch_start();
    port_watch = 1;
    fire_done = 0;
    fork
      watch_ports();
    join_none
    cycles(2);
  endtask

  task automatic watch_stop();
    port_watch = 0;
    cycles(2);
  endtask

  // Arms a write to be accepted in cycle target of the reference log, anchored on the last
  // reference event that comes before it is fired
  function automatic void aim_write(input port_event_t reference[$], input longint target,
                                    input string name, input int unsigned value);
    longint fire = target - fire_latency;
    fire_anchor = -1;
    foreach (reference[i]) if (longint'(reference[i].cycle) <= fire) fire_anchor = i;
    if (fire_anchor >= 0) begin
      fire_anchor_kind = reference[fire_anchor].kind;
      fire_anchor_addr = reference[fire_anchor].addr;
      fire_delay = fire - reference[fire_anchor].cycle;
    end else begin
      fire_delay = (fire < 2) ? 2 : fire;
    end
    fire_register = name;
    fire_value = value;
    fire_done = 0;
    fire_armed = 1;
  endfunction

  // A run that never reaches the anchor event would otherwise wait here for ever
  task automatic wait_fire(input string where, input longint unsigned limit);
    longint unsigned waited = 0;
    while (!fire_done) begin
      cycles(1);
      waited++;
      if (waited > limit) begin
        fail(where, $sformatf("the aimed write was not fired within %0d cycles (anchor event %0d)", limit,
                              fire_anchor));
        fire_armed = 0;
        return;
      end
    end
  endtask

  // Cycle of the fired write's acceptance on the reference timeline
  function automatic longint aimed_accept(input port_event_t reference[$]);
    longint shift = (fire_anchor < 0) ? 0 : longint'(fire_anchor_cycle) - longint'(reference[fire_anchor].cycle);
    return longint'(fire_accept) - shift;
  endfunction

  // Register write latency of the watcher's fired write, measured once on an idle engine
  task automatic calibrate_fire();
    port_event_t none[$];
    int unsigned enable;
    host.max_delay = 0;
    host.read_reg("IRQ_ENABLE", enable);
    watch_start();
    fire_latency = 0;
    aim_write(none, 6, "IRQ_ENABLE", enable);
    wait_fire("calibrate_fire", 1_000);
    fire_latency = fire_accept - fire_cycle;
    watch_stop();
    note("tb", $sformatf("a fired register write is accepted %0d cycles after it starts", fire_latency));
  endtask

  function automatic int find_event(input port_event_t log[$], input port_kind_t kind,
                                    input longint unsigned low, input longint unsigned bytes, input int from);
    for (int i = from; i < log.size(); i++)
      if (log[i].kind == kind && log[i].addr >= low && log[i].addr < low + bytes) return i;
    return -1;
  endfunction

  function automatic bit headers_untouched(input job_t job);
    for (int out = 0; out < snk_model_outputs(job.handle); out++)
      for (int i = 0; i < 64; i++) if (snk_tb_mem_byte(output_addr(job, out) + i) != 8'hff) return 0;
    return 1;
  endfunction

  // A fresh ring at entry 0 for every run, so each run repeats the reference run's fetches
  task automatic restart_ring(input job_t jobs[$], input int unsigned irq_enable);
    set_enable(0);
    wait_status("STATUS.BUSY", 0, 20_000);
    host.expect_reg("STATUS", host.field_value("STATUS.HALTED", 1), 0);
    ring_setup(4);
    foreach (jobs[i]) begin
      poison_outputs(jobs[i]);
      post_job(jobs[i]);
    end
    host.write_reg("IRQ_ENABLE", irq_enable);
    host.write_reg("IRQ_STATUS", '1);
    set_enable(1);
    cycles(64);
  endtask

  // The clear fetches every entry left between RING_HEAD and RING_TAIL again, and one whose fetch
  // fails would halt the engine once more, so drop them first
  task automatic drop_ring_and_clear();
    int unsigned head;
    host.read_reg("RING_HEAD", head);
    host.write_reg("RING_TAIL", head);
    ring_tail = head;
    clear_error();
  endtask

  task automatic short_rotsum(input int unsigned seed, input int unsigned tag, input longint unsigned base,
                              output job_t job, output bit loaded);
    int handle = new_case(seed);
    setup_rotsum(handle, 2, 1, 1, 1, 1);
    case_set(handle, "rot0", 0);
    case_set(handle, "tag", tag);
    loaded = load_case(handle, base, job);
  endtask

  // Outcomes over a sweep: every code seen must be one of two, the first can only give way to
  // the second as the offset grows, and both must appear or the meeting cycle was missed
  function automatic void check_sweep(input string where, input int codes[$], input int offsets[$],
                                      input int unsigned early, input int unsigned late);
    bit late_seen = 0;
    bit early_seen = 0;
    foreach (codes[i]) begin
      if (codes[i] != early && codes[i] != late)
        fail(where, $sformatf("offset %0d: code %0d, expected %0d or %0d", offsets[i], codes[i], early, late));
      if (codes[i] == late) late_seen = 1;
      if (codes[i] == early) begin
        early_seen = 1;
        if (late_seen) fail(where, $sformatf("offset %0d: code %0d after %0d at an earlier offset",
                                             offsets[i], early, late));
      end
    end
    if (!early_seen || !late_seen)
      fail(where, $sformatf("the sweep gave only code %0d, so the meeting cycle was not reached",
                            early_seen ? early : late));
  endfunction

  // Abort around the completion of a running job with one queued behind it
  task automatic test_abort_complete();
    job_t jobs[$];
    job_t job;
    record_t record;
    port_event_t reference[$];
    int codes[$];
    int offsets[$];
    int header;
    int last_store;
    longint first;
    longint last;
    longint aimed;
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    int unsigned abort_value = constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT");
    bit loaded;

    watchdog.set_budget(3_000_000, "abort_complete");
    mem.set_latency(30, 20);
    calibrate_fire();
    for (int i = 0; i < 2; i++) begin
      short_rotsum(seed_value * 67 + i, 32'hc0e0_0000 + i, CaseBase + i * CaseSpacing, job, loaded);
      if (!loaded) return;
      jobs.push_back(job);
    end

    // Reference run: both jobs complete
    restart_ring(jobs, both);
    watch_start();
    doorbell();
    finish_job(jobs[0], 400_000, record);
    finish_job(jobs[1], 400_000, record);
    wait_memory_idle(20_000);
    watch_stop();
    reference = port_events;
    service_irq(host.field_value("IRQ.DONE", 1));
    header = find_event(reference, PortAw, output_addr(jobs[0], 0), 64, 0);
    if (header < 0) begin
      fail("test_abort_complete", "no header write of job 0 in the reference run");
      return;
    end
    last_store = -1;
    for (int i = 0; i < header; i++)
      if (reference[i].kind == PortB) last_store = i;
    if (last_store < 0) begin
      fail("test_abort_complete", "no data write response of job 0 before its header");
      return;
    end
    first = longint'(reference[last_store].cycle) - 4;
    last = longint'(reference[header].cycle) + 8;
    note("test_abort_complete", $sformatf("last data response at %0d, header offered at %0d, aborts from %0d to %0d",
                                          reference[last_store].cycle, reference[header].cycle, first, last));

    // Abort accepted in every cycle of the window
    for (longint target = first; target <= last; target++) begin
      restart_ring(jobs, both);
      watch_start();
      aim_write(reference, target, "CTRL", abort_value);
      doorbell();
      wait_record(record, 400_000);
      if (!fire_done) fail("test_abort_complete", "job 0 has its record before the abort was written");
      expect_quiet("test_abort_complete");
      aimed = aimed_accept(reference) - longint'(reference[header].cycle);
      note("test_abort_complete", $sformatf("abort accepted %0d cycles from the header write: %s", aimed,
                                            record_text(record)));
      codes.push_back(record.status);
      offsets.push_back(int'(aimed));
      if (record.tag != jobs[0].tag) fail("test_abort_complete", $sformatf("record tag %h", record.tag));
      if (record.status == constant("ERR_NONE")) begin
        if (record.level != snk_model_expect_level(jobs[0].handle) ||
            record.scale != longint'(snk_model_expect_scale(jobs[0].handle)))
          fail("test_abort_complete", "record level or scale differs from the model");
        void'(check_outputs(jobs[0]));
      end else begin
        if (record.level != 0 || record.scale != 0 || record.cycles == 0)
          fail("test_abort_complete", "aborted job's record carries results or no cycles");
        if (!headers_untouched(jobs[0])) fail("test_abort_complete", "aborted job wrote its header");
      end

      // The queue is cancelled and ABORT posted either way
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
    check_sweep("test_abort_complete", codes, offsets, constant("ERR_ABORT"), constant("ERR_NONE"));
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

  // Two stop causes swept over each other: a job's read error and an abort, a ring fetch error
  // and an abort, and a failed record write and a ring fetch error
  task automatic test_stop_pairs();
    job_t jobs[$];
    job_t job;
    record_t record;
    port_event_t reference[$];
    int codes[$];
    int offsets[$];
    int error_index;
    int index;
    int job_reads;
    int record_response;
    int fetch_data;
    int fetch_error;
    int unsigned status;
    int unsigned slow;
    longint aimed;
    longint unsigned weight;
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    int unsigned abort_value = constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT");
    bit decode_error = random.chance(50);
    bit loaded;

    watchdog.set_budget(4_000_000, "stop_pairs");
    mem.set_latency(30, 20);
    calibrate_fire();
    for (int i = 0; i < 3; i++) begin
      short_rotsum(seed_value * 71 + i, 32'h57a0_0000 + i, CaseBase + i * CaseSpacing, job, loaded);
      if (!loaded) return;
      jobs.push_back(job);
    end
    weight = snk_model_addr(jobs[0].handle, "weight");

    // Job 0's first weight data beat fails; the abort sweeps over the error beat. An abort
    // accepted in the error beat's cycle or later meets a job that has failed.
    mem.add_error_range(weight + 64, 64, decode_error, 1, 0);
    restart_ring(jobs[0:1], both);
    watch_start();
    doorbell();
    expect_record(jobs[0].tag, constant("ERR_AXI_RD"), 400_000, record);
    expect_record(jobs[1].tag, constant("ERR_CANCELLED"), 20_000, record);
    wait_status("STATUS.HALTED", 1, 20_000);
    wait_memory_idle(20_000);
    watch_stop();
    reference = port_events;
    service_irq(both);
    clear_error();
    error_index = find_event(reference, PortReadError, weight, 64 * 16, 0);
    if (error_index < 0) begin
      fail("test_stop_pairs", "the weight's error beat is not in the reference run");
      return;
    end
    for (longint offset = -8; offset <= 8; offset++) begin
      restart_ring(jobs[0:1], both);
      watch_start();
      aim_write(reference, longint'(reference[error_index].cycle) + offset, "CTRL", abort_value);
      doorbell();
      wait_record(record, 400_000);
      expect_quiet("test_stop_pairs");
      index = find_event(port_events, PortReadError, weight, 64 * 16, 0);
      aimed = aimed_accept(reference) - longint'(reference[error_index].cycle);
      if (index >= 0 && fire_done)
        aimed = longint'(fire_accept) - longint'(port_events[index].cycle);
      note("test_stop_pairs", $sformatf("read error and abort %0d cycles apart: %s", aimed, record_text(record)));
      codes.push_back(record.status);
      offsets.push_back(int'(aimed));
      if (aimed >= 0 && index >= 0 && record.status != constant("ERR_AXI_RD"))
        fail("test_stop_pairs", $sformatf("abort %0d cycles after the error beat: code %0d, expected AXI_RD",
                                          aimed, record.status));
      expect_record(jobs[1].tag, constant("ERR_CANCELLED"), 20_000, record);
      wait_status("STATUS.HALTED", 1, 20_000);
      expect_halted(codes[$]);
      wait_memory_idle(20_000);
      watch_stop();
      service_irq(both);
      clear_error();
    end
    check_sweep("test_stop_pairs read error", codes, offsets, constant("ERR_ABORT"), constant("ERR_AXI_RD"));
    mem.clear_error_ranges();

    // The ring fetch of an idle engine fails; the abort sweeps over the error beat. No job is
    // fetched, so no record is written and RING_HEAD stays at 0 either way.
    codes.delete();
    offsets.delete();
    mem.add_error_range(RingBase, 64, decode_error, 1, 0);
    restart_ring(jobs[0:0], both);
    note("test_stop_pairs", "reference run of the failed ring fetch");
    watch_start();
    doorbell();
    wait_status("STATUS.HALTED", 1, 20_000);
    wait_memory_idle(20_000);
    watch_stop();
    reference = port_events;
    expect_halted(constant("ERR_AXI_RD"));
    service_irq(host.field_value("IRQ.ERROR", 1));
    drop_ring_and_clear();
    error_index = find_event(reference, PortReadError, RingBase, 64, 0);
    if (error_index < 0) begin
      fail("test_stop_pairs", "the ring fetch's error beat is not in the reference run");
      return;
    end
    for (longint offset = -8; offset <= 8; offset++) begin
      restart_ring(jobs[0:0], both);
      watch_start();
      aim_write(reference, longint'(reference[error_index].cycle) + offset, "CTRL", abort_value);
      doorbell();
      wait_fire("test_stop_pairs", 20_000);
      wait_status("STATUS.HALTED", 1, 20_000);
      wait_memory_idle(20_000);
      watch_stop();
      read_status(status);
      index = find_event(port_events, PortReadError, RingBase, 64, 0);
      aimed = (index >= 0 && fire_done) ? longint'(fire_accept) - longint'(port_events[index].cycle) :
          aimed_accept(reference) - longint'(reference[error_index].cycle);
      note("test_stop_pairs", $sformatf("fetch error and abort %0d cycles apart: STATUS %h", aimed, status));
      codes.push_back(host.field("STATUS.ERROR", status));
      offsets.push_back(int'(aimed));
      host.expect_reg("RING_HEAD", 32'hffff_ffff, 0);
      host.expect_reg("CPL_INDEX", 32'hffff_ffff, 0);
      if (snk_tb_mem_byte(RecordBase + constant("REC_VALID")) != 0)
        fail("test_stop_pairs", "a record was written although no job was fetched");
      service_irq(host.field_value("IRQ.ERROR", 1));
      drop_ring_and_clear();
    end
    check_sweep("test_stop_pairs fetch error", codes, offsets, constant("ERR_ABORT"), constant("ERR_AXI_RD"));
    mem.clear_error_ranges();

    // Job 0's record write fails while the fetch of entries 1 and 2 fails. A failed record
    // write is posted in place of any other code, so AXI_WR stands at every offset. The fetch
    // is rung once job 0 has made its last read and is held back by a slow range so that its
    // data meets the record's response.
    codes.delete();
    offsets.delete();
    restart_ring(jobs[0:0], both);
    watch_start();
    doorbell();
    finish_job(jobs[0], 400_000, record);
    wait_memory_idle(20_000);
    watch_stop();
    service_irq(host.field_value("IRQ.DONE", 1));
    job_reads = 0;
    foreach (port_events[i]) if (port_events[i].kind == PortAr) job_reads++;
    job_reads--;
    note("test_stop_pairs", $sformatf("job 0 makes %0d reads after its ring fetch", job_reads));

    // The offset moves in steps of up to three cycles with the slow range alone, so the
    // doorbell's delay also takes one of three values in each round
    for (int round = 0; round <= 25; round++) begin
      if (round == 0) slow = 2000;
      else slow = 2000 + (int'(reference[record_response].cycle) - int'(reference[fetch_data].cycle)) +
          (round / 3 - 4);
      mem.clear_slow_ranges();
      mem.clear_error_ranges();
      mem.add_slow_range(RingBase + 64, 128, slow);
      if (round != 0) mem.add_error_range(RingBase + 64, 128, decode_error, 1, 0);
      if (round != 0) mem.add_error_range(RecordBase, 64, !decode_error, 0, 1);
      restart_ring(jobs[0:0], both);
      watch_start();
      doorbell();
      for (int i = 1; i < 3; i++) post_job(jobs[i]);
      index = 0;
      while (index <= job_reads) begin
        cycles(1);
        index = 0;
        foreach (port_events[i]) if (port_events[i].kind == PortAr) index++;
      end
      cycles(round == 0 ? 2 : 2 + round % 3);
      doorbell();
      if (round == 0) begin
        // Reference: the fetch succeeds and both jobs run
        finish_job(jobs[0], 400_000, record);
        finish_job(jobs[1], 400_000, record);
        finish_job(jobs[2], 400_000, record);
        wait_memory_idle(20_000);
        watch_stop();
        reference = port_events;
        service_irq(host.field_value("IRQ.DONE", 1));
        record_response = find_event(reference, PortB, RecordBase, 64, 0);
        fetch_data = find_event(reference, PortR, RingBase + 64, 128, 0);
        if (record_response < 0 || fetch_data < 0) begin
          fail("test_stop_pairs", "the record response or the second fetch is not in the reference run");
          return;
        end
        note("test_stop_pairs", $sformatf("record response at %0d, second fetch data at %0d",
                                          reference[record_response].cycle, reference[fetch_data].cycle));
        continue;
      end
      wait_status("STATUS.HALTED", 1, 400_000);
      wait_memory_idle(20_000);
      watch_stop();
      read_status(status);
      index = find_event(port_events, PortB, RecordBase, 64, 0);
      fetch_error = find_event(port_events, PortReadError, RingBase + 64, 128, 0);
      if (index < 0 || fetch_error < 0) begin
        fail("test_stop_pairs", "the record response or the failed fetch did not happen");
        continue;
      end
      aimed = longint'(port_events[fetch_error].cycle) - longint'(port_events[index].cycle);
      note("test_stop_pairs", $sformatf("fetch error %0d cycles from the failed record response: STATUS %h",
                                        aimed, status));
      offsets.push_back(int'(aimed));
      if (host.field("STATUS.ERROR", status) != constant("ERR_AXI_WR"))
        fail("test_stop_pairs", $sformatf("offset %0d: STATUS %h, expected AXI_WR posted", aimed, status));
      host.expect_reg("RING_HEAD", 32'hffff_ffff, 1);
      host.expect_reg("CPL_INDEX", 32'hffff_ffff, 1);
      for (int slot = 0; slot < 3; slot++)
        if (snk_tb_mem_byte(RecordBase + 64 * slot + constant("REC_VALID")) != 0)
          fail("test_stop_pairs", $sformatf("offset %0d: record slot %0d written", aimed, slot));
      host.read_reg("IRQ_STATUS", status);
      if ((status & host.field_value("IRQ.ERROR", 1)) == 0)
        fail("test_stop_pairs", $sformatf("IRQ_STATUS %h without ERROR", status));
      host.write_reg("IRQ_STATUS", '1);
      drop_ring_and_clear();
    end
    begin
      bit earlier = 0;
      bit same = 0;
      bit after = 0;
      foreach (offsets[i]) begin
        if (offsets[i] < 0) earlier = 1;
        if (offsets[i] == 0) same = 1;
        if (offsets[i] > 0) after = 1;
      end
      if (!(earlier && same && after))
        fail("test_stop_pairs", "the fetch error did not fall before, on and after the record response");
    end
    mem.clear_slow_ranges();
    mem.clear_error_ranges();
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

  // IRQ_STATUS write-1-to-clear swept over a new DONE event and a new ERROR event. irq follows
  // the status register a fixed number of cycles later, so the edges of irq time both the event
  // and the clear: the event wins when they meet, and the clear wins only when it comes later.
  task automatic test_irq_meet();
    port_event_t none[$];
    port_event_t reference[$];
    string names[2] = '{"IRQ.DONE", "IRQ.ERROR"};
    int unsigned bit_value;
    int unsigned status;
    int rise;
    int fall;
    int seen[int];
    longint clear_delay;
    longint offset;
    snk_desc refused;

    watchdog.set_budget(2_000_000, "irq_meet");
    calibrate_fire();
    foreach (names[which]) begin
      refused = reject_desc(constant("ERR_DESC"), 32'h1e70_0000 + which, 1);
      bit_value = host.field_value(names[which], 1);
      seen.delete();

      // Latency from an accepted clear to irq falling, with nothing else pending
      set_enable(0);
      ring_setup(4);
      void'(post(refused));
      host.write_reg("IRQ_ENABLE", bit_value);
      set_enable(1);
      doorbell();
      wait_status("STATUS.HALTED", 1, 20_000);
      wait_memory_idle(20_000);
      if (irq !== 1'b1) fail("test_irq_meet", $sformatf("%s pending and enabled but irq low", names[which]));
      watch_start();
      aim_write(none, 4, "IRQ_STATUS", bit_value);
      wait_fire("test_irq_meet", 1_000);
      cycles(8);
      watch_stop();
      fall = find_event(port_events, PortIrqFall, 0, 1, 0);
      if (fall < 0) begin
        fail("test_irq_meet", "irq did not fall after the clear");
        return;
      end
      clear_delay = longint'(port_events[fall].cycle) - longint'(fire_accept);
      note("test_irq_meet", $sformatf("%s: irq falls %0d cycles after a clear is accepted", names[which], clear_delay));
      host.write_reg("IRQ_STATUS", '1);
      clear_error();

      // Reference: the event alone
      set_enable(0);
      ring_setup(4);
      void'(post(refused));
      set_enable(1);
      cycles(16);
      watch_start();
      doorbell();
      wait_status("STATUS.HALTED", 1, 20_000);
      wait_memory_idle(20_000);
      watch_stop();
      reference = port_events;
      rise = find_event(reference, PortIrqRise, 0, 1, 0);
      if (rise < 0) begin
        fail("test_irq_meet", $sformatf("no irq edge for %s in the reference run", names[which]));
        return;
      end
      host.write_reg("IRQ_STATUS", '1);
      clear_error();

      // The clear lands from 4 cycles before the event to 8 after it, as irq shows them
      for (longint target = -4; target <= 8; target++) begin
        set_enable(0);
        ring_setup(4);
        void'(post(refused));
        set_enable(1);
        cycles(16);
        watch_start();
        aim_write(reference, longint'(reference[rise].cycle) - clear_delay + target, "IRQ_STATUS", bit_value);
        doorbell();

        // No register read until the clear is in, or it would wait for the port
        wait_fire("test_irq_meet", 20_000);
        wait_status("STATUS.HALTED", 1, 20_000);
        wait_memory_idle(20_000);
        cycles(8);
        watch_stop();
        rise = find_event(port_events, PortIrqRise, 0, 1, 0);
        if (rise < 0) begin
          fail("test_irq_meet", $sformatf("%s: irq never rose", names[which]));
          continue;
        end
        offset = longint'(fire_accept) + clear_delay - longint'(port_events[rise].cycle);
        seen[int'(offset)] = 1;
        host.read_reg("IRQ_STATUS", status);
        note("test_irq_meet", $sformatf("%s: clear %0d cycles from the event, IRQ_STATUS %h, irq %b", names[which],
                                        offset, status, irq));
        if (offset <= 0) begin
          if ((status & bit_value) == 0 || irq !== 1'b1)
            fail("test_irq_meet", $sformatf("%s: clear %0d cycles from the event won (IRQ_STATUS %h, irq %b)",
                                            names[which], offset, status, irq));
        end else begin
          fall = find_event(port_events, PortIrqFall, 0, 1, rise);
          if ((status & bit_value) != 0 || irq !== 1'b0)
            fail("test_irq_meet", $sformatf("%s: clear %0d cycles after the event lost (IRQ_STATUS %h, irq %b)",
                                            names[which], offset, status, irq));
          else if (fall < 0 || port_events[fall].cycle != fire_accept + clear_delay)
            fail("test_irq_meet", $sformatf("%s: irq did not fall %0d cycles after the clear", names[which],
                                            clear_delay));
        end
        host.write_reg("IRQ_STATUS", '1);
        clear_error();
      end
      for (int o = -2; o <= 4; o++)
        if (!seen.exists(o))
          fail("test_irq_meet", $sformatf("%s: no clear landed %0d cycles from the event", names[which], o));
    end
    set_enable(0);
  endtask
