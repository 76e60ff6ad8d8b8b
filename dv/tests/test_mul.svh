// Ciphertext multiplication: products, squares, levels, errors, placements, stops and targets

  // Loose on purpose: the limbs already match the model, so the decode only has to catch the
  // two agreeing on a wrong product
  localparam real MulLooseBound = 2.0 ** -10;

  function automatic void setup_mul(input int handle, input int unsigned log_n, input int unsigned top,
                                    input int unsigned special, input int unsigned dnum, input int level,
                                    input int level_b, input bit square, input bit rescale);
    case_set(handle, "op", int'(DescOpMul));
    case_set(handle, "log_n", log_n);
    case_set(handle, "top", top);
    case_set(handle, "special", special);
    case_set(handle, "dnum", dnum);
    if (level >= 0) case_set(handle, "level", level);
    if (level_b >= 0) case_set(handle, "level_b", level_b);
    case_set(handle, "square", square);
    case_set(handle, "rescale", rescale);
  endfunction

  function automatic string mul_text(input int unsigned top, input int unsigned special,
                                     input int unsigned dnum, input int level, input int level_b,
                                     input bit square, input bit rescale);
    string kind = "MUL";
    string levels = $sformatf("level %0d", level < 0 ? top : level);
    string flag = "without RESCALE";
    if (square) kind = "square";
    if (!square && level_b >= 0) levels = {levels, $sformatf(" and %0d", level_b)};
    if (rescale) flag = "with RESCALE";
    return $sformatf("%s L %0d, %s, %0d special, dnum %0d, %s", kind, top, levels, special, dnum, flag);
  endfunction

  // The decoded product means something only while the output's modulus holds its scale
  function automatic bit product_decodes(input job_t job);
    int unsigned level = snk_model_expect_level(job.handle);
    longint unsigned scale = snk_model_expect_scale(job.handle);
    return 36 * (level + 1) >= (scale >> 32) + 24;
  endfunction

  // The job's record in the ring says NONE
  function automatic bit completed(input job_t job);
    longint unsigned record = RecordBase + 64 * job.ring_index;
    return snk_tb_mem_byte(record + constant("REC_VALID")) == 1 &&
        snk_tb_mem_byte(record + constant("REC_STATUS")) == constant("ERR_NONE");
  endfunction

  // An output written over A or B keeps the input, so only the others are poisoned
  function automatic void poison_mul(input job_t job);
    longint unsigned start = output_addr(job, 0);
    longint unsigned finish = start + snk_model_output_size(job.handle);
    string inputs[2] = '{"ct_in", "ct_b"};
    bit meets = 0;
    foreach (inputs[i]) begin
      longint unsigned base = snk_model_addr(job.handle, inputs[i]);
      if (job.op == DescOpMul && start < base + ciphertext_bytes(base) && finish > base) meets = 1;
    end
    if (!meets) poison_outputs(job);
  endfunction

  // Jobs in one ring, each bit-exact with the model and its decoded product near float64
  task automatic run_mul_jobs(input string where, input job_t jobs[$], input bit decode[$],
                              input longint unsigned limit);
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    foreach (jobs[i]) poison_mul(jobs[i]);
    foreach (jobs[i]) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    finish_jobs(jobs, limit);
    foreach (jobs[i])
      if (decode[i] && completed(jobs[i]) && product_decodes(jobs[i])) check_decoded(jobs[i], where, MulLooseBound);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
  endtask

  function automatic bit add_mul(input string where, input int unsigned seed, input int unsigned tag,
                                 input int unsigned top, input int unsigned special,
                                 input int unsigned dnum, input int level, input int level_b,
                                 input bit square, input bit rescale, input int unsigned slot,
                                 inout job_t jobs[$], inout bit decode[$]);
    job_t job;
    int handle = new_case(seed);
    setup_mul(handle, 12, top, special, dnum, level, level_b, square, rescale);
    case_set(handle, "tag", tag);
    note(where, $sformatf("job %0d: %s", jobs.size(), mul_text(top, special, dnum, level, level_b, square,
                                                              rescale)));
    if (!load_case(handle, CaseBase + slot * CaseSpacing, job)) return 0;
    jobs.push_back(job);
    decode.push_back(1);
    return 1;
  endfunction

  // Products and squares at N = 2^12, with and without RESCALE, on 5 limbs in two digits of 3
  // and 2, and products written over either input
  task automatic test_mul();
    job_t jobs[$];
    bit decode[$];
    int unsigned job_count = 6;

    // The Verilator rows take the first three jobs alone (+MUL_JOBS=3), to stay short
    void'($value$plusargs("MUL_JOBS=%d", job_count));
    if (job_count < 1 || job_count > 6) begin
      fail("test_mul", $sformatf("MUL_JOBS must be 1 to 6, not %0d", job_count));
      return;
    end
    watchdog.set_budget(4_000_000, "mul");
    mem.set_latency(random.range(20, 120), random.range(10, 60));
    mem.set_stalls(random.range(0, 30), random.range(0, 30), random.range(0, 30), random.range(0, 30),
                   random.range(0, 30));
    if (!add_mul("test_mul", seed_value * 7 + 1, 32'h3a00_0001, 4, 3, 2, -1, -1, 0, 1, 0, jobs, decode)) return;
    if (!add_mul("test_mul", seed_value * 7 + 2, 32'h3a00_0002, 4, 3, 2, -1, -1, 0, 0, 1, jobs, decode)) return;
    if (!add_mul("test_mul", seed_value * 7 + 3, 32'h3a00_0003, 4, 3, 2, -1, -1, 1, 1, 2, jobs, decode)) return;
    if (!add_mul("test_mul", seed_value * 7 + 4, 32'h3a00_0004, 4, 3, 2, -1, -1, 1, 0, 3, jobs, decode)) return;

    // The product written over A, and over B, which lies after A
    for (int i = 0; i < 2; i++) begin
      job_t job;
      int handle = new_case(seed_value * 7 + 5 + i);
      setup_mul(handle, 12, 4, 3, 2, -1, -1, 0, 1);
      case_set(handle, "out_shift", i * (64 + 2 * 5 * (1 << 12) * 9 / 2));
      case_set(handle, "tag", 32'h3a00_0005 + i);
      note("test_mul", $sformatf("job %0d: MUL L 4, level 4, 3 special, dnum 2, with RESCALE, output over %s",
                                 jobs.size(), i ? "B" : "A"));
      if (!load_case(handle, CaseBase + (4 + i) * CaseSpacing, job)) return;
      if (snk_model_addr(handle, "ct_out") != snk_model_addr(handle, i ? "ct_b" : "ct_in"))
        fail("test_mul", $sformatf("the model does not place the output over %s", i ? "B" : "A"));
      jobs.push_back(job);
      decode.push_back(1);
    end
    while (jobs.size() > job_count) begin
      snk_model_free(jobs[jobs.size() - 1].handle);
      void'(jobs.pop_back());
      void'(decode.pop_back());
    end
    run_mul_jobs("test_mul", jobs, decode, 1_500_000);
  endtask

  // Inputs at different levels both ways, final digits of one limb, level 0 without RESCALE,
  // and a scale sum that wraps in its 48 bits
  task automatic test_mul_levels();
    job_t jobs[$];
    bit decode[$];
    job_t job;
    int handle;
    longint unsigned scale_a = 64'h8014_0000_0000 + random.next();
    longint unsigned scale_b = 64'h8014_0000_0000 + random.next();

    watchdog.set_budget(4_000_000, "mul_levels");
    mem.set_latency(random.range(20, 120), random.range(10, 60));
    mem.set_stalls(random.range(0, 20), random.range(0, 20), random.range(0, 20), random.range(0, 20),
                   random.range(0, 20));

    // A below B, then B below A; at level 3 (4 limbs in digits of 3) the final digit holds one
    if (!add_mul("test_mul_levels", seed_value * 11 + 1, 32'h3b00_0001, 5, 2, 2, 3, 5, 0, 1, 0, jobs, decode))
      return;
    if (!add_mul("test_mul_levels", seed_value * 11 + 2, 32'h3b00_0002, 5, 2, 2, 5, 1, 0, 0, 1, jobs, decode))
      return;

    // 7 limbs in digits of 3, 3 and 1, and a square on 7 of 8 limbs in four digits of 2, 2, 2 and 1
    if (!add_mul("test_mul_levels", seed_value * 11 + 3, 32'h3b00_0003, 6, 3, 3, -1, -1, 0, 1, 2, jobs, decode))
      return;
    if (!add_mul("test_mul_levels", seed_value * 11 + 4, 32'h3b00_0004, 7, 4, 4, 6, -1, 1, 1, 3, jobs, decode))
      return;

    // Level 0 runs without RESCALE; its product at twice the scale does not decode on one limb
    if (!add_mul("test_mul_levels", seed_value * 11 + 5, 32'h3b00_0005, 3, 2, 2, 0, 0, 0, 0, 4, jobs, decode))
      return;
    if (!add_mul("test_mul_levels", seed_value * 11 + 6, 32'h3b00_0006, 3, 2, 2, 2, 0, 0, 0, 5, jobs, decode))
      return;

    // Header scales whose sum passes 2^48 by about 40 in log2, so it stays above the rescale's
    // log2 q once wrapped: the record and header take it modulo 2^48
    handle = new_case(seed_value * 11 + 7);
    setup_mul(handle, 12, 3, 2, 2, -1, -1, 0, 1);
    case_set(handle, "header_scale_a", longint'(scale_a));
    case_set(handle, "header_scale_b", longint'(scale_b));
    case_set(handle, "tag", 32'h3b00_0007);
    note("test_mul_levels", $sformatf("job %0d: MUL with header scales %h and %h, RESCALE", jobs.size(),
                                      scale_a, scale_b));
    if (!load_case(handle, CaseBase + 6 * CaseSpacing, job)) return;
    if (snk_model_expect_scale(handle) >= scale_a + scale_b - (longint'(1) << 48))
      fail("test_mul_levels", $sformatf("the model gives scale %h for header scales %h and %h, which do not wrap",
                                        snk_model_expect_scale(handle), scale_a, scale_b));
    jobs.push_back(job);
    decode.push_back(0);
    run_mul_jobs("test_mul_levels", jobs, decode, 1_500_000);
  endtask

  // Runs a job that must fail before it writes any output, and checks the record, the posted
  // code and the poisoned output header
  task automatic expect_mul_stop(input string what, input job_t job, input snk_desc desc,
                                 input int unsigned code);
    record_t record;
    int unsigned pending = host.field_value("IRQ.ERROR", 1);
    if ((desc.get("DESC_FLAGS", 1) & constant("FLAG_IRQ")) != 0) pending |= host.field_value("IRQ.DONE", 1);
    poison_outputs(job);
    void'(post(desc));
    doorbell();
    expect_record(desc.get("DESC_TAG", 4), code, 1_500_000, record);
    expect_quiet("test_mul_errors");
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(code);
    wait_irq(200);
    service_irq(pending);
    clear_error();
    for (int i = 0; i < 64; i++) begin
      if (snk_tb_mem_byte(output_addr(job, 0) + i) != 8'hff) begin
        fail("test_mul_errors", $sformatf("%s: the output header was written", what));
        break;
      end
    end
    note("test_mul_errors", $sformatf("%s: %s", what, record_text(record)));
  endtask

  // A case that the model itself expects to fail with the given code
  task automatic expect_model_stop(input string what, input int handle, input int unsigned slot,
                                   input int unsigned code);
    job_t job;
    snk_desc desc = new();
    if (!load_case(handle, CaseBase + slot * CaseSpacing, job)) return;
    if (snk_model_expect_status(handle) != code)
      fail("test_mul_errors", $sformatf("%s: the model expects status %0d, not %0d", what,
                                        snk_model_expect_status(handle), code));
    desc.load(job.desc);
    expect_mul_stop(what, job, desc, code);
    snk_model_free(handle);
  endtask

  // A rotation sum by 0 and by a drawn amount, with a RELIN mark where none belongs
  task automatic rotsum_mark(input string what, input string mark, input int entry, input int unsigned seed,
                             input int unsigned tag, input int unsigned slot);
    int handle = new_case(seed);
    int unsigned slots = (1 << 12) / 2;
    setup_rotsum(handle, 3, 2, 2, 2, 1);
    case_set(handle, "rot0", 0);
    case_set(handle, "rot1", random.range(1, slots - 1));
    case_set(handle, mark, entry);
    case_set(handle, "tag", tag);
    expect_model_stop(what, handle, slot, constant("ERR_KEYDIR"));
  endtask

  // DESC for a flag, a geometry byte and the mask field; LEVEL; KEYDIR for every RELIN case
  task automatic test_mul_errors();
    job_t job;
    snk_desc desc;
    int handle;
    int unsigned geometry_byte;
    int unsigned entry;
    longint unsigned keydir;
    longint unsigned key;
    longint unsigned key_bytes;
    record_t record;
    job_t jobs[$];

    watchdog.set_budget(4_000_000, "mul_errors");
    mem.set_latency(random.range(20, 80), random.range(10, 40));
    ring_setup(16);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // The command unit refuses the descriptor before anything is read
    handle = new_case(seed_value * 17 + 1);
    setup_mul(handle, 12, 3, 2, 2, -1, -1, 0, 1);
    case_set(handle, "tag", 32'h3c00_0000);
    if (!load_case(handle, CaseBase, job)) return;
    desc = new();
    desc.load(job.desc);
    desc.set("DESC_FLAGS", desc.get("DESC_FLAGS", 1) | (random.chance(50) ? constant("FLAG_DEPTHWISE") : 8'h08), 1);
    desc.set("DESC_TAG", 32'h3c00_0001, 4);
    expect_mul_stop("flag other than IRQ and RESCALE", job, desc, constant("ERR_DESC"));
    desc.load(job.desc);
    geometry_byte = random.range(8, 23);
    desc.bytes[geometry_byte] = byte'(random.range(1, 255));
    desc.set("DESC_TAG", 32'h3c00_0002, 4);
    expect_mul_stop($sformatf("geometry byte %0d set to %0d", geometry_byte, desc.bytes[geometry_byte]), job,
                    desc, constant("ERR_DESC"));
    desc.load(job.desc);
    desc.set_address("DESC_MASK", CaseBase + 64 * random.range(1, 1024));
    desc.set("DESC_TAG", 32'h3c00_0003, 4);
    expect_mul_stop("mask field nonzero", job, desc, constant("ERR_DESC"));
    snk_model_free(handle);

    // A RESCALE with no level left, from A and from B
    handle = new_case(seed_value * 17 + 2);
    setup_mul(handle, 12, 3, 2, 2, 0, -1, 0, 1);
    case_set(handle, "tag", 32'h3c00_0004);
    expect_model_stop("RESCALE at level 0", handle, 1, constant("ERR_LEVEL"));
    handle = new_case(seed_value * 17 + 3);
    setup_mul(handle, 12, 3, 2, 2, 3, 0, 0, 1);
    case_set(handle, "tag", 32'h3c00_0005);
    expect_model_stop("RESCALE with B at level 0", handle, 2, constant("ERR_LEVEL"));

    // The relinearization key's marks removed from the entry and from the key header
    handle = new_case(seed_value * 17 + 4);
    setup_mul(handle, 12, 3, 2, 2, -1, -1, 0, 1);
    case_set(handle, "mark_entry", 0);
    case_set(handle, "tag", 32'h3c00_0006);
    expect_model_stop("MUL entry with RELIN clear", handle, 3, constant("ERR_KEYDIR"));
    handle = new_case(seed_value * 17 + 5);
    setup_mul(handle, 12, 3, 2, 2, -1, -1, 1, 0);
    case_set(handle, "mark_key", 0);
    case_set(handle, "tag", 32'h3c00_0007);
    expect_model_stop("MUL key header with RELIN clear", handle, 4, constant("ERR_KEYDIR"));
    handle = new_case(seed_value * 17 + 6);
    setup_mul(handle, 12, 3, 2, 2, -1, -1, 0, 0);
    case_set(handle, "bad_keydir", 0);
    case_set(handle, "tag", 32'h3c00_0008);
    expect_model_stop("MUL key header with another Galois element", handle, 5, constant("ERR_KEYDIR"));

    // The entry itself names another element, with RELIN still set
    handle = new_case(seed_value * 17 + 7);
    setup_mul(handle, 12, 3, 2, 2, -1, -1, 0, 1);
    case_set(handle, "tag", 32'h3c00_0009);
    if (!load_case(handle, CaseBase + 6 * CaseSpacing, job)) return;
    if (snk_model_expect_keydir(handle, 0) != int'(constant("ERR_KEYDIR")))
      fail("test_mul_errors", $sformatf("the model expects code %0d for a bad MUL entry, not KEYDIR",
                                        snk_model_expect_keydir(handle, 0)));
    keydir = snk_model_addr(handle, "keydir");
    key = relin_key(job, key_bytes);
    if (mem_read32(keydir + KeydirGalois / 8) != 1 || (snk_tb_mem_byte(keydir + KeydirFlagRelin / 8) & 1) != 1 ||
        mem_read32(key + KeyGalois / 8) != 1 || (snk_tb_mem_byte(key + KeyFlagRelin / 8) & 1) != 1)
      fail("test_mul_errors", "the model's MUL entry or key header lacks g = 1 or the RELIN mark");
    mem_write32(keydir, 2 * random.range(1, (1 << 12) - 1) + 1);
    desc = new();
    desc.load(job.desc);
    expect_mul_stop($sformatf("MUL entry with g = %0d", mem_read32(keydir)), job, desc, constant("ERR_KEYDIR"));
    mem_write32(keydir, 1);

    // A rotation sum meets a RELIN mark on its keyed entry and on that entry's key header
    entry = random.range(0, 1);
    rotsum_mark($sformatf("ROTSUM entry %0d with RELIN set", entry), "mark_entry", entry, seed_value * 17 + 8,
                32'h3c00_000a, 7);
    rotsum_mark("ROTSUM key header of entry 1 with RELIN set", "mark_key", 1, seed_value * 17 + 9, 32'h3c00_000b, 8);

    // The restored MUL then runs bit-exact, with the flag bits that have no meaning set in its
    // entry and its key header
    mem_write32(keydir + KeydirFlags / 8, mem_read32(keydir + KeydirFlags / 8) | (random.range(1, 32'h7fff_ffff) << 1));
    snk_tb_mem_put_byte(key + KeyFlags / 8, snk_tb_mem_byte(key + KeyFlags / 8) | (random.range(1, 127) << 1));
    note("test_mul_errors", $sformatf("entry flags %h, key header flags %h", mem_read32(keydir + KeydirFlags / 8),
                                      snk_tb_mem_byte(key + KeyFlags / 8)));
    poison_outputs(job);
    post_job(job);
    jobs.push_back(job);
    doorbell();
    finish_jobs(jobs, 1_500_000);
    if (completed(job)) check_decoded(job, "test_mul_errors", MulLooseBound);
    snk_model_free(job.handle);
  endtask

  // Placement of a MUL: the model's streamed count, and whether the call took workspace
  function automatic void expect_placement(input job_t job, input string what, input bit streamed);
    int calls = snk_model_streamed_calls(job.handle);
    longint unsigned bytes = workspace_size(job);
    note("tb", $sformatf("%s: %0d calls streamed, workspace %0d bytes, the model expects status %0d", what,
                         calls, bytes, snk_model_expect_status(job.handle)));
    if (streamed && calls < 1)
      fail("tb", $sformatf("%s: the model does not stream the call, so the case is not reached", what));
    if (!streamed && (calls != 0 || bytes == 0))
      fail("tb", $sformatf("%s: the model does not place the call spilled, so the case is not reached", what));
  endfunction

  // A MUL that fits only spilled and one that runs streamed, each with exactly its workspace and
  // then one beat less. The full build has room at N = 2^12 for every limb, so it takes both at
  // N = 2^16, where 32 slots hold few limbs.
  task automatic test_mul_capacity();
    job_t jobs[$];
    job_t job;
    int handle;
    bit full = RandomSpadSlots >= 128;
    int unsigned log_n = full ? 16 : 12;
    int unsigned tops[2];
    int unsigned specials[2];
    int unsigned dnums[2];
    int workspaces[2] = '{-2, -3};
    int unsigned codes[2];

    if (full) begin
      require_log_n(16);
      tops = '{1, 1};
      specials = '{1, 2};
      dnums = '{1, 2};
    end else begin
      tops = '{7, 11};
      specials = '{4, 6};
      dnums = '{2, 2};
    end
    codes[0] = constant("ERR_NONE");
    codes[1] = constant("ERR_CAPACITY");
    watchdog.set_budget(full ? 12_000_000 : 20_000_000, "mul_capacity");
    stream_memory();
    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);
    for (int placement = 0; placement < 2; placement++) begin
      foreach (workspaces[i]) begin
        string what = $sformatf("%s MUL at N = 2^%0d, L %0d, %0d special, dnum %0d, %s",
                                placement ? "streamed" : "spilled", log_n, tops[placement],
                                specials[placement], dnums[placement], workspace_text(workspaces[i]));
        handle = new_case(seed_value * 19 + 2 * placement + i);
        setup_mul(handle, log_n, tops[placement], specials[placement], dnums[placement], -1, -1, 0, 1);
        case_set(handle, "ws_size", workspaces[i]);
        case_set(handle, "tag", 32'h3d00_0001 + 16 * placement + i);
        if (!load_case(handle, CaseBase + (2 * placement + i) * CaseSpacing, job)) return;
        if (i == 0) expect_placement(job, what, placement);
        if (snk_model_expect_status(handle) != codes[i])
          fail("tb", $sformatf("%s: the model expects status %0d, not %0d", what,
                               snk_model_expect_status(handle), codes[i]));
        jobs.delete();
        poison_outputs(job);
        post_job(job);
        jobs.push_back(job);
        doorbell();
        finish_jobs(jobs, full ? 10_000_000 : 18_000_000);
        if (i == 0 && completed(job)) check_decoded(job, "test_mul_capacity", MulLooseBound);
        snk_model_free(handle);
      end
    end
    if (!full) mul_streamed_shapes();
  endtask

  // Streamed MULs on the fewest limbs, each with exactly its workspace: a square, A below B and
  // B below A, all with RESCALE on two limbs, and one without RESCALE on one limb. One digit of
  // 25 limbs puts 25 slots of c1 in coefficient form into the spilled placement, and k = 13 or
  // 18 fills the resident one, so neither fits in 64 slots.
  task automatic mul_streamed_shapes();
    job_t jobs[$];
    job_t job;
    int handle;
    int unsigned specials[4] = '{13, 13, 13, 18};
    int levels[4] = '{1, 1, 2, 0};
    int levels_b[4] = '{-1, 2, 1, 0};
    bit squares[4] = '{1, 0, 0, 0};
    bit rescales[4] = '{1, 1, 1, 0};

    watchdog.set_budget(8_000_000, "mul_capacity shapes");
    foreach (specials[i]) begin
      string what = $sformatf("streamed %s", mul_text(24, specials[i], 1, levels[i], levels_b[i], squares[i],
                                                      rescales[i]));
      handle = new_case(seed_value * 19 + 4 + i);
      setup_mul(handle, 12, 24, specials[i], 1, levels[i], levels_b[i], squares[i], rescales[i]);
      case_set(handle, "ws_size", -2);
      case_set(handle, "tag", 32'h3d00_0021 + i);
      if (!load_case(handle, CaseBase + (4 + i) * CaseSpacing, job)) return;
      expect_placement(job, what, 1);
      if (snk_model_expect_status(handle) != constant("ERR_NONE"))
        fail("tb", $sformatf("%s: the model expects status %0d, not NONE", what, snk_model_expect_status(handle)));
      jobs.delete();
      poison_outputs(job);
      post_job(job);
      jobs.push_back(job);
      doorbell();
      finish_jobs(jobs, 3_000_000);
      if (completed(job) && product_decodes(job)) check_decoded(job, "test_mul_capacity", MulLooseBound);
      snk_model_free(handle);
    end
  endtask

  // 32 limbs at N = 2^12 (k = 12, dnum 3, RESCALE): resident on the full build, streamed on the
  // reduced one, where the specification's example needs 216 workspace limbs
  task automatic test_mul_all_limbs();
    job_t jobs[$];
    bit decode[$];
    job_t job;
    int handle;
    bit streams = RandomSpadSlots < 128;

    watchdog.set_budget(30_000_000, "mul_all_limbs");
    if (MAX_LIMBS < 32) begin
      fail("test_mul_all_limbs", $sformatf("the build stops at %0d limbs", MAX_LIMBS));
      return;
    end
    stream_memory();
    handle = new_case(seed_value * 23 + 1);
    setup_mul(handle, 12, 31, 12, 3, -1, -1, 0, 1);
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h3e00_0001);
    if (!load_case(handle, CaseBase, job)) return;
    if (streams) begin
      expect_placement(job, "MUL on 32 limbs", 1);
      if (workspace_size(job) != 3_981_312)
        fail("tb", $sformatf("the model gives %0d bytes of workspace, the worked case 3,981,312",
                             workspace_size(job)));
    end
    jobs.push_back(job);
    decode.push_back(1);
    run_mul_jobs("test_mul_all_limbs", jobs, decode, 28_000_000);
  endtask

  // A 1x1 layer on one 32x32 channel, which needs few rotations, and then a square of its
  // output in the same ring
  task automatic test_mul_conv_square();
    job_t jobs[$];
    bit decode[$];
    job_t job;
    int handle;
    int layer;

    watchdog.set_budget(6_000_000, "mul_conv_square");
    stream_memory();
    layer = new_case(seed_value * 29 + 1);
    setup_conv(layer, 12, 3, 2, 2, 32, 32, 1, 1, 1, 1, 1, 0);
    case_set(layer, "tag", 32'h3f00_0001);
    if (!load_case(layer, CaseBase, job)) return;
    jobs.push_back(job);
    decode.push_back(0);
    handle = new_case(seed_value * 29 + 2);
    case_set(handle, "op", int'(DescOpMul));
    case_set(handle, "after", layer);
    case_set(handle, "square", 1);
    case_set(handle, "rescale", 1);
    case_set(handle, "tag", 32'h3f00_0002);
    if (!load_case(handle, CaseBase + CaseSpacing, job)) return;
    if (snk_model_addr(handle, "ct_in") != snk_model_addr(layer, "ct_out") ||
        snk_model_addr(handle, "weight") != snk_model_addr(handle, "ct_in"))
      fail("test_mul_conv_square", "the square does not read the layer's output as both inputs");
    jobs.push_back(job);
    decode.push_back(1);
    run_mul_jobs("test_mul_conv_square", jobs, decode, 5_000_000);
  endtask

  // A MUL that runs long enough to meet its stop, then a small one that must run bit-exact after
  task automatic mul_stop_cases(input int unsigned seed, input int unsigned tag, output job_t jobs[2],
                                output bit loaded);
    int handle;
    loaded = 0;
    handle = new_case(seed);
    if (MAX_LOG_N >= 14) setup_mul(handle, 14, 11, 4, 3, -1, -1, 0, 1);
    else setup_mul(handle, 12, 4, 3, 2, -1, -1, 0, 1);
    case_set(handle, "tag", tag);
    if (!load_case(handle, CaseBase, jobs[0])) return;
    handle = new_case(seed + 1);
    setup_mul(handle, 12, 3, 2, 2, -1, -1, random.chance(50), 1);
    case_set(handle, "tag", tag + 1);
    loaded = load_case(handle, CaseBase + CaseSpacing, jobs[1]);
  endtask

  // Address and bytes of the relinearization key that a MUL's one directory entry names
  function automatic longint unsigned relin_key(input job_t job, output longint unsigned bytes);
    longint unsigned context_addr = job.context_addr;
    longint unsigned limb = (longint'(1) << snk_tb_mem_byte(context_addr + constant("CTX_LOG_N"))) * 9 / 2;
    longint unsigned limbs = snk_tb_mem_byte(context_addr + constant("CTX_TOP")) + 1 +
        snk_tb_mem_byte(context_addr + constant("CTX_SPECIAL"));
    bytes = 64 + 2 * snk_tb_mem_byte(context_addr + constant("CTX_DNUM")) * limbs * limb;
    return mem_read64(snk_model_addr(job.handle, "keydir") + constant("KEYDIR_KEY")) & 64'hff_ffff_ffff;
  endfunction

  // Abort while the relinearization key streams with at least 16 bursts in flight
  task automatic test_mul_abort();
    record_t record;
    job_t jobs[2];
    job_t rest[$];
    bit loaded;
    longint unsigned key;
    longint unsigned key_bytes;
    int unsigned key_bursts = 0;
    int unsigned wanted_bursts = random.range(4, 16);

    watchdog.set_budget(4_000_000, "mul_abort");
    mem.set_full_bandwidth(200);
    mul_stop_cases(seed_value * 31 + 1, 32'h3a50_0001, jobs, loaded);
    if (!loaded) return;
    key = relin_key(jobs[0], key_bytes);
    note("test_mul_abort", $sformatf("relinearization key at %h, %0d bytes", key, key_bytes));
    ring_setup(4);
    post_job(jobs[0]);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);
    doorbell();

    // Into the key stream past its header, then a deep read queue
    wait_status("STATUS.RUNNING", 1, 2000);
    for (int waited = 0; key_bursts < wanted_bursts; waited++) begin
      if (waited == 2_000_000) begin
        fail("test_mul_abort", "the relinearization key never streamed");
        diagnose("test_mul_abort");
        break;
      end
      @(posedge clk_free);
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1 && m_axi_araddr >= key + 64 &&
          m_axi_araddr < key + key_bytes)
        key_bursts++;
    end
    for (int waited = 0; mem.reads_outstanding < MaxReadBursts / 2; waited++) begin
      if (waited == 200_000) begin
        fail("test_mul_abort", "the read queue never filled halfway");
        diagnose("test_mul_abort");
        break;
      end
      @(posedge clk_free);
    end
    note("test_mul_abort", $sformatf("abort after %0d key bursts, with %0d reads and %0d writes outstanding",
                                     key_bursts, mem.reads_outstanding, mem.writes_outstanding));
    host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT"));
    expect_record(jobs[0].tag, constant("ERR_ABORT"), 20_000, record);
    expect_quiet("test_mul_abort");
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(constant("ERR_ABORT"));
    service_irq(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    clear_error();

    mem.set_latency(50, 25);
    poison_outputs(jobs[1]);
    post_job(jobs[1]);
    rest.push_back(jobs[1]);
    doorbell();
    finish_jobs(rest, 1_000_000);
    if (completed(jobs[1])) check_decoded(jobs[1], "test_mul_abort", MulLooseBound);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
    if (RandomSpadSlots < 128) mul_prepass_abort();
  endtask

  // Abort a streamed MUL while its pre-pass stores the tensor product, before any read of the
  // relinearization key, then run the same job again bit-exact. The build must stream the call
  // at N = 2^12, so only the reduced build takes this case.
  task automatic mul_prepass_abort();
    record_t record;
    job_t job;
    job_t rest[$];
    int handle;
    longint unsigned key;
    longint unsigned key_bytes;
    longint unsigned tensor;
    longint unsigned tensor_end;
    int unsigned stores = 0;
    int unsigned wanted_stores = random.range(1, 8);
    bit key_read = 0;

    watchdog.set_budget(4_000_000, "mul_abort pre-pass");
    handle = new_case(seed_value * 31 + 3);
    setup_mul(handle, 12, 24, 13, 1, 1, -1, 0, 1);
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h3a50_0003);
    if (!load_case(handle, CaseBase + 2 * CaseSpacing, job)) return;
    expect_placement(job, "MUL aborted in its pre-pass", 1);
    key = relin_key(job, key_bytes);

    // With exactly its workspace the tensor product takes the last 3n limbs (n = 2)
    tensor_end = snk_model_addr(handle, "ws") + workspace_size(job);
    tensor = tensor_end - 3 * 2 * (longint'(1) << 12) * 9 / 2;
    note("test_mul_abort", $sformatf("tensor product at %h to %h, relinearization key at %h", tensor, tensor_end,
                                     key));
    poison_outputs(job);
    post_job(job);
    doorbell();

    // A few store bursts into the tensor product, watching for key reads
    for (int waited = 0; stores < wanted_stores; waited++) begin
      if (waited == 2_000_000) begin
        fail("test_mul_abort", "the pre-pass never stored the tensor product");
        diagnose("test_mul_abort");
        break;
      end
      @(posedge clk_free);
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1 && m_axi_araddr >= key + 64 &&
          m_axi_araddr < key + key_bytes)
        key_read = 1;
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1 && m_axi_awaddr >= tensor && m_axi_awaddr < tensor_end)
        stores++;
    end
    if (key_read)
      fail("test_mul_abort", "a key read came before the pre-pass stores, so the abort misses the pre-pass");
    note("test_mul_abort", $sformatf("abort after %0d tensor stores, with %0d reads and %0d writes outstanding", stores,
                                     mem.reads_outstanding, mem.writes_outstanding));
    host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT"));
    expect_record(job.tag, constant("ERR_ABORT"), 20_000, record);
    expect_quiet("test_mul_abort");
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(constant("ERR_ABORT"));
    service_irq(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    clear_error();

    poison_outputs(job);
    post_job(job);
    rest.push_back(job);
    doorbell();
    finish_jobs(rest, 3_000_000);
    if (completed(job)) check_decoded(job, "test_mul_abort", MulLooseBound);
    snk_model_free(handle);
  endtask

  // Runs a job with one failing read beat and expects AXI_RD with nothing in flight and no header
  task automatic expect_read_stop(input string what, input job_t job, input longint unsigned bad);
    record_t record;
    bit decode_error = random.chance(50);
    note("test_mul_rd_error", $sformatf("%s: %s on the beat at %h", what, decode_error ? "DECERR" : "SLVERR", bad));
    mem.add_error_range(bad, 64, decode_error, 1, 0);
    poison_outputs(job);
    post_job(job);
    doorbell();
    expect_record(job.tag, constant("ERR_AXI_RD"), 3_000_000, record);
    expect_quiet("test_mul_rd_error");
    wait_status("STATUS.HALTED", 1, 2000);
    expect_halted(constant("ERR_AXI_RD"));
    service_irq(host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    for (int i = 0; i < 64; i++) begin
      if (snk_tb_mem_byte(output_addr(job, 0) + i) != 8'hff) begin
        fail("test_mul_rd_error", $sformatf("%s: the failed job wrote its output header", what));
        break;
      end
    end
    mem.clear_error_ranges();
    clear_error();
  endtask

  // A read error on a beat of B's c1, which the job reads after A, and one on B's header while A
  // is at level 0 with RESCALE, which must end with AXI_RD and not LEVEL. Then the next job.
  task automatic test_mul_rd_error();
    job_t jobs[2];
    job_t level_job;
    job_t rest[$];
    bit loaded;
    int handle;
    longint unsigned ct_b;
    longint unsigned limb;

    watchdog.set_budget(5_000_000, "mul_rd_error");
    mem.set_latency(80, 40);
    mem.set_stalls(10, 10, 10, 10, 10);
    mul_stop_cases(seed_value * 37 + 1, 32'h3ae0_0001, jobs, loaded);
    if (!loaded) return;
    handle = new_case(seed_value * 37 + 3);
    setup_mul(handle, 12, 3, 2, 2, 0, 2, 0, 1);
    case_set(handle, "tag", 32'h3ae0_0003);
    if (!load_case(handle, CaseBase + 2 * CaseSpacing, level_job)) return;
    if (snk_model_expect_status(handle) != constant("ERR_LEVEL"))
      fail("test_mul_rd_error", $sformatf("the model expects status %0d for RESCALE with A at level 0, not LEVEL",
                                          snk_model_expect_status(handle)));
    ring_setup(4);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    ct_b = snk_model_addr(jobs[0].handle, "ct_b");
    limb = (longint'(1) << snk_tb_mem_byte(ct_b + constant("CT_LOG_N"))) * 9 / 2;
    expect_read_stop("B's c1 limb 0", jobs[0], ct_b + 64 + (snk_tb_mem_byte(ct_b + constant("CT_LEVEL")) + 1) * limb +
                     64 * random.range(0, limb / 64 - 1));
    expect_read_stop("B's header with A at level 0 and RESCALE", level_job, snk_model_addr(handle, "ct_b"));

    poison_outputs(jobs[1]);
    post_job(jobs[1]);
    rest.push_back(jobs[1]);
    doorbell();
    finish_jobs(rest, 1_000_000);
    if (completed(jobs[1])) check_decoded(jobs[1], "test_mul_rd_error", MulLooseBound);
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
    snk_model_free(handle);
  endtask

  // Engine reset in the middle of a MUL with traffic in flight, then the same MUL again
  task automatic test_mul_reset();
    record_t record;
    job_t job;
    int handle;

    watchdog.set_budget(3_000_000, "mul_reset");
    mem.set_latency(150, 80);
    mem.set_stalls(10, 10, 10, 20, 10);
    ring_setup(8);
    handle = new_case(seed_value * 41 + 1);
    setup_mul(handle, 12, 4, 3, 2, -1, -1, random.chance(50), 1);
    case_set(handle, "tag", 32'h3ef0_0001);
    if (!load_case(handle, CaseBase, job)) return;
    poison_outputs(job);
    post_job(job);
    set_enable(1);
    doorbell();
    wait_status("STATUS.RUNNING", 1, 5000);
    cycles(random.range(500, 20_000));
    for (int waited = 0; mem.reads_outstanding == 0 && mem.writes_outstanding == 0; waited++) begin
      if (waited == 100_000) begin
        fail("test_mul_reset", "no memory traffic to reset into");
        diagnose("test_mul_reset");
        break;
      end
      @(posedge clk_free);
    end
    reset_with_access(random.range(8, 63));

    mem.set_latency(60, 30);
    ring_setup(8);
    poison_outputs(job);
    post_job(job);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    set_enable(1);
    doorbell();
    finish_job(job, 1_500_000, record);
    wait_irq(100);
    service_irq(host.field_value("IRQ.DONE", 1));
    if (record.status == constant("ERR_NONE")) check_decoded(job, "test_mul_reset", MulLooseBound);
    snk_model_free(handle);
  endtask

  // The MUL aim of the Microarchitecture document: N = 2^14, 12 limbs, 4 special, dnum 3, RESCALE,
  // at most 500,000 cycles from the doorbell to the record. The clock-enable and bank figures
  // are reported as the key-streaming run measures them.
  localparam longint unsigned MulCycleAim = 500_000;

  task automatic test_mul_perf();
    record_t record;
    job_t job;
    int handle;
    longint unsigned rung;
    longint unsigned recorded;
    longint unsigned running;
    longint unsigned beats;
    longint unsigned ntt_off;
    longint unsigned bconv_off;
    longint unsigned dead_banks;
    longint unsigned awake_banks;
    real ntt_percent;
    real bconv_percent;

    watchdog.set_budget(3_000_000, "mul_perf");
    require_log_n(14);
    mem.set_full_bandwidth(200);
    handle = new_case(seed_value);
    setup_mul(handle, 14, 11, 4, 3, -1, -1, 0, 1);
    case_set(handle, "ws_size", -2);
    if (!load_case(handle, CaseBase, job)) return;
    if (snk_model_streamed_calls(handle) != 0 || workspace_size(job) != 0)
      fail("test_mul_perf", "the model does not place the call resident with no workspace, as the Capacity example does");
    ring_setup(4);
    poison_outputs(job);
    post_job(job);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    host.write_reg("CTRL", constant_field("CTRL.PERF_CLEAR"));
    set_enable(1);

    // Cycles from the doorbell's register write to the record in memory
    rung = mem.cycle;
    doorbell();
    read_monitor.start();
    power_monitor.start();
    finish_job(job, 2_500_000, record);
    recorded = mem.cycle;
    read_monitor.stop();
    power_monitor.stop();
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    note("test_mul_perf", $sformatf("MUL: %0d cycles from the doorbell to the record, %0d in the record, aim %0d",
                                    recorded - rung, record.cycles, MulCycleAim));
    if (recorded - rung > MulCycleAim)
      fail("test_mul_perf", $sformatf("%0d cycles from the doorbell to the record, aim %0d", recorded - rung,
                                      MulCycleAim));

    read_perf("PERF_CYCLES", running);
    read_perf("PERF_RD_BEATS", beats);
    read_perf("PERF_NTT_OFF", ntt_off);
    read_perf("PERF_BCONV_OFF", bconv_off);
    read_perf("PERF_DEAD_BANKS", dead_banks);
    read_perf("PERF_AWAKE_BANKS", awake_banks);
    if (running == 0) begin
      fail("test_mul_perf", "PERF_CYCLES is zero after the run");
      return;
    end
    ntt_percent = 100.0 * real'(ntt_off) / real'(running);
    bconv_percent = 100.0 * real'(bconv_off) / real'(running);
    note("test_mul_perf", $sformatf(
         "counters: %0d cycles, read data %0.1f%%, NTT off %0.1f%%, base converter off %0.1f%%, %0d dead and %0d awake bank-cycles",
         running, 100.0 * real'(beats) / real'(running), ntt_percent, bconv_percent, dead_banks, awake_banks));
    note("test_mul_perf", $sformatf(
         "probes: %0d cycles, read data %0.1f%%, NTT off %0.1f%%, base converter off %0.1f%%, %0d dead bank-cycles, peak %0d live and %0d awake banks",
         read_monitor.cycles, read_monitor.percent(), power_monitor.off_percent(GATE_NTT),
         power_monitor.off_percent(GATE_BCONV), power_monitor.dead_bank_cycles, power_monitor.peak_live,
         power_monitor.peak_awake));

    // The counters and the probes must agree, as in the key-streaming run
    if (beats > read_monitor.beats + 64 || read_monitor.beats > beats + 64)
      fail("test_mul_perf", $sformatf("PERF_RD_BEATS %0d, monitor counted %0d", beats, read_monitor.beats));
    if (ntt_percent > power_monitor.off_percent(GATE_NTT) + 1.0 ||
        ntt_percent < power_monitor.off_percent(GATE_NTT) - 1.0)
      fail("test_mul_perf", "PERF_NTT_OFF disagrees with the clock-enable probe");
    if (bconv_percent > power_monitor.off_percent(GATE_BCONV) + 1.0 ||
        bconv_percent < power_monitor.off_percent(GATE_BCONV) - 1.0)
      fail("test_mul_perf", "PERF_BCONV_OFF disagrees with the clock-enable probe");
    if (dead_banks < power_monitor.dead_bank_cycles)
      fail("test_mul_perf", $sformatf("PERF_DEAD_BANKS %0d below the probe's %0d", dead_banks,
                                      power_monitor.dead_bank_cycles));
    snk_model_free(handle);
  endtask

  // Accuracy of one MUL with RESCALE at N = 2^14, scale 2^36, dnum 4 and 4 special limbs, inputs
  // in [-1, 1]: at most 2^-20 mean and 2^-16 maximum against float64. +DUMP writes the case for
  // the NumPy check.
  task automatic test_mul_accuracy();
    record_t record;
    job_t job;
    int handle;
    real mean_error;
    real max_error;
    string dump_path;

    watchdog.set_budget(3_000_000, "mul_accuracy");
    require_log_n(14);
    mem.set_full_bandwidth(100);
    handle = new_case(seed_value * 43 + 1);
    setup_mul(handle, 14, 11, 4, 4, -1, -1, 0, 1);
    if (!load_case(handle, CaseBase, job)) return;
    ring_setup(4);
    post_job(job);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1));
    set_enable(1);
    doorbell();
    finish_job(job, 2_500_000, record);
    wait_irq(200);
    service_irq(host.field_value("IRQ.DONE", 1));
    if (record.status != constant("ERR_NONE")) return;
    void'(snk_tb_model_collect(job.handle, 0, output_addr(job, 0)));
    mean_error = snk_model_decode_error(job.handle, 0, 0);
    max_error = snk_model_decode_error(job.handle, 0, 1);
    note("test_mul_accuracy", $sformatf("mean absolute error 2^%0.2f, maximum 2^%0.2f",
                                        $ln(mean_error) / $ln(2.0), $ln(max_error) / $ln(2.0)));
    if (!(mean_error <= 2.0 ** -20)) fail("test_mul_accuracy", $sformatf("mean error %g above 2^-20", mean_error));
    if (!(max_error <= 2.0 ** -16)) fail("test_mul_accuracy", $sformatf("maximum error %g above 2^-16", max_error));
    if ($value$plusargs("DUMP=%s", dump_path))
      if (snk_model_dump(job.handle, 0, dump_path) != 0) fail("test_mul_accuracy", "dump failed");
    snk_model_free(handle);
  endtask

  // MUL at N = 2^16 on 32 limbs (k = 12, dnum 3, RESCALE) with exactly its workspace, measured
  // as the other long streamed runs
  task automatic test_stream_mul_2p16();
    job_t job;
    int handle;
    real read_percent;

    require_log_n(16);
    watchdog.set_budget(60_000_000, "stream_mul_2p16");
    lean_cases = 1;
    mem.set_full_bandwidth(200);
    handle = new_case(seed_value * 71 + 1);
    setup_mul(handle, 16, 31, 12, 3, -1, -1, 0, 1);
    case_set(handle, "ws_size", -2);
    case_set(handle, "tag", 32'h5216_3a01);
    if (!load_case(handle, CaseBase, job)) return;
    expect_streamed(handle, "MUL on 32 limbs at 2^16");
    run_stream_measured("test_stream_mul_2p16", job, 58_000_000, read_percent);
    snk_model_free(handle);
  endtask
