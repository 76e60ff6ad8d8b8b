// Constrained-random layers: two or three jobs in one ring, most reading the one before, and
// MUL jobs behind them

  // One drawn job
  typedef struct {
    int unsigned op;
    bit          depthwise;
    int unsigned height;
    int unsigned width;
    int unsigned channels_in;
    int unsigned channels_out;
    int unsigned gap;
    int unsigned kernel;
    int unsigned stride;
    int unsigned rotations;
    int unsigned outputs;
    bit          rescale;
    longint      rotation[4];
    bit          conjugate[4];
    int unsigned top;
    int          level;
    int unsigned special;
    int unsigned dnum;
    bit          square;
    int          level_b;
    int          after;
    bit          spoiled;
    int          workspace;
  } draw_t;

  localparam int unsigned RandomLogN = 12;
  localparam int unsigned RandomSlots = (1 << RandomLogN) / 2;

  // Run time goes with rotations times limbs, about 2,200 cycles each on the full build and
  // five times that on the reduced one. A seed's jobs share this budget.
  localparam int unsigned RotationLimbBudget = 240;
  localparam int unsigned FaultRotationLimbBudget = 120;
  int unsigned rotation_limb_budget = RotationLimbBudget;
  localparam int unsigned MaxLayerRotations = 40;

  // Limb slots of the scratchpad at N = 2^12. On a small scratchpad (64 slots in the reduced
  // build) a call at level 5 or more may not fit resident, and a keyed call on 12 limbs fits
  // neither resident nor spilled and streams. Half the chains there may start as high as
  // level 12, where many calls stream. A streamed call walks every limb once per group, so
  // higher levels would put a seed at thousands of CPU-seconds. Fault seeds run their faulted
  // job twice and keep most jobs at level 4 or less there.
  localparam int unsigned RandomSpadSlots = BANKS * BANK_ROWS / ((1 << RandomLogN) / LANES);
  localparam int unsigned StreamedLevelCap = 12;

  function automatic bit streamed_draws();
    return RandomSpadSlots < 128 && !$test$plusargs("FAULTS");
  endfunction

  function automatic int unsigned level_cap();
    if (RandomSpadSlots >= 128) return MAX_LIMBS - 1;
    if (streamed_draws()) return random.chance(50) ? StreamedLevelCap : 4;
    return random.chance(10) ? MAX_LIMBS - 1 : 4;
  endfunction

  function automatic int unsigned log2_of(input int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int unsigned pick_power(input int unsigned low, input int unsigned high);
    return 1 << random.range(log2_of(low), log2_of(high));
  endfunction

  // Levels a job takes from its input
  function automatic int unsigned levels_used(input draw_t draw);
    if (draw.op == constant("OP_CONV")) return 2;
    return draw.rescale ? 1 : 0;
  endfunction

  // Key-directory entries of a layer, which follow the arithmetic specification's order
  function automatic int unsigned layer_rotations(input draw_t draw);
    int unsigned copies = RandomSlots / (draw.height * draw.width * draw.channels_in);
    int unsigned blocks_in = draw.channels_in / (draw.gap * draw.gap);
    int unsigned gap_out = draw.gap * draw.stride;
    int unsigned blocks_out = draw.channels_out / (gap_out * gap_out);
    int unsigned copies_out;
    int unsigned groups = 1;
    int unsigned per_group = draw.channels_out;
    int unsigned sums = 0;
    if (blocks_out < 1) blocks_out = 1;
    copies_out = RandomSlots / (blocks_out * draw.gap * draw.gap * draw.height * draw.width);
    if (!draw.depthwise) begin
      groups = (draw.channels_out > copies) ? draw.channels_out / copies : 1;
      per_group = (draw.channels_out < copies) ? draw.channels_out : copies;
      sums = 2 * (2 * log2_of(draw.gap) + log2_of(blocks_in));
    end
    return draw.kernel * draw.kernel + groups * (sums + per_group) + 2 * log2_of(copies_out);
  endfunction

  function automatic int unsigned job_cost(input draw_t draw);
    int unsigned limbs = (draw.level < 0 ? 0 : draw.level) + 1 + draw.special;
    if (draw.op == constant("OP_CONV")) return layer_rotations(draw) * limbs;
    return draw.rotations * limbs;
  endfunction

  function automatic bit layer_fits(input draw_t draw, input int unsigned budget);
    if (draw.height == 0 || draw.width == 0 || draw.channels_in == 0) return 0;
    if (draw.stride > draw.height || draw.stride > draw.width) return 0;
    if (draw.gap * draw.gap > draw.channels_in) return 0;
    if (draw.height * draw.width * draw.channels_in > RandomSlots) return 0;
    if ((draw.height / draw.stride) * (draw.width / draw.stride) * draw.channels_out > RandomSlots)
      return 0;
    return layer_rotations(draw) <= MaxLayerRotations && job_cost(draw) <= budget;
  endfunction

  // Geometry of a layer. A layer that reads another layer's output takes its height, width,
  // channels and packing gap from it. The output channels are kept at gap_out squared or more
  // when another layer reads them, because a packing gap must not exceed the channels.
  function automatic void draw_layer(inout draw_t draw, input draw_t previous, input bit follow,
                                     input bit feeds_layer, input int unsigned budget);
    draw_t trial;
    int unsigned kernel = random.chance(25) ? 1 : (random.chance(65) ? 3 : 5);
    for (int attempt = 0; attempt < 300; attempt++) begin
      trial = draw;

      // The drawn kernel first, then smaller ones, because a small kernel fits the budget best
      if (attempt == 100 && kernel == 5) kernel = 3;
      if (attempt == 200) kernel = 1;
      trial.kernel = kernel;
      if (follow) begin
        trial.height = previous.height / previous.stride;
        trial.width = previous.width / previous.stride;
        trial.channels_in = previous.channels_out;
        trial.gap = previous.gap * previous.stride;
      end else begin
        trial.channels_in = pick_power(1, 16);
        trial.gap = (trial.channels_in >= 4 && random.chance(35)) ? 2 : 1;
        trial.height = pick_power(2, 16);
        trial.width = pick_power(2, 16);
      end
      trial.stride = (trial.height >= 2 && trial.width >= 2 && random.chance(50)) ? 2 : 1;
      trial.channels_out = trial.depthwise ? trial.channels_in : pick_power(1, 16);
      if (feeds_layer && trial.channels_out < (trial.gap * trial.stride) ** 2 && attempt % 100 < 75)
        continue;
      if (layer_fits(trial, budget)) begin
        draw = trial;
        return;
      end
    end
    // Nothing drawn fits: the smallest layer that does
    draw.height = follow ? previous.height / previous.stride : 4;
    draw.width = follow ? previous.width / previous.stride : 4;
    draw.channels_in = follow ? previous.channels_out : 4;
    draw.gap = follow ? previous.gap * previous.stride : 1;
    draw.channels_out = draw.channels_in;
    draw.kernel = 1;
    draw.stride = 1;
  endfunction

  // A geometry that the specification refuses with DESC
  function automatic void spoil_layer(inout draw_t draw);
    draw.spoiled = 1;
    case (random.range(0, 2))
      0: begin
        draw.depthwise = 1;
        draw.channels_out = draw.channels_in * 2;
      end
      1: begin
        draw.height = 32;
        draw.width = 32;
        draw.channels_in = 4;
        draw.gap = 1;
      end
      default: begin
        draw.height = 1;
        draw.stride = 2;
      end
    endcase
  endfunction

  function automatic void draw_rotsum(inout draw_t draw);
    draw.rotations = random.range(1, 4);
    draw.outputs = random.range(1, 3);
    for (int r = 0; r < 4; r++) begin
      int unsigned kind = random.range(0, 9);
      draw.conjugate[r] = kind == 0;
      if (kind == 1) draw.rotation[r] = 0;
      else if (kind == 2) draw.rotation[r] = RandomSlots - 1;
      else draw.rotation[r] = random.range(1, RandomSlots - 1);
    end
  endfunction

  // Ring of a job that starts a chain, with enough levels for the chain in most draws
  function automatic void draw_ring(inout draw_t draw, input int unsigned needed,
                                    input int unsigned cap);
    int slack = random.chance(10) ? -1 : int'(random.range(0, 1));
    int level;
    // Half the chains start higher, where the calls stream on a small scratchpad
    if (streamed_draws() && cap > needed && random.chance(50))
      slack = random.range(0, cap - needed);
    level = int'(needed) + slack;
    if (level < 0) level = 0;
    if (level > int'(cap)) level = cap;
    draw.level = level;
    draw.top = level + (random.chance(20) ? random.range(1, 2) : 0);
    if (draw.top > cap) draw.top = cap;
    draw.dnum = random.range(1, 4);
    draw.special = random.range(1, (draw.top + draw.dnum) / draw.dnum + 1);
  endfunction

  // Code that the model gives a drawn job from its parameters alone
  function automatic int unsigned predicted_code(input draw_t draw);
    int handle = new_case(1);
    int code;
    setup_draw(handle, draw);
    case_set(handle, "show_plan", 0);
    code = snk_model_predict(handle);
    snk_model_free(handle);
    return code;
  endfunction

  function automatic void draw_jobs(output draw_t draws[$]);
    int unsigned count = random.chance(50) ? 3 : 2;
    draw_t draw;
    draw_t none;
    draw_t saved;
    draws.delete();

    // Kinds and chaining first, so the levels can be drawn for the whole chain
    for (int i = 0; i < count; i++) begin
      draw = none;
      draw.op = random.chance(70) ? constant("OP_CONV") : constant("OP_ROTSUM");
      draw.depthwise = draw.op == constant("OP_CONV") && random.chance(35);
      draw.rescale = draw.op == constant("OP_ROTSUM") && random.chance(50);
      draw.after = (i > 0 && random.chance(85)) ? i - 1 : -1;
      case (random.range(0, 19))
        0, 1: draw.workspace = -2;
        2: draw.workspace = -3;
        3: draw.workspace = 0;
        default: draw.workspace = -1;
      endcase
      draws.push_back(draw);
    end

    // Then job by job: ring and level, and geometry within the run-time budget. A job that the
    // model says does not fit the scratchpad is drawn again four times in five, so most jobs
    // run to completion while some still end with CAPACITY.
    for (int i = 0; i < count; i++) begin
      int unsigned spent = 0;
      for (int j = 0; j < i; j++) spent += job_cost(draws[j]);
      saved = draws[i];
      for (int attempt = 0; attempt < 20; attempt++) begin
        draws[i] = saved;

        // A chain that needs more levels than the scratchpad holds is cut
        if (draws[i].after < 0) begin
          int unsigned needed = 0;
          int unsigned cap = level_cap();
          for (int j = i; j < count && (j == i || draws[j].after == j - 1); j++) begin
            if (j > i && needed + levels_used(draws[j]) > cap) begin
              draws[j].after = -1;
              break;
            end
            needed += levels_used(draws[j]);
          end
          draw_ring(draws[i], needed, cap);
        end else begin
          draws[i].top = draws[i-1].top;
          draws[i].special = draws[i-1].special;
          draws[i].dnum = draws[i-1].dnum;
          draws[i].level = draws[i-1].level - int'(levels_used(draws[i-1]));
          if (draws[i].level < 0) draws[i].level = 0;
        end

        if (draws[i].op == constant("OP_CONV")) begin
          bit follow = draws[i].after >= 0 && draws[i-1].op == constant("OP_CONV") &&
              !draws[i-1].spoiled;
          bit feeds_layer = i + 1 < count && draws[i+1].after == i &&
              draws[i+1].op == constant("OP_CONV");
          int unsigned left = (spent + 40 < rotation_limb_budget) ? rotation_limb_budget - spent : 40;
          draw_layer(draws[i], i > 0 ? draws[i-1] : none, follow, feeds_layer,
                     (i + 1 < count) ? left * 3 / 5 : left);
          if (!follow && random.chance(5)) spoil_layer(draws[i]);
        end else begin
          draw_rotsum(draws[i]);
        end

        if (draws[i].spoiled || predicted_code(draws[i]) != constant("ERR_CAPACITY") ||
            !random.chance(80))
          break;
      end
    end
  endfunction

  // MUL jobs behind the others: most multiply the last job's output by a fresh B or square it,
  // and a second one takes the first one's product. They draw from a stream of their own, so
  // every seed keeps the draws of its earlier jobs and its memory. When an earlier job will not
  // complete, the ring stops there, so the MUL jobs then take their own input and run as a
  // second batch.
  function automatic void draw_mul_jobs(inout draw_t draws[$], input bit ring_completes);
    snk_rand main_stream = random;
    draw_t none;
    int unsigned spent = 0;
    int unsigned count;
    random = new(seed_value * 97 + 13);
    count = random.chance(35) ? 0 : (random.chance(40) ? 2 : 1);
    foreach (draws[i]) spent += job_cost(draws[i]);
    for (int m = 0; m < int'(count); m++) begin
      draw_t draw = none;
      int last = draws.size() - 1;
      bit chain;
      draw.op = DescOpMul;
      draw.rotations = 2;
      draw.rescale = random.chance(50);
      chain = random.chance(70);
      draw.after = (m > 0 || (chain && ring_completes)) ? last : -1;
      draw.square = random.chance((m > 0) ? 50 : 30);
      draw.level_b = -1;
      case (random.range(0, 19))
        0, 1: draw.workspace = -2;
        2: draw.workspace = -3;
        3: draw.workspace = 0;
        default: draw.workspace = -1;
      endcase
      if (draw.after >= 0) begin
        draw.top = draws[last].top;
        draw.special = draws[last].special;
        draw.dnum = draws[last].dnum;
        draw.level = draws[last].level - int'(levels_used(draws[last]));
        if (draw.level < 0) draw.level = 0;

        // A chain often reaches level 0, where most of its MULs are kept from the LEVEL stop
        if (draw.level == 0 && draw.rescale && random.chance(85)) draw.rescale = 0;
      end else begin
        draw_ring(draw, levels_used(draw) + ((count > 1) ? 1 : 0), level_cap());
      end
      if (!draw.square && random.chance(30)) draw.level_b = random.range(0, draw.top);
      if (spent + job_cost(draw) > rotation_limb_budget + 40) break;
      spent += job_cost(draw);
      draws.push_back(draw);
    end
    random = main_stream;
  endfunction

  function automatic string workspace_text(input int workspace);
    case (workspace)
      -1: return "room for every spill";
      -2: return "exactly the need";
      -3: return "one beat short of the need";
      default: return "none";
    endcase
  endfunction

  function automatic string digits_text(input draw_t draw);
    int unsigned alpha = (draw.top + draw.dnum) / draw.dnum;
    int unsigned limbs = (draw.level < 0 ? 0 : draw.level) + 1;
    string text = "";
    while (limbs > 0) begin
      int unsigned take = (limbs < alpha) ? limbs : alpha;
      text = {text, (text == "") ? "" : "+", $sformatf("%0d", take)};
      limbs -= take;
    end
    return text;
  endfunction

  function automatic string draw_text(input int index, input draw_t draw);
    string work;
    string ring;
    if (draw.op == constant("OP_CONV")) begin
      work = $sformatf("%s %0dx%0dx%0d to %0dx%0dx%0d, gap %0d, kernel %0d, stride %0d",
                       draw.depthwise ? "DEPTHWISE" : "CONV", draw.height, draw.width,
                       draw.channels_in, draw.height / draw.stride, draw.width / draw.stride,
                       draw.channels_out, draw.gap, draw.kernel, draw.stride);
    end else if (draw.op == DescOpMul) begin
      work = $sformatf("%s %s", draw.square ? "square" : "MUL", draw.rescale ? "with rescale" : "without rescale");
      if (draw.level_b >= 0) work = {work, $sformatf(", B at level %0d", draw.level_b)};
    end else begin
      work = $sformatf("ROTSUM R %0d O %0d %s, rotations", draw.rotations, draw.outputs,
                       draw.rescale ? "with rescale" : "without rescale");
      for (int r = 0; r < int'(draw.rotations); r++)
        work = {work, draw.conjugate[r] ? " conj" : $sformatf(" %0d", draw.rotation[r])};
    end
    ring = $sformatf("N 2^%0d, L %0d, level %0d, %0d special, dnum %0d (digits %s)", RandomLogN,
                     draw.top, draw.level, draw.special, draw.dnum, digits_text(draw));
    return $sformatf("job %0d: %s | %s | %s | workspace %s", index, work, ring,
                     (draw.after >= 0) ? $sformatf("input is job %0d's output", draw.after) :
                     "own input", workspace_text(draw.workspace));
  endfunction

  function automatic void setup_draw(input int handle, input draw_t draw);
    case_set(handle, "op", draw.op);
    case_set(handle, "log_n", RandomLogN);
    case_set(handle, "top", draw.top);
    case_set(handle, "special", draw.special);
    case_set(handle, "dnum", draw.dnum);
    case_set(handle, "level", (draw.level < 0) ? 0 : draw.level);
    case_set(handle, "ws_size", draw.workspace);
    if (draw.op == constant("OP_CONV")) begin
      case_set(handle, "height", draw.height);
      case_set(handle, "width", draw.width);
      case_set(handle, "channels_in", draw.channels_in);
      case_set(handle, "channels_out", draw.channels_out);
      case_set(handle, "gap", draw.gap);
      case_set(handle, "kernel", draw.kernel);
      case_set(handle, "stride", draw.stride);
      case_set(handle, "depthwise", draw.depthwise);
    end else if (draw.op == DescOpMul) begin
      case_set(handle, "rescale", draw.rescale);
      case_set(handle, "square", draw.square);
      if (draw.level_b >= 0) case_set(handle, "level_b", draw.level_b);
    end else begin
      case_set(handle, "rotations", draw.rotations);
      case_set(handle, "outputs", draw.outputs);
      case_set(handle, "rescale", draw.rescale);
      for (int r = 0; r < int'(draw.rotations); r++) begin
        case_set(handle, $sformatf("rot%0d", r), draw.rotation[r]);
        case_set(handle, $sformatf("conj%0d", r), draw.conjugate[r]);
      end
    end
  endfunction

  function automatic string code_name(input int unsigned code);
    case (code)
      0: return "NONE";
      1: return "DESC";
      2: return "ALIGN";
      3: return "CAPACITY";
      4: return "LEVEL";
      5: return "KEYDIR";
      6: return "AXI_RD";
      7: return "AXI_WR";
      8: return "ABORT";
      9: return "CANCELLED";
      10: return "INTERNAL";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

  // Memory: latency, stalls on every channel and per-burst jitter
  function automatic void draw_memory();
    int unsigned read_latency = random.range(1, 300);
    int unsigned write_latency = random.range(1, 200);
    int unsigned stall[5];
    int unsigned read_jitter = random.chance(50) ? random.range(1, 120) : 0;
    int unsigned write_jitter = random.chance(50) ? random.range(1, 120) : 0;
    foreach (stall[i]) stall[i] = random.chance(40) ? 0 : random.range(1, 40);
    mem.set_latency(read_latency, write_latency);
    mem.set_stalls(stall[0], stall[1], stall[2], stall[3], stall[4]);
    mem.set_jitter(read_jitter, write_jitter);
    note("test_random", $sformatf(
         "memory: read latency %0d + up to %0d, write latency %0d + up to %0d, stalls AR %0d%% R %0d%% AW %0d%% W %0d%% B %0d%%",
         read_latency, read_jitter, write_latency, write_jitter, stall[0], stall[1], stall[2],
         stall[3], stall[4]));
  endfunction

  task automatic test_random();
    draw_t draws[$];
    job_t jobs[$];
    job_t mul_jobs[$];
    job_t job;
    int handle;
    int unsigned streamed_jobs = 0;

    watchdog.set_budget(RandomSpadSlots < 128 ? 40_000_000 : 12_000_000, "random");

    // Faulted jobs run again once their fault is gone, so those seeds draw smaller jobs
    if ($test$plusargs("FAULTS")) rotation_limb_budget = FaultRotationLimbBudget;
    draw_memory();
    draw_jobs(draws);
    foreach (draws[i]) note("test_random", draw_text(i, draws[i]));

    foreach (draws[i]) begin
      handle = new_case(seed_value * 31 + i);
      setup_draw(handle, draws[i]);
      if (draws[i].after >= 0) case_set(handle, "after", jobs[draws[i].after].handle);
      case_set(handle, "tag", 32'h7a4d_0000 + i);
      if (!load_case(handle, CaseBase + i * CaseSpacing, job)) return;
      jobs.push_back(job);
      note("test_random", $sformatf("job %0d: the model expects %s", i,
                                    code_name(snk_model_expect_status(handle))));
      streamed_jobs += snk_model_streamed_calls(handle) > 0;
    end

    // MUL jobs, queued behind the others when all of those complete, otherwise in a batch of
    // their own after the stop. A fault run posts what is left after every stop by itself, so
    // there they stay in the one list.
    begin
      bit ring_completes = 1;
      bit apart;
      int first_mul = draws.size();
      foreach (jobs[i]) ring_completes &= snk_model_expect_status(jobs[i].handle) == constant("ERR_NONE");
      draw_mul_jobs(draws, ring_completes);
      apart = !ring_completes && !$test$plusargs("FAULTS");
      for (int i = first_mul; i < draws.size(); i++) begin
        note("test_random", {draw_text(i, draws[i]), ring_completes ? "" : " | second batch"});
        handle = new_case(seed_value * 31 + i);
        setup_draw(handle, draws[i]);
        if (draws[i].after >= 0)
          case_set(handle, "after", (draws[i].after < first_mul || !apart) ? jobs[draws[i].after].handle :
                                    mul_jobs[draws[i].after - first_mul].handle);
        case_set(handle, "tag", 32'h7a4d_0000 + i);
        if (!load_case(handle, CaseBase + i * CaseSpacing, job)) return;
        if (apart) mul_jobs.push_back(job);
        else jobs.push_back(job);
        note("test_random", $sformatf("job %0d: the model expects %s", i,
                                      code_name(snk_model_expect_status(handle))));
        streamed_jobs += snk_model_streamed_calls(handle) > 0;
      end
    end

    // A row aimed at the streamed placement fails when its seed draws no streamed call
    note("test_random", $sformatf("%0d jobs with a streamed call", streamed_jobs));
    if ($test$plusargs("EXPECT_STREAMED") && streamed_jobs == 0)
      fail("test_random", "no drawn job takes the streamed placement");
    if ($test$plusargs("FAULTS")) begin
      run_faults(draws, jobs);
      foreach (jobs[i]) snk_model_free(jobs[i].handle);
      return;
    end
    if ($test$plusargs("DRAW_ONLY")) return;

    ring_setup(8);
    host.write_reg("IRQ_ENABLE", host.field_value("IRQ.DONE", 1) | host.field_value("IRQ.ERROR", 1));
    foreach (jobs[i]) poison_outputs(jobs[i]);
    foreach (jobs[i]) post_job(jobs[i]);
    set_enable(1);
    doorbell();
    finish_jobs(jobs, streamed_draws() ? 30_000_000 : 5_000_000);
    if (mul_jobs.size() > 0) begin
      foreach (mul_jobs[i]) poison_outputs(mul_jobs[i]);
      foreach (mul_jobs[i]) post_job(mul_jobs[i]);
      doorbell();
      finish_jobs(mul_jobs, streamed_draws() ? 30_000_000 : 5_000_000);
    end
    foreach (jobs[i]) snk_model_free(jobs[i].handle);
    foreach (mul_jobs[i]) snk_model_free(mul_jobs[i].handle);
  endtask
