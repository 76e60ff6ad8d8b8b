// Aborts in the placement spells of a layer's calls and of a streamed MUL, each followed at once by a checked job

  // A spell with no read before a call's first operand load, in cycles of the reference port log.
  // Call -1 is the job's own spell, from its setup reads to the directory read of its first call.
  typedef struct {
    int              call;
    longint unsigned low;
    longint unsigned high;
  } spell_t;

  typedef struct {
    string           name;
    job_t            job;
    longint unsigned cycles;
  } spell_follower_t;

  typedef struct {
    int points;
    int outside;
    int hangs;
    int wrong_codes;
    int mismatches;
  } spell_tally_t;

  // Beats of each read burst, in the order of the PortAr events of the port log
  int unsigned spell_beats[$];
  bit spell_beats_watch = 0;

  // The stopped job's record comes within a few hundred cycles of an abort in its placement
  localparam longint unsigned SpellStopLimit = 20_000;

  task automatic watch_spell_beats();
    spell_beats.delete();
    while (spell_beats_watch) begin
      @(posedge clk_free);
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) spell_beats.push_back(m_axi_arlen + 1);
    end
  endtask

  // Both watchers start and stop in one time step, so they see the same edges
  task automatic spell_watch_start();
    spell_beats_watch = 1;
    fork
      watch_spell_beats();
    join_none
    watch_start();
  endtask

  task automatic spell_watch_stop();
    spell_beats_watch = 0;
    watch_stop();
  endtask

  function automatic string spell_name(input spell_t spell);
    return (spell.call < 0) ? "job setup" : $sformatf("call %0d", spell.call);
  endfunction

  // Spells of a reference run. Every call reads its part of the context (the conversion directory
  // and the constants of its level) in one-beat reads one after another, then walks its placement
  // with no read, so a run of at least SpellSetupReads such reads ends the setup of a call. The
  // job's own spell ends at its first directory read.
  localparam int unsigned SpellSetupReads = 4;

  function automatic void spell_find(input job_t job, input port_event_t log[$], input int unsigned beats[$],
                                     output spell_t spells[$]);
    longint unsigned keydir = snk_model_addr(job.handle, "keydir");
    longint unsigned keydir_end = keydir + 16 * snk_model_keydir_entries(job.handle);
    longint unsigned data = 0;
    int read = 0;
    int run = 0;
    int call = 0;
    bit directory_seen = 0;
    bit setup;
    spell_t spell;

    spells.delete();
    foreach (log[i]) begin
      if (log[i].kind == PortR) data = log[i].cycle;
      if (log[i].kind != PortAr) continue;
      if (read >= beats.size()) begin
        fail("test_abort_place_calls", "the port log holds more reads than the beat log");
        return;
      end
      if (!directory_seen && log[i].addr >= keydir && log[i].addr < keydir_end) begin
        spell.call = -1;
        spell.low = data;
        spell.high = log[i].cycle;
        spells.push_back(spell);
        directory_seen = 1;
      end
      setup = beats[read] == 1 && object_name(job, log[i].addr) == "context";
      if (!setup && run >= SpellSetupReads) begin
        spell.call = call;
        spell.low = data;
        spell.high = log[i].cycle;
        spells.push_back(spell);
        call++;
      end
      run = setup ? run + 1 : 0;
      read++;
    end
    if (read != beats.size())
      fail("test_abort_place_calls", $sformatf("%0d reads in the port log, %0d in the beat log", read, beats.size()));
  endfunction

  // Abort cycles across a spell, the first just after the last setup datum, where the walk has
  // furthest to go
  function automatic void spell_targets(input spell_t spell, input int count, output longint unsigned targets[$]);
    longint unsigned span = spell.high - spell.low;
    longint unsigned target;
    targets.delete();
    if (span < 2) return;
    for (int i = 0; i < count; i++) begin
      target = spell.low + 1 + ((count > 1) ? (span - 2) * i / (count - 1) : 0);
      if (targets.size() == 0 || target != targets[$]) targets.push_back(target);
    end
  endfunction

  // Two points a spell and one more for every step cycles of it
  function automatic int spell_count(input spell_t spell, input int unsigned step, input int unsigned most);
    int unsigned count = 2 + int'((spell.high - spell.low) / step);
    return (count > most) ? most : count;
  endfunction

  // A follower's input is restored, because an output may have been written over it
  function automatic void spell_prepare(input job_t job);
    void'(snk_tb_model_load(job.handle, job.base));
    poison_apart(job);
  endfunction

  function automatic bit spell_add_follower(input string name, input int handle, input longint unsigned base,
                                            inout spell_follower_t followers[$]);
    spell_follower_t follower;
    follower.name = name;
    follower.cycles = 0;
    if (!load_case(handle, base, follower.job)) return 0;
    if (snk_model_expect_status(handle) != constant("ERR_NONE"))
      fail("test_abort_place_calls", $sformatf("%s: the model expects status %0d, not NONE", name,
                                               snk_model_expect_status(handle)));
    followers.push_back(follower);
    return 1;
  endfunction

  // Each follower alone and bit-exact, which gives its hang bound and passes the drain window
  // after reset
  task automatic spell_follower_runs(inout spell_follower_t followers[$]);
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    job_t jobs[$];
    record_t record;
    foreach (followers[i]) begin
      jobs.delete();
      restart_ring(jobs, both);
      spell_prepare(followers[i].job);
      post_job(followers[i].job);
      doorbell();
      finish_job(followers[i].job, 2_000_000, record);
      followers[i].cycles = record.cycles;
      wait_irq(200);
      service_irq(host.field_value("IRQ.DONE", 1));
      note("test_abort_place_calls", $sformatf("%s alone: %0d cycles", followers[i].name, record.cycles));
    end
  endtask

  // Runs the job to its record with the port watched and returns its spells
  task automatic spell_reference(input string what, input job_t job, input bit cut, output port_event_t reference[$],
                                 output spell_t spells[$]);
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    job_t jobs[$];
    record_t record;
    int unsigned beats[$];

    watchdog.set_budget(5_000_000, {what, " reference"});
    jobs.push_back(job);
    restart_ring(jobs, both);
    spell_watch_start();
    doorbell();
    if (cut) spell_cut(job, record);
    else finish_job(job, 4_000_000, record);
    wait_memory_idle(20_000);
    spell_watch_stop();
    reference = port_events;
    beats = spell_beats;
    if (cut) begin
      wait_status("STATUS.HALTED", 1, 20_000);
      service_irq(host.field_value("IRQ.ERROR", 1));
      drop_ring_and_clear();
    end else begin
      service_irq(0);
    end
    note("test_abort_place_calls", $sformatf("%s: %0d cycles from doorbell to record, %0d port events", what,
                                             record.cycles, reference.size()));
    spell_find(job, reference, beats, spells);
    foreach (spells[i])
      note("test_abort_place_calls", $sformatf("%s, %s: no read from cycle %0d to %0d (%0d cycles)", what,
                                               spell_name(spells[i]), spells[i].low, spells[i].high,
                                               spells[i].high - spells[i].low));
  endtask

  // Ends a reference run with an abort once the job reads an input limb, which comes after the
  // placement of its first call
  task automatic spell_cut(input job_t job, output record_t record);
    longint unsigned header = snk_model_addr(job.handle, "ct_in");
    longint unsigned high = header + ciphertext_bytes(header);
    bit seen = 0;
    for (int waited = 0; waited < 2_000_000 && !seen; waited++) begin
      @(posedge clk_free);
      seen = m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1 && m_axi_araddr > header && m_axi_araddr < high;
    end
    if (!seen) fail("test_abort_place_calls", "the reference run read no input limb");
    host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT"));
    expect_record(job.tag, constant("ERR_ABORT"), SpellStopLimit, record);
  endtask

  // Engine reset out of a hang, so that the sweep goes on
  task automatic spell_recover(input string where, inout spell_tally_t tally);
    fail("test_abort_place_calls", $sformatf("%s: hang", where));
    diagnose("test_abort_place_calls");
    tally.hangs++;
    watch_stop();
    abort_ntt_restart(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
  endtask

  // One point: the abort accepted in the aimed cycle of the reference run, then the handler at
  // once (ERROR interrupt, STATUS, the follower's ring entry, RING_TAIL, ENABLE|CLEAR_ERROR), and
  // the follower must complete NONE and bit-exact
  task automatic spell_point(input string what, input job_t stopped, input spell_follower_t follower,
                             input port_event_t reference[$], input spell_t spell, input longint unsigned target,
                             inout spell_tally_t tally);
    int unsigned both = host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1);
    int unsigned abort_value = constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT");
    int unsigned clear_value = constant_field("CTRL.ENABLE") | constant_field("CTRL.CLEAR_ERROR");
    longint unsigned follower_limit = 4 * follower.cycles + 20_000;
    string where = $sformatf("%s point %0d", what, tally.points);
    string landing;
    string outcome;
    job_t jobs[$];
    record_t record;
    longint accept;
    bit arrived;
    bit clean;

    watchdog.set_budget(target + SpellStopLimit + follower_limit + 4 * DrainCycles + 200_000, where);
    tally.points++;
    jobs.push_back(stopped);
    restart_ring(jobs, both);
    spell_prepare(follower.job);
    watch_start();
    aim_write(reference, longint'(target), "CTRL", abort_value);
    doorbell();

    wait_record_within(SpellStopLimit + target, arrived);
    if (!arrived) begin
      spell_recover($sformatf("%s: no record of the stopped job", where), tally);
      return;
    end
    wait_record(record, 1);
    if (record.tag != stopped.tag || record.status != constant("ERR_ABORT") || record.level != 0 ||
        record.scale != 0) begin
      fail("test_abort_place_calls", $sformatf("%s: stopped job %s, expected tag %h with ABORT", where,
                                               record_text(record), stopped.tag));
      tally.wrong_codes++;
    end

    // Handler
    wait_irq(2_000);
    if (irq !== 1'b1) begin
      spell_recover($sformatf("%s: no interrupt after the abort", where), tally);
      return;
    end
    expect_halted(constant("ERR_ABORT"));
    post_job(follower.job);
    doorbell();
    host.write_reg("CTRL", clear_value);

    // Where the abort landed
    accept = fire_done ? aimed_accept(reference) : -1;
    landing = $sformatf("abort taken at cycle %0d (%0d into the spell)", accept, accept - longint'(spell.low));
    if (!fire_done || accept <= longint'(spell.low) || accept >= longint'(spell.high)) begin
      fail("test_abort_place_calls", $sformatf("%s: %s, outside the %s spell from %0d to %0d", where, landing,
                                               spell_name(spell), spell.low, spell.high));
      tally.outside++;
    end

    // The follower
    wait_record_within(follower_limit, arrived);
    if (!arrived) begin
      spell_recover($sformatf("%s: %s after the abort in the %s spell did not complete within %0d cycles", where,
                              follower.name, spell_name(spell), follower_limit), tally);
      return;
    end
    wait_record(record, 1);
    outcome = record_text(record);
    if (record.tag != follower.job.tag || record.status != constant("ERR_NONE")) begin
      fail("test_abort_place_calls", $sformatf("%s: %s %s, expected tag %h with NONE", where, follower.name,
                                               outcome, follower.job.tag));
      tally.wrong_codes++;
      wait_status("STATUS.HALTED", 1, 20_000);
      service_irq(both);
      drop_ring_and_clear();
    end else begin
      clean = record.level == snk_model_expect_level(follower.job.handle) &&
          record.scale == longint'(snk_model_expect_scale(follower.job.handle));
      if (!clean)
        fail("test_abort_place_calls", $sformatf("%s: %s level %0d scale %h, model level %0d scale %h", where,
                                                 follower.name, record.level, record.scale,
                                                 snk_model_expect_level(follower.job.handle),
                                                 snk_model_expect_scale(follower.job.handle)));
      if (!check_outputs(follower.job)) clean = 0;
      if (!clean) tally.mismatches++;
      outcome = clean ? "NONE, bit-exact" : "NONE, differs from the model";
      service_irq(both);
    end
    watch_stop();
    note("test_abort_place_calls", $sformatf("%s: %s spell %0d to %0d, %s; %s after it: %s", where, spell_name(spell),
                                             spell.low, spell.high, landing, follower.name, outcome));
  endtask

  function automatic void spell_report(input string what, input spell_tally_t tally);
    note("test_abort_place_calls", $sformatf(
         "%s: %0d points, %0d outside their spell, %0d hangs, %0d wrong codes, %0d mismatches", what, tally.points,
         tally.outside, tally.hangs, tally.wrong_codes, tally.mismatches));
    if (tally.points == 0) fail("test_abort_place_calls", $sformatf("%s: no point was swept", what));
  endfunction

  // Runs the reference, then every point of the chosen spells (call -2 for all of them), the
  // followers taken in turn
  task automatic spell_sweep(input string what, input int handle, input job_t job, input bit cut, input int call,
                             input int unsigned step, input int unsigned most, input spell_follower_t followers[$],
                             output spell_t spells[$]);
    spell_tally_t tally = '{default: 0};
    port_event_t reference[$];
    longint unsigned targets[$];
    int point = 0;

    spell_reference(what, job, cut, reference, spells);
    foreach (spells[s]) begin
      if (call > -2 && spells[s].call != call) continue;
      spell_targets(spells[s], spell_count(spells[s], step, most), targets);
      foreach (targets[t]) begin
        spell_point(what, job, followers[point % followers.size()], reference, spells[s], targets[t], tally);
        point++;
      end
    end
    spell_report(what, tally);
    snk_model_free(handle);
  endtask

  // A 3x3 layer whose kernel call runs streamed with J_max 4 or more, so that its placement
  // walk tries every J up to one past it. Only the job's setup and that call are swept, and the
  // reference run is cut short once the call loads its input. On the reduced build 16 groups of
  // one channel (R = 9, O = 16) run in two groups of rotations with J_max 7. On the full build
  // 8 groups of four channels with dnum 4 at level 3 have F = 16 keys and blocks, so the call
  // goes straight to the streamed placement, with J_max 4.
  task automatic spell_wide_part(input spell_follower_t followers[$]);
    spell_t spells[$];
    job_t layer;
    int handle = new_case(seed_value * 83 + 1);

    if (RandomSpadSlots < 128) setup_conv(handle, 12, 2, 2, 2, 16, 32, 4, 16, 1, 3, 2, 0);
    else setup_conv(handle, 12, 3, 1, 4, 16, 16, 2, 32, 1, 3, 2, 0);
    case_set(handle, "irq", 0);
    case_set(handle, "tag", 32'hab1a_0001);
    if (!load_case(handle, CaseBase, layer)) return;
    expect_streamed(handle, "wide layer");
    spell_sweep("wide layer", handle, layer, 1, -2, 8, 40, followers, spells);
    if (spells.size() < 2) fail("test_abort_place_calls", "wide layer: the kernel call's spell was not found");
  endtask

  // A 1x1 layer from 32x32x1 to 16x16x1 at level 2 in a context of 32 limbs, 13 special primes
  // and dnum 1. The kernel and the rescale run streamed without keys, the placement resident, and
  // the replication streamed with its key after the resident and both spilled tries fail. Its
  // points therefore run no key switch, which only the reference run pays for.
  localparam int unsigned LayerSpells = 5;

  task automatic spell_layer_part(input spell_follower_t followers[$]);
    spell_t spells[$];
    job_t layer;
    int handle = new_case(seed_value * 83 + 2);

    setup_conv(handle, 12, 31, 13, 1, 32, 32, 1, 1, 1, 1, 2, 0);
    case_set(handle, "level", 2);
    case_set(handle, "irq", 0);
    case_set(handle, "tag", 32'hab1a_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, layer)) return;
    expect_streamed(handle, "layer");
    spell_sweep("layer", handle, layer, 0, -2, 32, 8, followers, spells);
    if (spells.size() != LayerSpells)
      fail("test_abort_place_calls", $sformatf("layer: %0d spells found, not %0d, so the calls were not told apart",
                                               spells.size(), LayerSpells));
  endtask

  // The streamed MUL of the pre-pass abort: one digit of 25 limbs and 13 special primes fit
  // neither resident nor spilled. Its call's spell is swept.
  task automatic spell_mul_part(input spell_follower_t followers[$]);
    spell_t spells[$];
    job_t product;
    int handle = new_case(seed_value * 83 + 3);

    setup_mul(handle, 12, 24, 13, 1, 1, -1, 0, 1);
    case_set(handle, "ws_size", -2);
    case_set(handle, "irq", 0);
    case_set(handle, "tag", 32'hab1a_0003);
    if (!load_case(handle, CaseBase + 2 * CaseSpacing, product)) return;
    expect_placement(product, "streamed MUL", 1);
    spell_sweep("MUL", handle, product, 0, 0, 16, 16, followers, spells);
    if (spells.size() < 2) fail("test_abort_place_calls", "MUL: the call's spell was not found");
  endtask

  // The layer calls and the MUL run streamed at N = 2^12 on the reduced build only, so the full
  // build sweeps its wide layer alone
  task automatic test_abort_place_calls();
    spell_follower_t followers[$];
    spell_follower_t layer_followers[$];
    spell_follower_t mul_followers[$];
    bit reduced = RandomSpadSlots < 128;
    int handle;

    watchdog.set_budget(10_000_000, "abort_place_calls setup");
    mem.set_latency(1, 1);
    mem.set_stalls(0, 0, 0, 0, 0);
    calibrate_fire();

    // A resident ROTSUM of one limb, rotation by 0 and ws_size 0, with its output 37 beats past
    // its input, so that a streamed placement of it would copy the input to a workspace it lacks
    handle = new_case(seed_value * 83 + 4);
    setup_rotsum(handle, 0, 1, 1, 1, 1);
    case_set(handle, "rot0", 0);
    case_set(handle, "ws_size", 0);
    case_set(handle, "out_shift", 37 * 64);
    case_set(handle, "tag", 32'hab1a_0004);
    if (!spell_add_follower("ROTSUM", handle, CaseBase + 3 * CaseSpacing, followers)) return;

    // A 1x1 layer from 32x64x1 to 32x64x1 on three limbs, whose four calls run resident and
    // without keys
    handle = new_case(seed_value * 83 + 5);
    setup_conv(handle, 12, 2, 1, 1, 32, 64, 1, 1, 1, 1, 1, 0);
    case_set(handle, "tag", 32'hab1a_0005);
    if (!spell_add_follower("small layer", handle, CaseBase + 4 * CaseSpacing, followers)) return;

    // A resident MUL on one limb with ws_size 0
    if (reduced) begin
      handle = new_case(seed_value * 83 + 6);
      setup_mul(handle, 12, 0, 1, 1, -1, -1, 0, 0);
      case_set(handle, "ws_size", 0);
      case_set(handle, "tag", 32'hab1a_0006);
      if (!spell_add_follower("small MUL", handle, CaseBase + 5 * CaseSpacing, followers)) return;
    end

    // The small layer runs as long as 13 to 17 ROTSUMs, so it follows one point in four
    spell_follower_runs(followers);
    layer_followers = '{followers[0], followers[0], followers[0], followers[1]};
    spell_wide_part(layer_followers);
    if (reduced) begin
      mul_followers = '{followers[0], followers[2]};
      spell_layer_part(layer_followers);
      spell_mul_part(mul_followers);
    end
    set_enable(0);
    foreach (followers[i]) snk_model_free(followers[i].job.handle);
  endtask
