// Aborts and bus errors swept over the run of each job kind, each followed by a checked job

  typedef enum int {
    StopAbort,
    StopRead,
    StopWrite
  } stop_cause_t;

  // One cycle of a watched run: the clock enables of the gated domains, and whether a read,
  // a write or an NTT micro-op is in flight
  typedef struct packed {
    logic                ntt_op;
    logic                write_owed;
    logic                read_owed;
    logic [NumGates-1:0] gates;
  } unit_sample_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned issued;
    longint unsigned answered;
  } burst_entry_t;

  // A job kind of the sweep. Its estimate, in cycles of the first job, bounds its first run;
  // later runs are bounded by its measured cycles.
  typedef struct {
    string           name;
    job_t            job;
    real             estimate;
    longint unsigned cycles;
    bit              measured;
    longint unsigned first_read;
  } sweep_kind_t;

  // A stop: the cause, the kind stopped, the kind run after it, the domain that must be busy
  // when it lands, the object whose burst fails, and the share of the job's span it is aimed
  // at. An abort can be aimed instead at a share of the time from the issue of a numbered NTT
  // micro-op of the job to its retirement.
  typedef struct {
    stop_cause_t     cause;
    int              kind;
    int              follower;
    int              gate;
    string           object;
    int              transform;
    real             share;
    longint unsigned target;
    longint unsigned fault_low;
    longint unsigned fault_bytes;
    bit              aimed;
  } stop_point_t;

  localparam int unsigned SweepRotsum = 0;
  localparam int unsigned SweepMul = 1;
  localparam int unsigned SweepConv = 2;
  localparam int unsigned SweepSmallRotsum = 3;
  localparam int unsigned SweepSmallMul = 4;
  localparam int unsigned SweepStreamed = 5;

  // Close aborts within one NTT micro-op, as shares of its issue-to-retire time (1,175 to
  // 1,194 of 1,284 cycles on the full build)
  localparam real DenseLow = 0.915;
  localparam real DenseHigh = 0.93;
  localparam int unsigned DenseStops = (RandomSpadSlots < 128) ? 6 : 12;

  // An aimed stop that finds its domain idle waits for it this long, then fires anyway
  localparam longint unsigned AimWindow = 20_000;

  // Logs of the watched run, cycle 1 being the first edge after the watch starts
  unit_sample_t unit_samples[$];
  burst_entry_t sweep_reads[$];
  burst_entry_t sweep_writes[$];
  longint unsigned ntt_issues[$];
  longint unsigned ntt_retires[$];
  bit unit_watch = 0;
  longint unsigned read_error_cycle = 0;
  longint unsigned write_error_cycle = 0;

  // The stop fired by the unit watcher
  bit stop_armed = 0;
  stop_cause_t stop_cause;
  int stop_gate = -1;
  longint unsigned stop_offset = 0;
  int stop_transform = 0;
  longint unsigned stop_anchor = 0;
  longint unsigned run_first_read = 0;
  longint unsigned stop_fired = 0;
  longint unsigned stop_accept = 0;
  longint unsigned job_low = 0;
  longint unsigned stop_window_low = 0;
  longint unsigned stop_window_bytes = 0;
  bit stop_decode_error = 0;
  int unsigned stop_beat = 0;

  sweep_kind_t sweep_kinds[$];
  stop_point_t stop_points[$];

  // Stops that found each domain's clock enable on
  int unsigned landed[NumGates];
  int unsigned landed_reads = 0;
  int unsigned landed_writes = 0;
  int unsigned landed_ntt = 0;
  int unsigned sweep_failures = 0;

  function automatic string gate_name(input int gate);
    case (gate)
      GATE_NTT: return "NTT";
      GATE_BCONV: return "converter";
      GATE_LANES: return "lanes";
      GATE_DMA: return "mover";
      default: return "any domain";
    endcase
  endfunction

  function automatic string cause_name(input stop_cause_t cause);
    case (cause)
      StopAbort: return "abort";
      StopRead: return "read error";
      default: return "write error";
    endcase
  endfunction

  function automatic string sample_text(input unit_sample_t sample);
    string text = "";
    for (int gate = 0; gate < NumGates; gate++)
      if (sample.gates[gate]) text = {text, (text == "") ? "" : " ", gate_name(gate)};
    if (text == "") text = "no domain";
    text = {text, " on"};
    if (sample.read_owed) text = {text, ", reads owed"};
    if (sample.write_owed) text = {text, ", writes owed"};
    if (sample.ntt_op) text = {text, ", NTT micro-op in flight"};
    return text;
  endfunction

  // A stop aimed at the mover needs a burst in flight as well
  function automatic bit gate_busy(input unit_sample_t sample, input int gate, input stop_cause_t cause);
    if (gate < 0) return 1;
    if (!sample.gates[gate]) return 0;
    if (gate == GATE_DMA) return (cause == StopWrite) ? sample.write_owed : sample.read_owed;
    return 1;
  endfunction

  // Fires the armed stop: the abort is written, or the next read or write burst of the job
  // gets its error
  task automatic fire_stop(input longint unsigned cycle);
    stop_armed = 0;
    stop_fired = cycle;
    case (stop_cause)
      StopAbort: begin
        fork
          host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT"));
        join_none
      end
      StopRead: mem.arm_read_fault(stop_window_low, stop_window_bytes, stop_beat, stop_decode_error);
      default: mem.arm_write_fault(stop_window_low, stop_window_bytes, stop_decode_error);
    endcase
  endtask

  task automatic watch_units();
    int read_next = 0;
    int write_next = 0;
    bit first_beat = 1;
    bit address_taken = 0;
    bit data_taken = 0;
    unit_sample_t sample;
    burst_entry_t entry;
    longint unsigned cycle;

    unit_samples.delete();
    sweep_reads.delete();
    sweep_writes.delete();
    read_error_cycle = 0;
    write_error_cycle = 0;
    stop_accept = 0;
    run_first_read = 0;
    stop_anchor = 0;
    ntt_issues.delete();
    ntt_retires.delete();
    while (unit_watch) begin
      @(posedge clk_free);
      sample.gates = power_monitor.clk_en;
      sample.read_owed = mem.reads_outstanding != 0;
      sample.write_owed = mem.writes_outstanding != 0;
      sample.ntt_op = ntt_monitor.in_flight() != 0;
      unit_samples.push_back(sample);
      cycle = unit_samples.size();

      // Bursts, with the cycle of the first beat or of the response
      entry.answered = 0;
      entry.issued = cycle;
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        if (run_first_read == 0 && m_axi_araddr >= job_low && m_axi_araddr < job_low + CaseSpacing)
          run_first_read = cycle;
        entry.addr = m_axi_araddr;
        entry.beats = m_axi_arlen + 1;
        sweep_reads.push_back(entry);
      end
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        entry.addr = m_axi_awaddr;
        entry.beats = m_axi_awlen + 1;
        sweep_writes.push_back(entry);
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1) begin
        if (first_beat && read_next < sweep_reads.size()) sweep_reads[read_next].answered = cycle;
        if (m_axi_rresp[1] === 1'b1 && read_error_cycle == 0) read_error_cycle = cycle;
        first_beat = (m_axi_rlast === 1'b1);
        if (first_beat) read_next++;
      end
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1) begin
        if (write_next < sweep_writes.size()) sweep_writes[write_next].answered = cycle;
        if (m_axi_bresp[1] === 1'b1 && write_error_cycle == 0) write_error_cycle = cycle;
        write_next++;
      end

      // NTT micro-ops, which retire in issue order
      if (ntt_monitor.valid === 1'b1 && ntt_monitor.ready === 1'b1) ntt_issues.push_back(cycle);
      if (ntt_monitor.retire_valid === 1'b1) ntt_retires.push_back(cycle);

      // Register write accepted once both its address and its data are taken
      if (s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) address_taken = 1;
      if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1) data_taken = 1;
      if (address_taken && data_taken) begin
        if (stop_fired != 0 && stop_accept == 0 && stop_cause == StopAbort) stop_accept = cycle;
        address_taken = 0;
        data_taken = 0;
      end

      if (stop_anchor == 0) begin
        if (stop_transform == 0) stop_anchor = run_first_read;
        else if (ntt_issues.size() >= stop_transform) stop_anchor = ntt_issues[stop_transform-1];
      end
      if (stop_armed && stop_anchor != 0 && cycle >= stop_anchor + stop_offset &&
          (gate_busy(sample, stop_gate, stop_cause) || cycle >= stop_anchor + stop_offset + AimWindow))
        fire_stop(cycle);
    end
  endtask

  task automatic sweep_watch_start();
    unit_watch = 1;
    fork
      watch_units();
    join_none
    cycles(2);
  endtask

  task automatic sweep_watch_stop();
    unit_watch = 0;
    stop_armed = 0;
    cycles(2);
  endtask

  function automatic unit_sample_t sample_at(input longint unsigned cycle);
    unit_sample_t none = '0;
    if (cycle == 0 || cycle > unit_samples.size()) return none;
    return unit_samples[cycle-1];
  endfunction

  // Bursts of the job itself: ring fetches, records and output headers are left out
  function automatic bit own_burst(input job_t job, input longint unsigned addr);
    if (addr < job.base || addr >= job.base + CaseSpacing) return 0;
    for (int out = 0; out < snk_model_outputs(job.handle); out++)
      if (addr == output_addr(job, out)) return 0;
    return 1;
  endfunction

  // The object of the job that an address falls in, for the log
  function automatic string object_name(input job_t job, input longint unsigned addr);
    string names[8] = '{"context", "key directory", "input", "weights", "masks", "workspace", "output", "input B"};
    string fields[8] = '{"ctx", "keydir", "ct_in", "weight", "mask", "ws", "ct_out", "ct_b"};
    longint unsigned keydir = snk_model_addr(job.handle, "keydir");
    longint unsigned best = 0;
    string name = "image";
    foreach (fields[i]) begin
      longint unsigned base = snk_model_addr(job.handle, fields[i]);
      if (base != 0 && base <= addr && base >= best) begin
        best = base;
        name = names[i];
      end
    end
    for (int entry = 0; entry < snk_model_keydir_entries(job.handle); entry++) begin
      longint unsigned key = mem_read64(keydir + 16 * entry + constant("KEYDIR_KEY")) & 64'hff_ffff_ffff;
      if (key != 0 && key <= addr && key >= best) begin
        best = key;
        name = "key";
      end
    end
    return name;
  endfunction

  // Span of the job's work in the watched run, from its first read to its last data write
  // response, after which an abort may meet a job that has already finished
  function automatic void job_span(input job_t job, output longint unsigned first,
                                    output longint unsigned last_response);
    first = 0;
    last_response = 0;
    foreach (sweep_reads[i]) begin
      if (own_burst(job, sweep_reads[i].addr)) begin
        first = sweep_reads[i].issued;
        break;
      end
    end
    foreach (sweep_writes[i])
      if (own_burst(job, sweep_writes[i].addr) && sweep_writes[i].answered > last_response)
        last_response = sweep_writes[i].answered;
  endfunction

  // A fault is armed this many cycles before its burst is issued, on that burst's addresses
  // alone, so that a run a few cycles off the complete one still meets it
  localparam longint unsigned FaultLead = 8;

  function automatic bit aimable(input burst_entry_t entry, input job_t job, input longint unsigned first,
                                 input string object);
    if (!own_burst(job, entry.addr) || entry.issued < first + FaultLead || entry.answered == 0) return 0;
    return object == "" || object_name(job, entry.addr) == object;
  endfunction

  // Aims every stop of a kind from a complete run of it, at the first cycle or burst from the
  // given share of the job's span on that finds the domain busy
  function automatic void aim_points(input int kind);
    job_t job = sweep_kinds[kind].job;
    longint unsigned first;
    longint unsigned last_response;
    burst_entry_t busy[$];
    burst_entry_t any[$];
    burst_entry_t entry;
    burst_entry_t pick;

    job_span(job, first, last_response);
    sweep_kinds[kind].first_read = first;
    entry.addr = 0;
    entry.beats = 0;
    foreach (stop_points[p]) begin
      stop_point_t point = stop_points[p];
      if (point.kind != kind || point.aimed) continue;
      busy.delete();
      any.delete();
      if (point.transform != 0) begin
        if (point.transform > ntt_issues.size() || point.transform > ntt_retires.size()) begin
          fail("test_stop_sweep", $sformatf("stop %0d: %s issues %0d NTT micro-ops, not %0d", p, sweep_kinds[kind].name,
                                            ntt_issues.size(), point.transform));
          continue;
        end
        point.target = longint'(point.share * real'(ntt_retires[point.transform-1] - ntt_issues[point.transform-1]));
        point.aimed = 1;
        stop_points[p] = point;
        note("test_stop_sweep", $sformatf("stop %0d: abort of %s aimed %0d of the %0d cycles of NTT micro-op %0d", p,
                                          sweep_kinds[kind].name, point.target,
                                          ntt_retires[point.transform-1] - ntt_issues[point.transform-1],
                                          point.transform));
        continue;
      end
      case (point.cause)
        StopAbort: begin
          for (longint unsigned cycle = first; cycle + 64 < last_response; cycle++) begin
            entry.issued = cycle;
            any.push_back(entry);
            if (gate_busy(sample_at(cycle), point.gate, StopAbort)) busy.push_back(entry);
          end
        end
        StopRead: begin
          foreach (sweep_reads[i]) begin
            if (!aimable(sweep_reads[i], job, first, point.object)) continue;
            any.push_back(sweep_reads[i]);
            if (gate_busy(sample_at(sweep_reads[i].answered), point.gate, StopRead)) busy.push_back(sweep_reads[i]);
          end
        end
        default: begin
          foreach (sweep_writes[i]) begin
            if (!aimable(sweep_writes[i], job, first, point.object)) continue;
            any.push_back(sweep_writes[i]);
            if (gate_busy(sample_at(sweep_writes[i].answered), point.gate, StopWrite)) busy.push_back(sweep_writes[i]);
          end
        end
      endcase
      if (busy.size() == 0) begin
        note("test_stop_sweep", $sformatf("stop %0d: the %s is never busy there, so it is aimed by share alone", p,
                                          gate_name(point.gate)));
        busy = any;
        point.gate = -1;
      end
      if (busy.size() == 0) begin
        fail("test_stop_sweep", $sformatf("stop %0d: %s of %s finds nothing to aim at", p, cause_name(point.cause),
                                          sweep_kinds[kind].name));
        continue;
      end

      // The first candidate from the given share of the span on, aimed from the job's first
      // read, since the first job after a reset waits for the drain window
      pick = busy[busy.size() - 1];
      foreach (busy[i]) begin
        if (busy[i].issued >= first + longint'(point.share * real'(last_response - first))) begin
          pick = busy[i];
          break;
        end
      end
      point.target = pick.issued - first - ((point.cause == StopAbort) ? 0 : FaultLead);
      point.fault_low = pick.addr;
      point.fault_bytes = 64 * pick.beats;
      point.aimed = 1;
      stop_points[p] = point;
      note("test_stop_sweep", $sformatf("stop %0d: %s of %s aimed %0d cycles after its first read (%s busy%s)", p,
                                        cause_name(point.cause), sweep_kinds[kind].name, point.target,
                                        gate_name(point.gate), (point.object == "") ? "" : {", ", point.object}));
    end
  endfunction

  function automatic void add_point(input stop_cause_t cause, input int kind, input int gate, input string object,
                                    input real share, input int follower);
    stop_point_t point;
    point.cause = cause;
    point.kind = kind;
    point.gate = gate;
    point.object = object;
    point.transform = 0;
    point.share = share;
    point.follower = follower;
    point.target = 0;
    point.aimed = 0;
    stop_points.push_back(point);
  endfunction

  function automatic void add_transform_point(input int kind, input int transform, input real share,
                                              input int follower);
    add_point(StopAbort, kind, GATE_NTT, "", share, follower);
    stop_points[stop_points.size() - 1].transform = transform;
  endfunction

  function automatic bit add_kind(input string name, input int handle, input real estimate);
    sweep_kind_t kind;
    kind.name = name;
    kind.estimate = estimate;
    kind.cycles = 0;
    kind.measured = 0;
    if (!load_case(handle, CaseBase + sweep_kinds.size() * CaseSpacing, kind.job)) return 0;
    expect_first_runs(kind.job, "test_stop_sweep");
    sweep_kinds.push_back(kind);
    return 1;
  endfunction

  // The first run has nothing to go by but the largest job of the sweep
  localparam longint unsigned FirstRunBound = 3_000_000;

  function automatic longint unsigned run_bound(input int kind);
    if (!sweep_kinds[0].measured) return FirstRunBound;
    if (sweep_kinds[kind].measured) return 2 * sweep_kinds[kind].cycles + 20_000;
    return longint'(3.0 * sweep_kinds[kind].estimate * real'(sweep_kinds[0].cycles)) + 20_000;
  endfunction

  // A record within the bound, or a hang, which the engine is reset out of so that the sweep
  // goes on
  task automatic wait_sweep_record(input job_t job, input longint unsigned bound, input string what,
                                   output record_t record, output bit arrived);
    longint unsigned addr = RecordBase + 64 * next_record + constant("REC_VALID");
    arrived = 0;
    for (longint unsigned waited = 0; waited <= bound; waited++) begin
      if (snk_tb_mem_byte(addr) != 0) begin
        arrived = 1;
        break;
      end
      @(posedge clk_free);
    end
    if (arrived) begin
      wait_record(record, 10);
      return;
    end
    fail("test_stop_sweep", $sformatf("%s: no record of tag %h within %0d cycles", what, job.tag, bound));
    diagnose("test_stop_sweep");
    sweep_failures++;
    sweep_watch_stop();
    mem.disarm_faults();
    engine_reset(16);
    cycles(2 * DrainCycles);
    wait_memory_idle(200_000);
  endtask

  // A complete run of a kind, bit-exact, which also aims the stops of that kind
  task automatic checked_run(input int kind, input string what, output bit ok);
    record_t record;
    job_t job = sweep_kinds[kind].job;
    longint unsigned bound = run_bound(kind);
    bit arrived;

    ok = 0;
    poison_outputs(job);
    post_job(job);
    sweep_watch_start();
    doorbell();
    wait_sweep_record(job, bound, what, record, arrived);
    if (!arrived) return;
    wait_memory_idle(20_000);
    sweep_watch_stop();
    if (record.tag != job.tag || record.status != constant("ERR_NONE")) begin
      fail("test_stop_sweep", $sformatf("%s: %s, expected tag %h with NONE", what, record_text(record), job.tag));
      sweep_failures++;
      diagnose("test_stop_sweep");
    end else if (record.level != snk_model_expect_level(job.handle) ||
                 record.scale != longint'(snk_model_expect_scale(job.handle))) begin
      fail("test_stop_sweep", $sformatf("%s: record level %0d scale %h, model level %0d scale %h", what,
                                        record.level, record.scale, snk_model_expect_level(job.handle),
                                        snk_model_expect_scale(job.handle)));
      sweep_failures++;
    end else if (!check_outputs(job)) begin
      fail("test_stop_sweep", $sformatf("%s: outputs differ from the model", what));
      sweep_failures++;
    end else begin
      ok = 1;
    end
    service_irq(job_irq(job) ? host.field_value("IRQ.DONE", 1) : 0);
    note("test_stop_sweep", $sformatf("%s: %s ran in %0d cycles (bound %0d) with %0d NTT micro-ops%s", what,
                                      sweep_kinds[kind].name, record.cycles, bound, ntt_issues.size(),
                                      ok ? ", bit-exact" : ""));
    if (ok && !sweep_kinds[kind].measured) begin
      sweep_kinds[kind].cycles = record.cycles;
      sweep_kinds[kind].measured = 1;
      aim_points(kind);
    end
  endtask

  // One stop with the follower queued behind it, then the follower alone after the clear
  task automatic run_stop(input int index);
    stop_point_t point = stop_points[index];
    job_t stopped = sweep_kinds[point.kind].job;
    job_t queued = sweep_kinds[point.follower].job;
    job_t jobs[$];
    record_t record;
    unit_sample_t sample;
    longint unsigned landing = 0;
    longint unsigned first;
    longint unsigned last_response;
    longint unsigned fault_addr = 0;
    int unsigned code;
    int unsigned expected;
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    string what = $sformatf("stop %0d (%s of %s)", index, cause_name(point.cause), sweep_kinds[point.kind].name);
    string where;
    bit arrived;
    bit ok;

    watchdog.set_budget(run_bound(point.kind) + run_bound(point.follower) + 200_000, what);
    if (!point.aimed) begin
      fail("test_stop_sweep", $sformatf("%s: no complete run of %s came before it", what,
                                        sweep_kinds[point.kind].name));
      return;
    end
    jobs.push_back(stopped);
    jobs.push_back(queued);
    restart_ring(jobs, both);

    // Arm the stop and run up to it
    stop_cause = point.cause;
    stop_gate = (point.cause == StopAbort) ? point.gate : -1;
    stop_offset = point.target;
    stop_transform = point.transform;
    stop_fired = 0;
    job_low = stopped.base;
    stop_window_low = point.fault_low;
    stop_window_bytes = point.fault_bytes;
    stop_decode_error = random.chance(50);
    stop_beat = random.range(0, MaxBurstBeats - 1);
    mem.read_shot_addr = 0;
    mem.write_shot_addr = 0;
    stop_armed = 1;
    sweep_watch_start();
    doorbell();
    wait_sweep_record(stopped, run_bound(point.kind), what, record, arrived);
    if (!arrived) return;
    expect_quiet(what);
    mem.disarm_faults();

    // Where it landed
    case (point.cause)
      StopAbort: begin
        landing = stop_accept;
        expected = constant("ERR_ABORT");
      end
      StopRead: begin
        landing = read_error_cycle;
        fault_addr = mem.read_shot_addr;
        expected = constant("ERR_AXI_RD");
      end
      default: begin
        landing = write_error_cycle;
        fault_addr = mem.write_shot_addr;
        expected = constant("ERR_AXI_WR");
      end
    endcase
    sample = sample_at(landing);
    job_span(stopped, first, last_response);
    where = (fault_addr != 0) ? $sformatf(" on a beat of the %s at %h", object_name(stopped, fault_addr), fault_addr) : "";
    note("test_stop_sweep", $sformatf(
         "%s: first read at cycle %0d (%0d in the complete run), fired at cycle %0d for %0d after it (%s), landed at cycle %0d%s with %s: %s",
         what, first, sweep_kinds[point.kind].first_read, stop_fired, point.target, gate_name(point.gate),
         landing, where, sample_text(sample), record_text(record)));

    // The job's own code. An abort that comes after the last data write response can meet a
    // job that has finished, which then keeps NONE.
    code = record.status;
    if (record.tag != stopped.tag) fail(what, $sformatf("record tag %h, expected %h", record.tag, stopped.tag));
    if (landing == 0) begin
      fail(what, "the stop never reached the job, so the case is not reached");
      sweep_failures++;
    end else if (point.cause == StopAbort && code == constant("ERR_NONE") && landing >= last_response) begin
      note(what, "the job had finished when the abort landed");
      void'(check_outputs(stopped));
    end else if (code != expected) begin
      fail(what, $sformatf("record status %0d, expected %0d", code, expected));
      sweep_failures++;
    end else begin
      if (!headers_untouched(stopped)) fail(what, "the stopped job wrote an output header");
      for (int gate = 0; gate < NumGates; gate++) if (sample.gates[gate]) landed[gate]++;
      if (sample.read_owed) landed_reads++;
      if (sample.write_owed) landed_writes++;
      if (sample.ntt_op) landed_ntt++;
    end

    // The queue is cancelled and the code posted, then the ring is dropped and cleared
    expect_record(queued.tag, constant("ERR_CANCELLED"), 20_000, record);
    wait_status("STATUS.HALTED", 1, 20_000);
    expect_halted(code);
    wait_memory_idle(20_000);
    sweep_watch_stop();
    service_irq(both);
    drop_ring_and_clear();

    // The follower runs alone and must match the model
    checked_run(point.follower, $sformatf("after %s", what), ok);
  endtask

  task automatic test_stop_sweep();
    int handle;
    int unsigned slots = (1 << 12) / 2;
    bit streams = RandomSpadSlots < 128;
    bit ok;
    string text;

    watchdog.set_budget(FirstRunBound + 100_000, "stop_sweep first run");
    host.max_delay = 0;
    mem.set_latency(random.range(4, 40), random.range(4, 24));
    foreach (landed[gate]) landed[gate] = 0;

    // ROTSUM with RESCALE: one keyed rotation on two limbs
    handle = new_case(seed_value * 79 + 1);
    setup_rotsum(handle, 1, 1, 1, 1, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "rescale", 1);
    case_set(handle, "tag", 32'h5e00_0001);
    if (!add_kind("ROTSUM", handle, 1.0)) return;

    // MUL with RESCALE on two limbs
    handle = new_case(seed_value * 79 + 2);
    setup_mul(handle, 12, 1, 1, 1, -1, -1, 0, 1);
    case_set(handle, "tag", 32'h5e00_0002);
    if (!add_kind("MUL", handle, 1.0)) return;

    // A 1x1 layer from 32x32x1 to 16x16x2 at level 2: the kernel, a rescale, a keyed placement
    // of two rotations and a keyed replication with the final rescale
    handle = new_case(seed_value * 79 + 3);
    setup_conv(handle, 12, 2, 1, 1, 32, 32, 1, 2, 1, 1, 2, 0);
    case_set(handle, "tag", 32'h5e00_0003);
    if (!add_kind("CONV", handle, 2.5)) return;

    // Level-0 jobs on one limb, which follow most stops
    handle = new_case(seed_value * 79 + 4);
    setup_rotsum(handle, 0, 1, 1, 1, 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "tag", 32'h5e00_0004);
    if (!add_kind("small ROTSUM", handle, 0.5)) return;

    handle = new_case(seed_value * 79 + 5);
    setup_mul(handle, 12, 0, 1, 1, -1, -1, 0, 0);
    case_set(handle, "tag", 32'h5e00_0005);
    if (!add_kind("small MUL", handle, 0.5)) return;

    // Three keyed rotations of a level-0 input in a context of 32 limbs and dnum 1, whose
    // 32-limb digit puts c1 in coefficient form over 32 slots, so neither the resident nor
    // the spilled placement fits in 64 slots
    if (streams) begin
      handle = new_case(seed_value * 79 + 6);
      setup_rotsum(handle, 31, 2, 1, 3, 3);
      case_set(handle, "level", 0);
      draw_rotations(handle, 3);
      case_set(handle, "tag", 32'h5e00_0006);
      if (!add_kind("streamed ROTSUM", handle, 4.0)) return;
      expect_streamed(sweep_kinds[SweepStreamed].job.handle, "streamed ROTSUM");
    end

    // Every kind runs once complete before its first stop, and each follower differs from
    // the kind it follows in most stops
    add_point(StopAbort, SweepRotsum, GATE_NTT, "", 0.3, SweepMul);
    add_point(StopRead, SweepMul, GATE_BCONV, "key", 0.15, SweepConv);
    add_point(StopAbort, SweepConv, GATE_LANES, "", 0.35, SweepSmallMul);
    add_point(StopWrite, SweepConv, GATE_DMA, "workspace", 0.2, SweepSmallRotsum);
    add_point(StopRead, SweepRotsum, GATE_DMA, "input", 0.0, SweepRotsum);
    add_point(StopAbort, SweepMul, GATE_BCONV, "", 0.55, SweepSmallRotsum);
    add_point(StopWrite, SweepRotsum, GATE_LANES, "output", 0.9, SweepSmallMul);
    add_point(StopAbort, SweepConv, GATE_BCONV, "", 0.75, SweepSmallRotsum);
    add_point(StopRead, SweepConv, GATE_LANES, "masks", 0.6, SweepSmallMul);
    if (streams) begin
      add_point(StopAbort, SweepRotsum, GATE_DMA, "", 0.05, SweepStreamed);
      add_point(StopAbort, SweepStreamed, GATE_DMA, "", 0.2, SweepSmallMul);
      add_point(StopRead, SweepStreamed, GATE_DMA, "key", 0.5, SweepSmallRotsum);
      add_point(StopWrite, SweepStreamed, GATE_LANES, "workspace", 0.8, SweepMul);
    end

    // Aborts close together late in the second NTT micro-op of the small ROTSUM, where the
    // last passes of the transform run few twiddle chains with gaps in their ring. A stop can
    // meet those gaps in a window of a few cycles only, so the steps are smaller than that.
    for (int k = 0; k < DenseStops; k++)
      add_transform_point(SweepSmallRotsum, 2, DenseLow + (DenseHigh - DenseLow) * real'(k) / real'(DenseStops - 1),
                          (k % 2 == 0) ? SweepSmallRotsum : SweepSmallMul);

    ring_setup(4);
    set_enable(1);
    checked_run(SweepRotsum, "first run", ok);
    if (!ok) return;
    foreach (stop_points[p]) run_stop(p);

    text = "";
    for (int gate = 0; gate < NumGates; gate++) text = {text, $sformatf(", %s %0d", gate_name(gate), landed[gate])};
    note("test_stop_sweep", $sformatf("%0d stops: clock enable on at the stop%s; reads owed %0d, writes owed %0d, NTT micro-op in flight %0d",
                                      stop_points.size(), text, landed_reads, landed_writes, landed_ntt));
    for (int gate = 0; gate < NumGates; gate++)
      if (landed[gate] == 0)
        fail("test_stop_sweep", $sformatf("no stop landed with the %s busy, so that case is not reached", gate_name(gate)));
    if (sweep_failures != 0) fail("test_stop_sweep", $sformatf("%0d stops failed", sweep_failures));
    foreach (sweep_kinds[i]) snk_model_free(sweep_kinds[i].job.handle);
  endtask
