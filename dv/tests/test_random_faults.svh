// Drawn faults in the random layer test (+FAULTS): ALIGN, KEYDIR, bus errors and aborts

  typedef enum int unsigned {
    FaultNone,
    FaultAlign,
    FaultEntry,
    FaultKeyHeader,
    FaultRead,
    FaultWrite,
    FaultRecord,
    FaultAbort
  } fault_kind_e;

  typedef struct {
    fault_kind_e     kind;
    string           field;
    int unsigned     field_size;
    int unsigned     low_bits;
    int              entry;
    longint unsigned addr;
    int unsigned     good_word;
    int unsigned     bad_word;
    bit              decode_error;
    bit              header_beat;
    int unsigned     delay;
    int unsigned     code;
    string           text;
  } fault_t;

  // Job states across the batches of a fault run
  localparam int unsigned JobWaiting = 0;
  localparam int unsigned JobDone = 1;
  localparam int unsigned JobFailed = 2;
  localparam int unsigned JobDropped = 3;

  localparam int unsigned FaultShare = 25;
  localparam int unsigned RandomLimbBytes = (1 << RandomLogN) * 9 / 2;
  localparam longint unsigned FaultJobLimit = 5_000_000;

  draw_t       fault_draws[$];
  job_t        fault_jobs[$];
  fault_t      faults[$];
  int unsigned job_state[$];
  bit          done_pending;

  // Faults
  function automatic int unsigned input_level(input draw_t draw);
    return (draw.level < 0) ? 0 : draw.level;
  endfunction

  function automatic int unsigned entry_word(input job_t job, input int entry);
    return mem_read32(snk_model_addr(job.handle, "keydir") + 16 * entry);
  endfunction

  function automatic longint unsigned entry_key(input job_t job, input int entry);
    return mem_read64(snk_model_addr(job.handle, "keydir") + 16 * entry + 8) & 64'hff_ffff_ffff;
  endfunction

  // A Galois element that differs from the given one and is odd and below 2N
  function automatic int unsigned other_element(input int unsigned galois);
    int unsigned two_n = 2 << RandomLogN;
    int unsigned value = (galois + 2) % two_n;
    return (value == 1 || value == galois) ? 3 : value;
  endfunction

  function automatic void draw_align(inout fault_t fault, input job_t job);
    string fields[$] = '{"DESC_CTX", "DESC_KEYDIR", "DESC_CT_IN", "DESC_CT_OUT", "DESC_WEIGHT",
                         "DESC_WS_ADDR", "DESC_MASK", "DESC_WS_SIZE"};
    if (job.op == constant("OP_ROTSUM")) begin
      fields.push_back("DESC_ROTSUM_OUT_STRIDE");
      fields.push_back("DESC_ROTSUM_W_STRIDE");
    end
    fault.kind = FaultAlign;
    fault.field = fields[random.range(0, fields.size() - 1)];
    fault.field_size = (fault.field == "DESC_WS_SIZE" || fault.field == "DESC_ROTSUM_OUT_STRIDE" ||
                        fault.field == "DESC_ROTSUM_W_STRIDE") ? 4 : 5;
    fault.low_bits = random.range(1, 63);

    // The mask field of a ROTSUM or MUL must be zero, and DESC is checked before ALIGN
    fault.code = (job.op inside {constant("OP_ROTSUM"), DescOpMul} && fault.field == "DESC_MASK") ?
        constant("ERR_DESC") : constant("ERR_ALIGN");
    fault.text = $sformatf("%s with low bits %02h", fault.field, fault.low_bits);
  endfunction

  function automatic void draw_entry(inout fault_t fault, input job_t job, input int entries);
    int unsigned two_n = 2 << RandomLogN;
    int unsigned kind;
    fault.kind = FaultEntry;
    fault.entry = random.range(0, entries - 1);
    fault.addr = snk_model_addr(job.handle, "keydir") + 16 * fault.entry;
    fault.good_word = entry_word(job, fault.entry);

    // A rotation sum takes any odd element below 2N as its own, so an entry with no key
    // (rotation by 0) is made even or too large rather than another valid element. A MUL
    // entry may also lose its RELIN mark.
    kind = random.range(0, (job.op == DescOpMul) ? 3 : 2);
    if (kind == 0 && job.op == constant("OP_ROTSUM") && fault.good_word == 1) kind = 1;
    case (kind)
      0: fault.bad_word = other_element(fault.good_word);
      1: fault.bad_word = fault.good_word + 1;
      2: fault.bad_word = fault.good_word + two_n;
      default: begin
        fault.addr += constant("KEYDIR_FLAGS");
        fault.good_word = mem_read32(fault.addr);
        fault.bad_word = fault.good_word & ~constant("KEYDIR_FLAG_RELIN");
      end
    endcase
    fault.code = snk_model_expect_keydir(job.handle, fault.entry);
    fault.text = (kind == 3) ?
        $sformatf("directory entry %0d with its RELIN mark cleared", fault.entry) :
        $sformatf("directory entry %0d element %0d instead of %0d", fault.entry, fault.bad_word,
                  fault.good_word);
  endfunction

  function automatic void draw_key_header(inout fault_t fault, input job_t job,
                                          input int keyed[$]);
    int pick = keyed[random.range(0, keyed.size() - 1)];
    longint unsigned key = entry_key(job, pick);
    fault.kind = FaultKeyHeader;

    // The first entry that names the key is the one that fails
    fault.entry = pick;
    foreach (keyed[i]) begin
      if (entry_key(job, keyed[i]) == key && keyed[i] < fault.entry) fault.entry = keyed[i];
    end
    fault.addr = key;
    fault.good_word = mem_read32(key);
    fault.bad_word = other_element(fault.good_word);
    fault.code = snk_model_expect_keydir(job.handle, fault.entry);
    fault.text = $sformatf("key header at %h element %0d instead of %0d (first named by entry %0d)",
                           key, fault.bad_word, fault.good_word, fault.entry);

    // The relinearization key may lose its RELIN mark instead, in the word that holds the flags
    if (job.op == DescOpMul && random.chance(50)) begin
      int unsigned shift = 8 * (constant("KEY_FLAGS") % 4);
      fault.addr = key + constant("KEY_FLAGS") - constant("KEY_FLAGS") % 4;
      fault.good_word = mem_read32(fault.addr);
      fault.bad_word = fault.good_word & ~(constant("KEY_FLAG_RELIN") << shift);
      fault.text = $sformatf("key header at %h with its RELIN mark cleared", key);
    end
  endfunction

  // A beat that the job must read: input ciphertext, key directory, a key header, or a
  // Q limb or header of a ROTSUM weight
  function automatic void draw_read(inout fault_t fault, input job_t job, input draw_t draw,
                                    input int entries, input int keyed[$]);
    longint unsigned beats;
    longint unsigned base;
    int unsigned level = input_level(draw);
    int unsigned region;
    snk_desc desc = new();
    desc.load(job.desc);
    fault.kind = FaultRead;
    fault.decode_error = random.chance(50);
    forever begin
      region = random.range(0, 3);
      if (region == 1 && entries == 0) continue;
      if (region == 2 && keyed.size() == 0) continue;
      if (region == 3 && job.op != constant("OP_ROTSUM")) continue;
      break;
    end
    case (region)
      0: begin
        beats = 1 + 2 * (level + 1) * RandomLimbBytes / 64;
        fault.addr = snk_model_addr(job.handle, "ct_in") + 64 * random.range(0, beats - 1);
        fault.text = "input ciphertext";
      end
      1: begin
        beats = (16 * entries + 63) / 64;
        fault.addr = snk_model_addr(job.handle, "keydir") + 64 * random.range(0, beats - 1);
        fault.text = "key directory";
      end
      2: begin
        fault.addr = entry_key(job, keyed[random.range(0, keyed.size() - 1)]);
        fault.text = "key header";
      end
      default: begin
        base = snk_model_addr(job.handle, "weight") +
            random.range(0, draw.rotations * draw.outputs - 1) *
            desc.get("DESC_ROTSUM_W_STRIDE", 4);
        beats = 1 + (level + 1) * RandomLimbBytes / 64;
        fault.addr = base + 64 * random.range(0, beats - 1);
        fault.text = "weight";
      end
    endcase
    fault.code = constant("ERR_AXI_RD");
    fault.text = $sformatf("%s on a read of the %s beat at %h",
                           fault.decode_error ? "DECERR" : "SLVERR", fault.text, fault.addr);
  endfunction

  // A beat that a MUL must read at its level, the lower of its inputs' levels: the header or a
  // limb of A or B, its directory entry, or the header or a limb of the relinearization key in
  // a digit that the level needs
  function automatic void draw_mul_read(inout fault_t fault, input job_t job, input draw_t draw);
    int unsigned level_a = input_level(draw);
    int unsigned level_b = (draw.square || draw.level_b < 0) ? level_a : draw.level_b;
    int unsigned level = (level_a < level_b) ? level_a : level_b;
    int unsigned alpha = (draw.top + draw.dnum) / draw.dnum;
    int unsigned digits = (level + alpha) / alpha;
    int unsigned limb_beats = RandomLimbBytes / 64;
    longint unsigned key = entry_key(job, 0);
    longint unsigned base;
    int unsigned own_level;
    int unsigned limb;
    int unsigned region;
    fault.kind = FaultRead;
    fault.decode_error = random.chance(50);
    do region = random.range(0, 4); while (region == 1 && draw.square);
    case (region)
      0, 1: begin
        base = snk_model_addr(job.handle, (region == 0) ? "ct_in" : "ct_b");
        own_level = (region == 0) ? level_a : level_b;
        if (random.chance(20)) begin
          fault.addr = base;
          fault.text = (region == 0) ? "A header" : "B header";
        end else begin
          int unsigned poly = random.range(0, 1);
          limb = random.range(0, level);
          fault.addr = base + 64 + (poly * (own_level + 1) + limb) * RandomLimbBytes +
              64 * random.range(0, limb_beats - 1);
          fault.text = $sformatf("%s c%0d limb %0d", (region == 0) ? "A" : "B", poly, limb);
        end
      end
      2: begin
        fault.addr = snk_model_addr(job.handle, "keydir");
        fault.text = "key directory";
      end
      3: begin
        fault.addr = key;
        fault.text = "relinearization key header";
      end
      default: begin
        int unsigned digit = random.range(0, digits - 1);
        int unsigned poly = random.range(0, 1);
        int unsigned index = random.range(0, level + draw.special);
        int unsigned primes = draw.top + 1 + draw.special;
        limb = (index <= level) ? index : draw.top + 1 + index - (level + 1);
        fault.addr = key + 64 + ((2 * digit + poly) * primes + limb) * RandomLimbBytes +
            64 * random.range(0, limb_beats - 1);
        fault.text = $sformatf("relinearization key digit %0d %s %s %0d", digit, poly ? "a" : "b",
                               (index <= level) ? "Q limb" : "special limb",
                               (index <= level) ? index : index - (level + 1));
      end
    endcase
    fault.code = constant("ERR_AXI_RD");
    fault.text = $sformatf("%s on a read of the %s beat at %h",
                           fault.decode_error ? "DECERR" : "SLVERR", fault.text, fault.addr);
  endfunction

  function automatic void draw_write(inout fault_t fault, input job_t job);
    int unsigned out = random.range(0, snk_model_outputs(job.handle) - 1);
    longint unsigned beats = snk_model_output_size(job.handle) / 64;
    longint unsigned beat = random.chance(25) ? 0 : random.range(1, beats - 1);
    fault.kind = FaultWrite;
    fault.decode_error = random.chance(50);
    fault.header_beat = beat == 0;
    fault.addr = output_addr(job, out) + 64 * beat;
    fault.code = constant("ERR_AXI_WR");
    fault.text = $sformatf("%s on a write of output %0d %s at %h",
                           fault.decode_error ? "DECERR" : "SLVERR", out,
                           fault.header_beat ? "header" : $sformatf("beat %0d", beat), fault.addr);
  endfunction

  // Cycles a job may run, from its rotations times limbs
  function automatic int unsigned job_estimate(input draw_t draw);
    return job_cost(draw) * ((LANES >= 64) ? 2200 : 11000) + 2000;
  endfunction

  function automatic void draw_fault(input int index, output fault_t fault);
    job_t job = fault_jobs[index];
    draw_t draw = fault_draws[index];
    int unsigned code = snk_model_expect_status(job.handle);
    int entries = snk_model_keydir_entries(job.handle);
    int keyed[$];
    fault_kind_e kinds[$];

    fault.kind = FaultNone;
    fault.code = code;
    fault.text = "";
    for (int e = 0; e < entries; e++) if (entry_key(job, e) != 0) keyed.push_back(e);

    // A fault goes where the specification decides the outcome against the job's own code. A
    // job that ends with LEVEL does so before it reads its directory, so it keeps LEVEL.
    if (!draw.spoiled) kinds.push_back(FaultAlign);
    if ((code == constant("ERR_NONE") || code == constant("ERR_CAPACITY") ||
         code == constant("ERR_LEVEL")) && entries > 0) begin
      kinds.push_back(FaultEntry);
      if (keyed.size() != 0) kinds.push_back(FaultKeyHeader);
    end
    if (code == constant("ERR_NONE")) begin
      kinds.push_back(FaultRead);
      kinds.push_back(FaultRead);
      kinds.push_back(FaultWrite);
      kinds.push_back(FaultRecord);
      kinds.push_back(FaultAbort);
      kinds.push_back(FaultAbort);
    end
    if (kinds.size() == 0) return;

    case (kinds[random.range(0, kinds.size() - 1)])
      FaultAlign: draw_align(fault, job);
      FaultEntry: draw_entry(fault, job, entries);
      FaultKeyHeader: draw_key_header(fault, job, keyed);
      FaultRead: begin
        if (job.op == DescOpMul) draw_mul_read(fault, job, draw);
        else draw_read(fault, job, draw, entries, keyed);
      end
      FaultWrite: draw_write(fault, job);
      FaultRecord: begin
        fault.kind = FaultRecord;
        fault.decode_error = random.chance(50);
        fault.code = constant("ERR_AXI_WR");
        fault.text = $sformatf("%s on the write of its completion record",
                               fault.decode_error ? "DECERR" : "SLVERR");
      end
      default: begin
        fault.kind = FaultAbort;
        fault.delay = random.chance(30) ? random.range(1, 3000) :
            random.range(1, job_estimate(draw));
        fault.code = constant("ERR_ABORT");
        fault.text = $sformatf("abort %0d cycles after the job is due to start", fault.delay);
      end
    endcase
  endfunction

  function automatic bit fault_drawn();
    foreach (faults[i]) if (faults[i].kind != FaultNone) return 1;
    return 0;
  endfunction

  // One job in four carries a fault, and a seed that draws none puts one on a drawn layer or
  // rotation sum. Jobs that read the output of a job that fails by itself never run, so they
  // get none. The MUL jobs draw theirs last, so every seed keeps the faults of its other jobs.
  function automatic void draw_faults();
    bit runnable[$];
    int candidates[$];
    int mul_candidates[$];
    fault_t none;
    none.kind = FaultNone;
    faults.delete();
    foreach (fault_jobs[i]) begin
      int after = fault_draws[i].after;
      bit input_comes = after < 0 || (runnable[after] &&
          snk_model_expect_status(fault_jobs[after].handle) == constant("ERR_NONE"));
      runnable.push_back(input_comes);
      faults.push_back(none);
      faults[i].code = snk_model_expect_status(fault_jobs[i].handle);
      if (!runnable[i]) continue;
      if (fault_draws[i].op == DescOpMul) mul_candidates.push_back(i);
      else candidates.push_back(i);
    end
    foreach (candidates[i]) begin
      if (random.chance(FaultShare)) draw_fault(candidates[i], faults[candidates[i]]);
    end
    for (int attempt = 0; attempt < 8 && candidates.size() != 0 && !fault_drawn(); attempt++) begin
      int pick = candidates[random.range(0, candidates.size() - 1)];
      draw_fault(pick, faults[pick]);
    end
    foreach (mul_candidates[i]) begin
      if (random.chance(FaultShare)) draw_fault(mul_candidates[i], faults[mul_candidates[i]]);
    end
  endfunction

  // Arming and removal
  function automatic void arm_fault(input int index);
    fault_t fault = faults[index];
    case (fault.kind)
      FaultEntry, FaultKeyHeader: mem_write32(fault.addr, fault.bad_word);
      FaultRead: mem.add_error_range(fault.addr, 64, fault.decode_error, 1, 0);
      FaultWrite: mem.add_error_range(fault.addr, 64, fault.decode_error, 0, 1);
      FaultRecord:
      mem.add_error_range(RecordBase + 64 * fault_jobs[index].ring_index, 64, fault.decode_error,
                          0, 1);
      default: ;
    endcase
  endfunction

  // The fault has fired: memory is restored and the job runs clean when posted again
  function automatic void remove_fault(input int index);
    if (faults[index].kind inside {FaultEntry, FaultKeyHeader})
      mem_write32(faults[index].addr, faults[index].good_word);
    mem.clear_error_ranges();
    faults[index].kind = FaultNone;
    faults[index].code = snk_model_expect_status(fault_jobs[index].handle);
  endfunction

  function automatic void post_fault_job(input int index);
    job_t job = fault_jobs[index];
    poison_outputs(job);
    post_job(job);
    fault_jobs[index] = job;
    if (faults[index].kind == FaultAlign) begin
      snk_desc desc = new();
      longint unsigned entry = RingBase + 64 * fault_jobs[index].ring_index;
      desc.load(entry);
      desc.set(faults[index].field, desc.get(faults[index].field, faults[index].field_size) |
               faults[index].low_bits, faults[index].field_size);
      desc.store(entry);
    end
  endfunction

  // Code a job ends with when it runs now: a descriptor fault is already in the ring, the
  // others are armed only when the job is reached
  function automatic int unsigned own_code(input int index);
    if (faults[index].kind == FaultAlign) return faults[index].code;
    return snk_model_expect_status(fault_jobs[index].handle);
  endfunction

  // Checks of one record
  function automatic bit record_valid(input int index);
    return snk_tb_mem_byte(RecordBase + 64 * fault_jobs[index].ring_index +
                           constant("REC_VALID")) != 0;
  endfunction

  // A job that does not succeed writes no output header, so the poison stays
  function automatic void expect_no_header(input int index, input string why);
    job_t job = fault_jobs[index];
    for (int out = 0; out < snk_model_outputs(job.handle); out++) begin
      for (int i = 0; i < 64; i++) begin
        if (snk_tb_mem_byte(output_addr(job, out) + i) != 8'hff) begin
          fail("test_random", $sformatf("job %0d (%s) wrote the header of output %0d", index, why,
                                        out));
          break;
        end
      end
    end
  endfunction

  function automatic void check_success(input int index, input record_t record);
    job_t job = fault_jobs[index];
    if (record.level != snk_model_expect_level(job.handle) ||
        record.scale != longint'(snk_model_expect_scale(job.handle)))
      fail("test_random", $sformatf("job %0d: record level %0d scale %h, model level %0d scale %h",
                                    index, record.level, record.scale,
                                    snk_model_expect_level(job.handle),
                                    snk_model_expect_scale(job.handle)));
    void'(check_outputs(job));
    job_state[index] = JobDone;
  endfunction

  function automatic void check_failure(input int index, input record_t record);
    if (record.level != 0 || record.scale != 0)
      fail("test_random", $sformatf("job %0d: failed job's record carries a level or scale",
                                    index));
    if (record.status == constant("ERR_ALIGN") || record.status == constant("ERR_CANCELLED") ||
        (faults[index].kind == FaultAlign && record.status == constant("ERR_DESC"))) begin
      if (record.cycles != 0)
        fail("test_random", $sformatf("job %0d never started but its record counts %0d cycles",
                                      index, record.cycles));
    end
    if (!(faults[index].kind == FaultWrite && faults[index].header_beat))
      expect_no_header(index, code_name(record.status));
  endfunction

  function automatic void check_tag(input int index, input record_t record);
    if (record.tag != fault_jobs[index].tag)
      fail("test_random", $sformatf("record of job %0d has tag %h, expected %h", index, record.tag,
                                    fault_jobs[index].tag));
  endfunction

  // Interrupts once halted: ERROR, and DONE for the records written since the last service. A
  // record write that failed sets DONE as well, because its response did arrive.
  task automatic service_fault_irq(input bit error);
    int unsigned pending;
    int unsigned expected = error ? host.field_value("IRQ.ERROR", 1) : 0;
    if (done_pending) expected |= host.field_value("IRQ.DONE", 1);
    wait_memory_idle(200_000);
    wait_irq(200);
    host.read_reg("IRQ_STATUS", pending);
    if (pending != expected)
      fail("test_random", $sformatf("IRQ_STATUS %h, expected %h", pending, expected));
    if (pending != 0) host.write_reg("IRQ_STATUS", pending);
    cycles(3);
    host.expect_reg("IRQ_STATUS", '1, 0);
    if (irq !== 1'b0) fail("test_random", "irq still high after clearing IRQ_STATUS");
    done_pending = 0;
  endtask

  // Polls STATUS while a job runs to its stop
  task automatic wait_halted(input string what);
    int unsigned status;
    longint unsigned waited = 0;
    do begin
      cycles(64);
      waited += 64;
      check_progress("test_random");
      read_status(status);
      if (waited > FaultJobLimit) begin
        fail("test_random", $sformatf("no halt after %s", what));
        diagnose("test_random");
        finish_test();
      end
    end while (host.field("STATUS.HALTED", status) == 0);
  endtask

  // Once halted, every fetched job has its record
  task automatic read_head(output int unsigned head);
    int unsigned index;
    host.read_reg("RING_HEAD", head);
    host.read_reg("CPL_INDEX", index);
    if (index != head)
      fail("test_random", $sformatf("halted with RING_HEAD %0d and CPL_INDEX %0d", head, index));
  endtask

  // A job at RING_HEAD was never fetched, so neither it nor any job behind it has a record
  function automatic bit unfetched(input int batch[$], input int first, input int unsigned head);
    if (fault_jobs[batch[first]].ring_index != head) return 0;
    for (int k = first; k < batch.size(); k++) begin
      if (record_valid(batch[k]))
        fail("test_random", $sformatf("job %0d was never fetched but has a record", batch[k]));
    end
    note("test_random", $sformatf("jobs from %0d stay in the ring", batch[first]));
    return 1;
  endfunction

  // Interrupts, then the rest of the ring is dropped and the error cleared
  task automatic resume(input int unsigned head);
    service_fault_irq(1);
    host.write_reg("RING_TAIL", head);
    ring_tail = head;
    clear_error();
    host.expect_reg("STATUS", host.field_value("STATUS.HALTED", 1) |
                    host.field_value("STATUS.ERROR", '1), 0);
  endtask

  // Halted after a failure: the jobs behind it are cancelled or stay unfetched
  task automatic finish_halt(input int batch[$], input int first, input int unsigned code);
    record_t record;
    int unsigned head;
    wait_status("STATUS.HALTED", 1, 20_000);
    read_head(head);
    for (int k = first; k < batch.size(); k++) begin
      int j = batch[k];
      if (unfetched(batch, k, head)) break;
      wait_record(record, 10);
      check_tag(j, record);
      if (record.status != constant("ERR_CANCELLED"))
        fail("test_random", $sformatf("job %0d behind the failure: %s, expected cancelled", j,
                                      record_text(record)));
      check_failure(j, record);
      done_pending = 1;
    end
    expect_halted(code);
    resume(head);
  endtask

  // The record write fails: the job's outputs stand, its record is lost and AXI_WR is posted
  task automatic finish_lost_record(input int batch[$], input int position);
    int j = batch[position];
    wait_halted($sformatf("job %0d's record write failed", j));
    if (record_valid(j))
      fail("test_random", $sformatf("job %0d: record written through a failing write", j));
    void'(check_outputs(fault_jobs[j]));
    job_state[j] = JobDone;
    if (job_irq(fault_jobs[j])) done_pending = 1;
    next_record = (next_record + 1) % ring_size;
    remove_fault(j);
    finish_halt(batch, position + 1, constant("ERR_AXI_WR"));
  endtask

  // Abort at a drawn cycle. The specification leaves the race with the job's end open, so
  // each record in order may keep its own code until one job ends with ABORT or the next is
  // cancelled. Only the job in hand when the abort landed can keep its own code after the
  // write, so at most one record beyond those written by then.
  task automatic finish_abort(input int batch[$], input int position);
    record_t record;
    int j = batch[position];
    int unsigned head;
    int unsigned posted = constant("ERR_ABORT");
    int visible = 0;
    bit own_allowed = 1;

    for (int unsigned i = 0; i < faults[j].delay && !record_valid(j); i++) @(posedge clk_free);
    host.write_reg("CTRL", constant_field("CTRL.ENABLE") | constant_field("CTRL.ABORT"));
    for (int k = position; k < batch.size() && record_valid(batch[k]); k++) visible++;
    note("test_random", $sformatf("abort written with %0d later records in memory", visible));
    faults[j].kind = FaultNone;
    faults[j].code = snk_model_expect_status(fault_jobs[j].handle);
    wait_halted("the abort");
    read_head(head);

    for (int k = position; k < batch.size(); k++) begin
      int m = batch[k];
      bit in_time = own_allowed && k - position <= visible;
      bit own;
      if (unfetched(batch, k, head)) break;
      wait_record(record, 10);
      check_tag(m, record);
      done_pending = 1;
      own = record.status == own_code(m) && record.status != constant("ERR_CANCELLED");
      if (in_time && own) begin
        if (record.status == constant("ERR_NONE")) begin
          check_success(m, record);
        end else begin
          check_failure(m, record);
          if (faults[m].kind == FaultNone) job_state[m] = JobFailed;
          else remove_fault(m);
          posted = record.status;
          own_allowed = 0;
        end
      end else if (in_time && record.status == constant("ERR_ABORT")) begin
        check_failure(m, record);
        expect_quiet("test_random");
        own_allowed = 0;
      end else if (record.status == constant("ERR_CANCELLED")) begin
        check_failure(m, record);
        own_allowed = 0;
      end else begin
        fail("test_random", $sformatf("job %0d after the abort: %s, expected %s, ABORT or %s", m,
                                      record_text(record), code_name(own_code(m)),
                                      "CANCELLED"));
        own_allowed = 0;
      end
    end
    expect_halted(posted);
    resume(head);
  endtask

  // One ring of the jobs still waiting, up to the first that stops
  task automatic run_batch(input int batch[$]);
    record_t record;
    string text = "";
    foreach (batch[k]) post_fault_job(batch[k]);
    foreach (batch[k]) text = {text, $sformatf(" %0d", batch[k])};
    note("test_random", {"posting jobs", text});
    arm_fault(batch[0]);
    doorbell();

    foreach (batch[k]) begin
      int j = batch[k];
      if (k > 0) arm_fault(j);
      if (faults[j].kind == FaultAbort) begin
        finish_abort(batch, k);
        return;
      end
      if (faults[j].kind == FaultRecord) begin
        finish_lost_record(batch, k);
        return;
      end

      wait_record(record, FaultJobLimit);
      check_tag(j, record);
      done_pending = 1;
      note("test_random", $sformatf("job %0d took %0d cycles", j, record.cycles));
      if (record.status != faults[j].code) begin
        fail("test_random", $sformatf("job %0d: %s, expected %s%s", j, record_text(record),
                                      code_name(faults[j].code), (faults[j].kind == FaultNone) ?
                                      "" : {" from ", faults[j].text}));
        diagnose("test_random");
        finish_test();
      end
      if (record.status == constant("ERR_NONE")) begin
        check_success(j, record);
        continue;
      end

      // A job that fails by itself before its fault fires fails again when posted alone
      expect_quiet("test_random");
      check_failure(j, record);
      if (record.status == snk_model_expect_status(fault_jobs[j].handle)) job_state[j] = JobFailed;
      if (faults[j].kind != FaultNone) remove_fault(j);
      finish_halt(batch, k + 1, record.status);
      return;
    end
    service_fault_irq(0);
  endtask

  task automatic run_faults(input draw_t draws[$], input job_t jobs[$]);
    int batch[$];
    fault_draws = draws;
    fault_jobs = jobs;
    job_state.delete();
    foreach (jobs[i]) job_state.push_back(JobWaiting);
    done_pending = 0;

    draw_faults();
    foreach (faults[i]) begin
      if (faults[i].kind != FaultNone)
        note("test_random", $sformatf("job %0d: fault %s, the model and specification expect %s", i,
                                      faults[i].text, code_name(faults[i].code)));
    end
    if ($test$plusargs("DRAW_ONLY")) return;

    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) |
                   host.field_value("IRQ.ERROR", 1));
    set_enable(1);

    // Post what is left after each stop: the stopped job again once its fault is gone, and the
    // jobs behind it unless their input comes from a job that failed by itself
    forever begin
      batch.delete();
      foreach (job_state[i]) begin
        int after = fault_draws[i].after;
        if (job_state[i] == JobWaiting && after >= 0 &&
            job_state[after] inside {JobFailed, JobDropped})
          job_state[i] = JobDropped;
        if (job_state[i] == JobWaiting) batch.push_back(i);
      end
      if (batch.size() == 0) break;
      run_batch(batch);
    end
    foreach (job_state[i])
      if (job_state[i] == JobDropped)
        note("test_random", $sformatf("job %0d dropped: its input never came", i));
  endtask
