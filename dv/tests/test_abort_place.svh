// Aborts swept over the placement of a streamed rotation sum, each answered by a prompt handler

  typedef struct {
    longint unsigned cycle;
    longint unsigned addr;
  } place_read_t;

  // A job run after an abort, with the cycles it took alone
  typedef struct {
    string           name;
    job_t            job;
    bit              moved;
    longint unsigned cycles;
  } place_follower_t;

  // Log of a watched run, cycle 1 being the first edge after the watch starts
  place_read_t place_reads[$];
  longint unsigned place_read_ends[$];
  longint unsigned place_writes[$];
  longint unsigned place_cycle = 0;
  bit place_watching = 0;
  int unsigned place_generation = 0;

  // Reference run of the aborted job, in cycles from its doorbell
  longint unsigned place_setup_end = 0;
  longint unsigned place_first_load = 0;

  place_follower_t place_followers[$];

  // Tally of the sweep
  int unsigned place_points = 0;
  int unsigned place_in_spell = 0;
  int unsigned place_finished = 0;
  int unsigned place_hangs = 0;
  int unsigned place_wrong_codes = 0;
  int unsigned place_mismatches = 0;
  int unsigned place_failed = 0;

  // A spell with no read shorter than this is a gap between setup reads
  localparam longint unsigned PlaceGap = 64;

  // Distance in beats from the start of a follower's input to its output, or back
  localparam longint unsigned PlaceInputBeats = 37;

  task automatic place_watch();
    int unsigned generation = place_generation;
    bit address_taken = 0;
    bit data_taken = 0;
    place_read_t read;

    place_reads.delete();
    place_read_ends.delete();
    place_writes.delete();
    place_cycle = 0;
    while (place_watching && generation == place_generation) begin
      @(posedge clk_free);
      place_cycle++;
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        read.cycle = place_cycle;
        read.addr = m_axi_araddr;
        place_reads.push_back(read);
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1)
        place_read_ends.push_back(place_cycle);

      // Register write accepted once both its address and its data are taken
      if (s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) address_taken = 1;
      if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1) data_taken = 1;
      if (address_taken && data_taken) begin
        place_writes.push_back(place_cycle);
        address_taken = 0;
        data_taken = 0;
      end
    end
  endtask

  task automatic place_watch_start();
    place_generation++;
    place_watching = 1;
    fork
      place_watch();
    join_none
    cycles(1);
  endtask

  task automatic place_watch_stop();
    place_watching = 0;
    cycles(2);
  endtask

  // The first spell of at least PlaceGap cycles with no read in flight after the job's own first
  // read, from the last beat before it to the read that ends it. Read data returns in order, so
  // every earlier read has finished once as many last beats as reads have been seen.
  function automatic bit place_spell(input job_t job, output longint unsigned setup_end,
                                     output longint unsigned first_load);
    longint unsigned doorbell = (place_writes.size() != 0) ? place_writes[0] : 0;
    longint unsigned last_end = 0;
    int ends = 0;
    bit started = 0;

    setup_end = 0;
    first_load = 0;
    foreach (place_reads[i]) begin
      while (ends < place_read_ends.size() && place_read_ends[ends] < place_reads[i].cycle) begin
        last_end = place_read_ends[ends];
        ends++;
      end
      if (started && ends == i && place_reads[i].cycle >= last_end + PlaceGap) begin
        setup_end = last_end - doorbell;
        first_load = place_reads[i].cycle - doorbell;
        return 1;
      end
      if (place_reads[i].addr >= job.base && place_reads[i].addr < job.base + CaseSpacing) started = 1;
    end
    return 0;
  endfunction

  // Outputs over the input keep it, so only their bytes outside the input are poisoned
  function automatic void poison_around_input(input job_t job);
    snk_desc desc = new();
    longint unsigned input_low;
    longint unsigned input_high;
    longint unsigned low;
    longint unsigned high;

    desc.load(job.desc);
    input_low = desc.get("DESC_CT_IN", 5);
    input_high = input_low + ciphertext_bytes(input_low);
    for (int out = 0; out < snk_model_outputs(job.handle); out++) begin
      low = output_addr(job, out);
      high = low + snk_model_output_size(job.handle);
      if (low < input_low) mem_fill(low, ((high < input_low) ? high : input_low) - low, 8'hff);
      if (high > input_high) begin
        low = (low > input_high) ? low : input_high;
        mem_fill(low, high - low, 8'hff);
      end
    end
  endfunction

  // A follower writes its output over its input, so its image is loaded again before each run.
  // The model lays outputs out only at or after ct_in, so for ct_in inside output 0 the input is
  // copied there and the descriptor is pointed at the copy.
  function automatic void place_reload(input place_follower_t follower);
    snk_desc desc = new();
    longint unsigned from;
    longint unsigned to;
    longint unsigned bytes;
    bit [511:0] beat;

    void'(snk_tb_model_load(follower.job.handle, follower.job.base));
    if (follower.moved) begin
      from = snk_model_addr(follower.job.handle, "ct_in");
      to = snk_model_addr(follower.job.handle, "ct_out") + 64 * PlaceInputBeats;
      bytes = ciphertext_bytes(from);
      for (longint unsigned offset = 0; offset < bytes; offset += 64) begin
        snk_tb_mem_read_beat(from + offset, beat);
        snk_tb_mem_write_beat(to + offset, beat, '1);
      end
      desc.load(follower.job.desc);
      desc.set_address("DESC_CT_IN", to);
      desc.store(follower.job.desc);
    end
    poison_around_input(follower.job);
  endfunction

  // Followers: resident with no workspace, each output meeting its input
  task automatic place_add_follower(input string name, input int handle, input bit moved, output bit ok);
    place_follower_t follower;
    ok = 0;
    follower.name = name;
    follower.moved = moved;
    follower.cycles = 0;
    case_set(handle, "ws_size", 0);
    if (!moved) case_set(handle, "out_shift", 64 * PlaceInputBeats);
    if (!load_case(handle, CaseBase + (place_followers.size() + 2) * CaseSpacing, follower.job)) return;
    if (snk_model_expect_status(handle) != constant("ERR_NONE") || snk_model_streamed_calls(handle) != 0)
      fail("test_abort_place", $sformatf("%s: the model expects status %0d with %0d calls streamed, not a resident run",
                                         name, snk_model_expect_status(handle), snk_model_streamed_calls(handle)));
    place_followers.push_back(follower);
    ok = 1;
  endtask

  task automatic place_cases(output job_t stopped, output job_t queued, output bit ok);
    int handle;
    int unsigned slots = (1 << 12) / 2;
    int unsigned rotations[5] = '{2, 7, 12, 17, 22};

    // Streamed in two groups: on the full build four digits of one limb give a key ring of
    // 13 entries, and on the reduced build nine accumulators fit neither resident nor spilled
    handle = new_case(seed_value * 83 + 1);
    if (LANES == 64) begin
      setup_rotsum(handle, 3, 1, 4, 5, 5);
      foreach (rotations[r]) case_set(handle, $sformatf("rot%0d", r), rotations[r]);
      case_set(handle, "rescale", 1);
    end else begin
      setup_rotsum(handle, 0, 1, 1, 9, 10);
      draw_rotations(handle, 9);
    end
    case_set(handle, "ws_size", -2);
    case_set(handle, "irq", 0);
    case_set(handle, "tag", 32'hab1a_0001);
    ok = 0;
    if (!load_case(handle, CaseBase, stopped)) return;
    expect_first_runs(stopped, "test_abort_place");
    expect_streamed(handle, "aborted job");

    // Queued behind it on some points, to be cancelled
    handle = new_case(seed_value * 83 + 2);
    setup_rotsum(handle, 0, 1, 1, 1, 1);
    case_set(handle, "rot0", 0);
    case_set(handle, "irq", 0);
    case_set(handle, "tag", 32'hab1a_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, queued)) return;

    // One rotation by 0 at level 0 of four limbs, output 0 starting 37 beats into the input
    handle = new_case(seed_value * 83 + 3);
    setup_rotsum(handle, 3, 2, 2, 1, 1);
    case_set(handle, "level", 0);
    case_set(handle, "rot0", 0);
    case_set(handle, "tag", 32'hab1a_0003);
    place_add_follower("rotation by 0, output inside the input", handle, 0, ok);
    if (!ok) return;

    // The same on one limb, with ct_in 37 beats into output 0
    handle = new_case(seed_value * 83 + 4);
    setup_rotsum(handle, 0, 1, 1, 1, 1);
    case_set(handle, "rot0", 0);
    case_set(handle, "tag", 32'hab1a_0004);
    place_add_follower("rotation by 0, input inside the output", handle, 1, ok);
    if (!ok) return;

    // Keyed at level 1 with two digits
    handle = new_case(seed_value * 83 + 5);
    setup_rotsum(handle, 3, 2, 2, 1, 1);
    case_set(handle, "level", 1);
    case_set(handle, "rot0", random.range(1, slots - 1));
    case_set(handle, "tag", 32'hab1a_0005);
    place_add_follower("keyed at level 1", handle, 0, ok);
    if (!ok) return;

    // Keyed at N = 2^13 on the full build, keyed with RESCALE at level 2 on the reduced one
    handle = new_case(seed_value * 83 + 6);
    if (MAX_LOG_N >= 13) begin
      setup_rotsum(handle, 1, 1, 1, 1, 1);
      case_set(handle, "log_n", 13);
      case_set(handle, "rot0", random.range(1, 2 * slots - 1));
      case_set(handle, "tag", 32'hab1a_0006);
      place_add_follower("keyed at N = 2^13", handle, 0, ok);
    end else begin
      setup_rotsum(handle, 2, 1, 1, 2, 1);
      case_set(handle, "rot0", random.range(1, slots - 1));
      case_set(handle, "rot1", 0);
      case_set(handle, "rescale", 1);
      case_set(handle, "tag", 32'hab1a_0006);
      place_add_follower("keyed with RESCALE at level 2", handle, 0, ok);
    end
  endtask

  // Record of a follower: NONE, the model's level and scale, and outputs bit-exact
  function automatic bit place_follower_clean(input job_t job, input record_t record, input string where);
    if (record.tag != job.tag || record.status != constant("ERR_NONE")) begin
      fail("test_abort_place", $sformatf("%s: %s, expected tag %h with NONE", where, record_text(record), job.tag));
      return 0;
    end
    if (record.level != snk_model_expect_level(job.handle) ||
        record.scale != longint'(snk_model_expect_scale(job.handle)))
      fail("test_abort_place", $sformatf("%s: record level %0d scale %h, model level %0d scale %h", where,
                                         record.level, record.scale, snk_model_expect_level(job.handle),
                                         snk_model_expect_scale(job.handle)));
    return 1;
  endfunction

  // Each follower runs once alone, which also lets the drain window after reset pass
  task automatic place_run_followers(output bit ok);
    record_t record;
    bit arrived;

    ok = 1;
    foreach (place_followers[i]) begin
      place_reload(place_followers[i]);
      post_job(place_followers[i].job);
      doorbell();
      wait_record_within(400_000, arrived);
      if (!arrived) begin
        fail("test_abort_place", $sformatf("%s alone: no record within 400,000 cycles", place_followers[i].name));
        ok = 0;
        return;
      end
      wait_record(record, 1);
      if (!place_follower_clean(place_followers[i].job, record, {place_followers[i].name, " alone"}) ||
          !check_outputs(place_followers[i].job)) begin
        ok = 0;
        return;
      end
      wait_irq(200);
      service_irq(host.field_value("IRQ.DONE", 1));
      place_followers[i].cycles = record.cycles;
      note("test_abort_place", $sformatf("%s alone: %0d cycles, bit-exact", place_followers[i].name, record.cycles));
    end
  endtask

  // The aborted job alone, complete and bit-exact, with its spell between the setup reads and
  // the first operand load
  task automatic place_reference(input job_t job, output bit ok);
    record_t record;
    bit arrived;

    ok = 0;
    poison_outputs(job);
    post_job(job);
    place_watch_start();
    doorbell();
    wait_record_within(4_000_000, arrived);
    place_watch_stop();
    if (!arrived) begin
      fail("test_abort_place", "reference run: no record within 4,000,000 cycles");
      return;
    end
    finish_job(job, 1, record);
    if (record.status != constant("ERR_NONE")) return;
    if (!place_spell(job, place_setup_end, place_first_load)) begin
      fail("test_abort_place", "reference run: no spell without reads before the first operand load, so the case is not reached");
      return;
    end
    note("test_abort_place", $sformatf(
         "reference run: %0d cycles, setup reads end %0d cycles after the doorbell, first operand load at %0d",
         record.cycles, place_setup_end, place_first_load));
    ok = 1;
  endtask

  // Engine reset out of a failed point, so that the sweep goes on
  task automatic place_recover(input string where);
    diagnose(where);
    place_watch_stop();
    abort_ntt_restart(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
  endtask

  // One point: the aborted job (with another queued behind it or alone), the abort accepted
  // target cycles after the doorbell, then the handler's STATUS read, ring entry, RING_TAIL
  // and CTRL writes as soon as irq rises, and the follower checked against the model
  task automatic place_point(input job_t stopped, input job_t queued, input bit with_queued,
                             input int unsigned index, input longint unsigned target);
    int unsigned faults = place_hangs + place_wrong_codes + place_mismatches;
    place_point_run(stopped, queued, with_queued, index, target);
    if (place_hangs + place_wrong_codes + place_mismatches != faults) place_failed++;
  endtask

  task automatic place_point_run(input job_t stopped, input job_t queued, input bit with_queued,
                                 input int unsigned index, input longint unsigned target);
    place_follower_t follower = place_followers[index];
    job_t follower_job = follower.job;
    record_t record;
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    int unsigned abort_value = constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT");
    int unsigned clear_value = constant_field("CTRL.ENABLE") | constant_field("CTRL.CLEAR_ERROR");
    longint unsigned follower_limit = 4 * follower.cycles + 20_000;
    longint unsigned waited = 0;
    longint unsigned landing;
    longint unsigned posted;
    longint unsigned handled;
    int unsigned status;
    int unsigned head;
    int unsigned index_reg;
    string where = $sformatf("point %0d", place_points);
    string place;
    string stopped_text;
    bit arrived;

    place_points++;
    watchdog.set_budget(follower_limit + 100_000, "abort_place point");
    poison_outputs(stopped);
    post_job(stopped);
    if (with_queued) post_job(queued);
    place_reload(follower);

    // Abort aimed at the target
    place_watch_start();
    doorbell();
    if (place_writes.size() == 1) begin
      while (place_cycle + AbortNttLead < place_writes[0] + target) @(posedge clk_free);
      host.write_reg("CTRL", abort_value);
    end
    if (place_writes.size() != 2) begin
      fail("test_abort_place", $sformatf("%s: %0d register writes seen, not the doorbell and the abort", where,
                                         place_writes.size()));
      place_hangs++;
      place_recover("test_abort_place");
      return;
    end
    landing = place_writes[1] - place_writes[0];
    if (landing < place_setup_end) place = "before the spell";
    else if (landing >= place_first_load) place = "after the spell";
    else begin
      place = $sformatf("%0d cycles into the spell", landing - place_setup_end);
      place_in_spell++;
    end
    where = $sformatf("point %0d (abort %0d cycles after the doorbell, %s)", place_points - 1, landing, place);

    // Prompt handler
    while (irq !== 1'b1 && waited < 20_000) begin
      @(posedge clk_free);
      waited++;
    end
    if (irq !== 1'b1) begin
      fail("test_abort_place", $sformatf("%s: no interrupt within 20,000 cycles", where));
      place_hangs++;
      place_recover("test_abort_place");
      return;
    end
    posted = place_cycle - place_writes[0];
    expect_quiet(where);
    host.read_reg("STATUS", status);
    post_job(follower_job);
    doorbell();
    host.write_reg("CTRL", clear_value);
    handled = place_cycle - place_writes[0];
    if (host.field("STATUS.HALTED", status) != 1 || host.field("STATUS.ERROR", status) != constant("ERR_ABORT") ||
        host.field("STATUS.RUNNING", status) != 0 || host.field("STATUS.QUEUE_LEVEL", status) != 0) begin
      fail("test_abort_place", $sformatf("%s: STATUS %h at the interrupt, expected halted with ABORT and an empty queue",
                                         where, status));
      place_wrong_codes++;
    end

    // The aborted job's record, and the queued job's, were written before ABORT was posted
    wait_record_within(0, arrived);
    if (!arrived) begin
      fail("test_abort_place", $sformatf("%s: ABORT posted before the aborted job's record", where));
      place_hangs++;
      place_recover("test_abort_place");
      return;
    end
    wait_record(record, 1);
    stopped_text = record_text(record);
    if (record.tag == stopped.tag && record.status == constant("ERR_NONE")) begin
      note("test_abort_place", $sformatf("%s: the aborted job had finished", where));
      place_finished++;
      if (!check_outputs(stopped)) place_mismatches++;
    end else if (record.tag != stopped.tag || record.status != constant("ERR_ABORT") || record.level != 0 ||
                 record.scale != 0) begin
      fail("test_abort_place", $sformatf("%s: aborted job %s, expected tag %h with ABORT", where, stopped_text,
                                         stopped.tag));
      place_wrong_codes++;
    end else if (!headers_untouched(stopped)) begin
      fail("test_abort_place", $sformatf("%s: the aborted job wrote an output header", where));
      place_mismatches++;
    end
    if (with_queued) begin
      wait_record_within(0, arrived);
      if (!arrived) begin
        fail("test_abort_place", $sformatf("%s: ABORT posted before the queued job's record", where));
        place_hangs++;
        place_recover("test_abort_place");
        return;
      end
      wait_record(record, 1);
      if (record.tag != queued.tag || record.status != constant("ERR_CANCELLED") || record.cycles != 0 ||
          record.level != 0 || record.scale != 0) begin
        fail("test_abort_place", $sformatf("%s: queued job %s, expected tag %h CANCELLED", where, record_text(record),
                                           queued.tag));
        place_wrong_codes++;
      end
    end

    note("test_abort_place", $sformatf("%s: ABORT posted at %0d, handler done at %0d; aborted job %s%s", where, posted,
                                       handled, stopped_text, with_queued ? ", one job cancelled" : ""));

    // The follower, fetched after the clear
    wait_record_within(follower_limit, arrived);
    place_watch_stop();
    if (!arrived) begin
      fail("test_abort_place", $sformatf("%s: %s did not complete within %0d cycles", where, follower.name,
                                         follower_limit));
      place_hangs++;
      place_recover("test_abort_place");
      return;
    end
    wait_record(record, 1);
    note("test_abort_place", $sformatf("%s: %s %s", where, follower.name, record_text(record)));
    if (!place_follower_clean(follower_job, record, where)) begin
      place_wrong_codes++;
      place_recover("test_abort_place");
      return;
    end
    if (!check_outputs(follower_job)) place_mismatches++;
    wait_irq(200);
    service_irq(both);
    host.expect_reg("STATUS", host.field_value("STATUS.HALTED", 1) | host.field_value("STATUS.ERROR", '1), 0);
    host.read_reg("RING_HEAD", head);
    host.read_reg("CPL_INDEX", index_reg);
    if (head != ring_tail || index_reg != ring_tail)
      fail("test_abort_place", $sformatf("%s: RING_HEAD %0d and CPL_INDEX %0d after the follower, tail %0d", where,
                                         head, index_reg, ring_tail));
  endtask

  task automatic test_abort_place();
    job_t stopped;
    job_t queued;
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    int unsigned point_count = 20;
    longint unsigned span;
    bit ok;

    watchdog.set_budget(4_500_000, "abort_place reference");
    host.max_delay = 0;
    mem.set_latency(1, 1);
    mem.set_jitter(1, 1);
    ring_setup(32);
    host.write_reg("IRQ_ENABLE", both);
    set_enable(1);
    place_cases(stopped, queued, ok);
    if (!ok) return;

    place_run_followers(ok);
    if (!ok) return;
    place_reference(stopped, ok);
    if (!ok) return;

    // Points spread evenly from the end of the setup reads to the first operand load. The
    // followers take turns, and each meets the aborted job alone and with one queued behind it.
    span = place_first_load - 1 - place_setup_end;
    for (int unsigned point = 0; point < point_count; point++)
      place_point(stopped, queued, (point / place_followers.size()) % 2 == 1, point % place_followers.size(),
                  place_setup_end + span * point / (point_count - 1));

    // Eight more points, one every 8 cycles over the spell's first 64, where a stop leaves the
    // next job the least time before its own placement
    for (int unsigned point = point_count; point < point_count + 8; point++)
      place_point(stopped, queued, (point / place_followers.size()) % 2 == 1, point % place_followers.size(),
                  place_setup_end + 4 + 8 * (point - point_count));

    note("test_abort_place", $sformatf(
         "%0d points, %0d in the spell, %0d met a finished job, %0d failed: %0d hangs, %0d wrong codes, %0d mismatches",
         place_points, place_in_spell, place_finished, place_failed, place_hangs, place_wrong_codes,
         place_mismatches));
    if (place_in_spell != place_points)
      fail("test_abort_place", $sformatf("%0d points landed outside the spell", place_points - place_in_spell));
    if (place_failed != 0) fail("test_abort_place", $sformatf("%0d of %0d points failed", place_failed, place_points));
    snk_model_free(stopped.handle);
    snk_model_free(queued.handle);
    foreach (place_followers[i]) snk_model_free(place_followers[i].job.handle);
  endtask
