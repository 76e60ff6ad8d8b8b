// Plan walk test: every walk's slot count, the streamed choice and the pool bases against the
// specification's rule, on the full and the reduced build
module tb_plan;
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;

  localparam int unsigned RandomCases = 400;
  localparam int unsigned MaxPlanCycles = 2000;
  localparam int unsigned MaxTrials = 256;
  localparam int unsigned StopCases = 40;
  localparam int unsigned MaxDraws = 20000;

  // Try kinds as the plan and the reference number them
  localparam int TryResident = 0;
  localparam int TrySpill = 1;
  localparam int TrySpillOut = 2;
  localparam int TrySearch = 3;
  localparam int TryExtra = 4;
  localparam int TryFinal = 5;
  localparam int Capacity = -1;

  import "DPI-C" function void plan_ref_run(
    input int lanes,
    input int banks,
    input int bank_rows,
    input int log_n,
    input int q_limbs,
    input int special,
    input int alpha,
    input int digits,
    input int outputs,
    input int rotations,
    input int unit_weight,
    input int rescale,
    input int keyed,
    input int tables_packed,
    input int meets,
    input int meets_elsewhere,
    input int mul
  );
  import "DPI-C" function int plan_ref_num_trials();
  import "DPI-C" function int plan_ref_mul_offset();
  import "DPI-C" function void plan_ref_trial(
    input  int i,
    output int kind,
    output int size,
    output int targets,
    output int buffer,
    output int slots,
    output int fits
  );
  import "DPI-C" function void plan_ref_result(
    output int fits,
    output int kind,
    output int size,
    output int groups,
    output int targets,
    output int buffer,
    output int copy,
    output int limbs
  );
  import "DPI-C" function void plan_ref_pool(
    input  int pool,
    output int first,
    output int slots
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Call shape, shared by both builds
  logic [ LogNW-1:0] log_n;
  logic [CountW-1:0] num_q;
  logic [CountW-1:0] num_special;
  logic [CountW-1:0] alpha;
  logic [CountW-1:0] digits;
  logic [CountW-1:0] outputs;
  logic [CountW-1:0] inner_outputs;
  logic              after;
  logic              unit_weight;
  logic [CountW-1:0] ring_set_slots;
  logic              rescale;
  logic              packed_tables;
  logic              keyed;
  logic              overlap_done;
  logic              input_meets;
  logic              input_meets_elsewhere;
  logic              mul;

  // One plan a build: 0 is the full build, 1 the reduced one
  localparam int NumBuilds = 2;
  localparam int BuildLanes[NumBuilds] = '{64, 8};
  localparam int BuildBanks[NumBuilds] = '{64, 8};
  localparam int BuildRows[NumBuilds] = '{512, 4096};

  logic                start       [NumBuilds];
  logic                stop        [NumBuilds];
  logic                done        [NumBuilds];
  logic                fits        [NumBuilds];
  logic                spill       [NumBuilds];
  logic                spill_out   [NumBuilds];
  logic                stream      [NumBuilds];
  logic [  CountW-1:0] group_size  [NumBuilds];
  logic [  CountW-1:0] groups      [NumBuilds];
  logic [  CountW-1:0] targets     [NumBuilds];
  logic                second_buf  [NumBuilds];
  logic                copy_input  [NumBuilds];
  logic [ WsLimbW-1:0] limbs       [NumBuilds];
  logic [ WsLimbW-1:0] mul_offset  [NumBuilds];
  logic [SpadRowW-1:0] base_row    [NumBuilds] [NumPools];

  // Walk results as each plan checks them
  logic                checking    [NumBuilds];
  int                  check_kind  [NumBuilds];
  int                  check_size  [NumBuilds];
  int                  check_target[NumBuilds];
  int                  check_buffer[NumBuilds];
  int                  check_slots [NumBuilds];
  int                  check_fits  [NumBuilds];

  for (genvar b = 0; b < NumBuilds; b++) begin : g_build
    snk_seq_plan #(
        .LANES    (BuildLanes[b]),
        .BANKS    (BuildBanks[b]),
        .BANK_ROWS(BuildRows[b])
    ) u_plan (
        .clk                  (clk),
        .rst_n                (rst_n),
        .start                (start[b]),
        .stop                 (stop[b]),
        .log_n                (log_n),
        .num_q                (num_q),
        .num_special          (num_special),
        .alpha                (alpha),
        .digits               (digits),
        .outputs              (outputs),
        .inner_outputs        (inner_outputs),
        .after                (after),
        .unit_weight          (unit_weight),
        .ring_set_slots       (ring_set_slots),
        .rescale              (rescale),
        .packed_tables        (packed_tables),
        .keyed                (keyed),
        .allow_spill          (keyed && num_special != '0),
        .overlap_done         (overlap_done),
        .input_meets          (input_meets),
        .input_meets_elsewhere(input_meets_elsewhere),
        .mul                  (mul),
        .done                 (done[b]),
        .fits                 (fits[b]),
        .spill                (spill[b]),
        .spill_out            (spill_out[b]),
        .stream               (stream[b]),
        .group_size           (group_size[b]),
        .groups               (groups[b]),
        .down_targets         (targets[b]),
        .second_buffer        (second_buf[b]),
        .copy_input           (copy_input[b]),
        .stream_limbs         (limbs[b]),
        .copy_offset          (mul_offset[b]),
        .base_row             (base_row[b])
    );

    assign checking[b] = (int'(u_plan.state) == 2);  // PlanCheck
    assign check_kind[b] = int'(u_plan.try_kind);
    assign check_size[b] = int'(u_plan.trial_size);
    assign check_target[b] = int'(u_plan.trial_targets);
    assign check_buffer[b] = int'(u_plan.trial_buffer);
    assign check_slots[b] = int'(u_plan.cursor);
    assign check_fits[b] = int'(u_plan.walk_fits);
  end

  int errors = 0;
  int cases_run = 0;
  int max_cycles = 0;
  int walk_cycles = 0;

  // Walks of the running case as the plan made them
  int got_kind[MaxTrials];
  int got_size[MaxTrials];
  int got_target[MaxTrials];
  int got_buffer[MaxTrials];
  int got_slots[MaxTrials];
  int got_fits[MaxTrials];
  int got_count;
  string name;

  task automatic fail(input string text);
    $error("%s: %s", name, text);
    errors++;
  endtask

  // Shape of one call: build, N, n, k, dnum with the context's top level, O, R and flags
  typedef struct {
    int build;
    int log_n;
    int n;
    int top;
    int k;
    int dnum;
    int outputs;
    int rotations;
    int unit_weight;
    int rescale;
    int keyed;
    int tables_packed;
    int meets;
    int meets_elsewhere;
    int mul;
  } shape_t;

  shape_t shape;

  // Call shape onto the plan inputs
  task automatic drive_shape(input shape_t s);
    int a, d;
    a = (s.top + s.dnum - 1) / s.dnum;
    d = (s.n + a - 1) / a;
    log_n <= LogNW'(s.log_n);
    num_q <= CountW'(s.n);
    num_special <= CountW'(s.k);
    alpha <= CountW'(a);
    digits <= CountW'(d);
    outputs <= CountW'(s.outputs);
    after <= s.outputs > s.rotations;
    inner_outputs <= CountW'(s.outputs > s.rotations ? s.rotations : s.outputs);
    unit_weight <= s.unit_weight != 0;
    ring_set_slots <= CountW'(2 * d + ((s.outputs > s.rotations || s.unit_weight != 0) ? 0 :
                                       s.outputs));
    rescale <= s.rescale != 0;
    packed_tables <= s.tables_packed != 0;
    keyed <= s.keyed != 0;
    input_meets <= s.meets != 0;
    input_meets_elsewhere <= s.meets_elsewhere != 0;
    mul <= s.mul != 0;
    overlap_done <= 1'b0;
  endtask

  // Walks of a plan whose start was taken at the last edge, up to its done
  task automatic capture_walk(input int b, input int overlap_delay);
    int cycles;
    got_count = 0;
    cycles = 0;
    while (!done[b] && cycles < 4 * MaxPlanCycles) begin
      if (cycles >= overlap_delay) overlap_done <= 1'b1;
      if (checking[b] && got_count < MaxTrials) begin
        got_kind[got_count]   = check_kind[b];
        got_size[got_count]   = check_size[b];
        got_target[got_count] = check_target[b];
        got_buffer[got_count] = check_buffer[b];
        got_slots[got_count]  = check_slots[b];
        got_fits[got_count]   = check_fits[b];
        got_count++;
      end
      @(posedge clk);
      cycles++;
    end
    if (!done[b]) fail("no done");
    if (cycles > max_cycles) max_cycles = cycles;
    walk_cycles = cycles;
    if (cycles > MaxPlanCycles + overlap_delay) fail($sformatf("plan took %0d cycles", cycles));
    cases_run++;
  endtask

  task automatic run_plan(input shape_t s, input int overlap_delay);
    drive_shape(s);
    @(posedge clk);
    start[s.build] <= 1'b1;
    @(posedge clk);
    start[s.build] <= 1'b0;
    capture_walk(s.build, overlap_delay);
  endtask

  // The plan's walks and result against the reference
  task automatic compare(input shape_t s);
    int b, count, kind, size, target, buffer, slots, fit;
    int r_fits, r_kind, r_size, r_groups, r_targets, r_buffer, r_copy, r_limbs;
    int first, pool_slots, slot_rows;
    b = s.build;
    plan_ref_run(BuildLanes[b], BuildBanks[b], BuildRows[b], s.log_n, s.n, s.k,
                 (s.top + s.dnum - 1) / s.dnum, int'(digits), s.outputs, s.rotations, s.unit_weight,
                 s.rescale, s.keyed, s.tables_packed, s.meets, s.meets_elsewhere, s.mul);
    count = plan_ref_num_trials();
    if (count != got_count) fail($sformatf("%0d walks, reference %0d", got_count, count));
    for (int i = 0; i < count && i < got_count; i++) begin
      plan_ref_trial(i, kind, size, target, buffer, slots, fit);
      if (kind != got_kind[i] || slots != got_slots[i] || fit != got_fits[i] ||
          (kind >= TrySearch && (size != got_size[i] || (s.keyed != 0 &&
          (target != got_target[i] || buffer != got_buffer[i])))))
        fail($sformatf(
             "walk %0d is kind %0d J %0d T_d %0d buffer %0d: %0d slots, fits %0d; reference kind %0d J %0d T_d %0d buffer %0d: %0d slots, fits %0d",
             i,
             got_kind[i],
             got_size[i],
             got_target[i],
             got_buffer[i],
             got_slots[i],
             got_fits[i],
             kind,
             size,
             target,
             buffer,
             slots,
             fit
             ));
    end
    plan_ref_result(r_fits, r_kind, r_size, r_groups, r_targets, r_buffer, r_copy, r_limbs);
    if (int'(fits[b]) != r_fits) fail($sformatf("fits %0d, reference %0d", fits[b], r_fits));
    if (r_fits == 0) return;
    if (int'(spill[b]) != (r_kind == TrySpill || r_kind == TrySpillOut) ||
        int'(spill_out[b]) != (r_kind == TrySpillOut) || int'(stream[b]) != (r_kind == TrySearch))
      fail($sformatf(
           "placement spill %0d, outputs %0d, stream %0d; reference kind %0d",
           spill[b],
           spill_out[b],
           stream[b],
           r_kind
           ));
    if (r_kind == TrySearch && (int'(group_size[b]) != r_size || int'(groups[b]) != r_groups ||
        (s.keyed != 0 && (int'(targets[b]) != r_targets || int'(second_buf[b]) != r_buffer)) ||
        int'(copy_input[b]) != r_copy || int'(limbs[b]) != r_limbs))
      fail($sformatf(
           "J %0d H %0d T_d %0d buffer %0d copy %0d limbs %0d; reference J %0d H %0d T_d %0d buffer %0d copy %0d limbs %0d",
           group_size[b],
           groups[b],
           targets[b],
           second_buf[b],
           copy_input[b],
           limbs[b],
           r_size,
           r_groups,
           r_targets,
           r_buffer,
           r_copy,
           r_limbs
           ));
    if (r_kind == TrySearch && s.mul != 0 && int'(mul_offset[b]) != plan_ref_mul_offset())
      fail($sformatf(
           "tensor product at workspace limb %0d, reference %0d",
           mul_offset[b],
           plan_ref_mul_offset()
           ));

    // Base slot of every pool that the last walk placed
    slot_rows = (1 << s.log_n) / BuildLanes[b];
    for (int p = 0; p < NumPools; p++) begin
      plan_ref_pool(p, first, pool_slots);
      if (pool_slots != 0 && int'(base_row[b][p]) != first * slot_rows)
        fail($sformatf(
             "pool %0d at row %0d, reference slot %0d (row %0d)",
             p,
             base_row[b][p],
             first,
             first * slot_rows
             ));
    end
  endtask

  // The slot count of a walk that the specification states
  task automatic expect_walk(input int kind, input int size, input int target, input int buffer,
                             input int slots);
    for (int i = 0; i < got_count; i++) begin
      if (got_kind[i] == kind && (kind < TrySearch || (got_size[i] == size &&
          (target == 0 || (got_target[i] == target && got_buffer[i] == buffer))))) begin
        if (got_slots[i] != slots)
          fail($sformatf(
               "walk kind %0d J %0d T_d %0d buffer %0d takes %0d slots, stated %0d",
               kind,
               size,
               target,
               buffer,
               got_slots[i],
               slots
               ));
        return;
      end
    end
    fail($sformatf(
         "no walk kind %0d J %0d T_d %0d buffer %0d, stated at %0d slots",
         kind,
         size,
         target,
         buffer,
         slots
         ));
  endtask

  task automatic expect_no_walk(input int kind);
    for (int i = 0; i < got_count; i++)
      if (got_kind[i] == kind) fail($sformatf("walk of kind %0d made", kind));
  endtask

  // The placement and streamed result that the specification states
  task automatic expect_result(input int kind, input int size, input int group_count,
                               input int target, input int buffer, input int slots,
                               input int stated_limbs, input int copy);
    int b;
    b = shape.build;
    if (kind == Capacity) begin
      if (fits[b]) fail("fits, stated CAPACITY");
      return;
    end
    if (!fits[b]) begin
      fail("CAPACITY, stated to fit");
      return;
    end
    if (kind == TrySearch) begin
      if (!stream[b]) fail("not streamed");
      if (int'(group_size[b]) != size || int'(groups[b]) != group_count)
        fail($sformatf(
             "J %0d H %0d, stated J %0d H %0d", group_size[b], groups[b], size, group_count));
      if (target != 0 && (int'(targets[b]) != target || int'(second_buf[b]) != buffer))
        fail($sformatf(
             "T_d %0d buffer %0d, stated T_d %0d buffer %0d",
             targets[b],
             second_buf[b],
             target,
             buffer
             ));
      if (slots != 0 && got_slots[got_count-1] != slots)
        fail($sformatf("%0d slots, stated %0d", got_slots[got_count-1], slots));
      if (stated_limbs >= 0 && int'(limbs[b]) != stated_limbs)
        fail($sformatf("%0d workspace limbs, stated %0d", limbs[b], stated_limbs));
      if (copy >= 0 && int'(copy_input[b]) != copy)
        fail($sformatf("copy %0d, stated %0d", copy_input[b], copy));
    end else begin
      if (stream[b] || spill[b] != (kind != TryResident) || spill_out[b] != (kind == TrySpillOut))
        fail($sformatf(
             "placement spill %0d outputs %0d stream %0d, stated kind %0d",
             spill[b],
             spill_out[b],
             stream[b],
             kind
             ));
    end
  endtask

  function automatic shape_t make_shape(input int build, input int log_n, input int n, input int k,
                                        input int dnum, input int rotations, input int outputs,
                                        input int unit_weight, input int rescale, input int keyed,
                                        input int tables_packed);
    shape_t s;
    s.build = build;
    s.log_n = log_n;
    s.n = n;
    s.top = 32;
    s.k = k;
    s.dnum = dnum;
    s.rotations = rotations;
    s.outputs = outputs;
    s.unit_weight = unit_weight;
    s.rescale = rescale;
    s.keyed = keyed;
    s.tables_packed = tables_packed;
    s.meets = 0;
    s.meets_elsewhere = 0;
    s.mul = 0;
    return s;
  endfunction

  // The one call of a MUL: R = 1, O = 1, unit weight, keyed, with the d1 pool
  function automatic shape_t make_mul(input int build, input int log_n, input int n, input int top,
                                      input int k, input int dnum, input int rescale,
                                      input int tables_packed);
    shape_t s;
    s = make_shape(build, log_n, n, k, dnum, 1, 1, 1, rescale, 1, tables_packed);
    s.top = top;
    s.mul = 1;
    return s;
  endfunction

  task automatic run_stated(input string case_name, input shape_t s);
    name  = case_name;
    shape = s;
    run_plan(s, 20);
    compare(s);
  endtask

  // Cases that the specification works through (interface, section "Capacity", and
  // microarchitecture, section "Streamed placement")
  task automatic stated_cases();
    shape_t s;

    // Few limbs at 2^16: 39 resident, 34 spilled, 18 streamed, 23 with the extras
    s = make_shape(0, 16, 3, 3, 1, 1, 1, 0, 0, 1, 1);
    s.top = 3;
    run_stated("few limbs", s);
    expect_walk(TryResident, 0, 0, 0, 39);
    expect_walk(TrySpill, 0, 0, 0, 34);
    expect_walk(TrySearch, 1, 1, 0, 18);
    expect_walk(TryExtra, 1, 2, 0, 20);
    expect_walk(TryExtra, 1, 2, 1, 21);
    expect_walk(TryExtra, 1, 3, 1, 23);
    expect_result(TrySearch, 1, 1, 3, 1, 23, 9, 0);

    // The same call at 32 limbs is the budget's 31-slot run
    run_stated("few limbs at 32 limbs", make_shape(0, 16, 32, 12, 3, 8, 1, 0, 0, 1, 1));
    expect_result(TrySearch, 1, 1, 5, 1, 31, 56, 0);

    // Worst legal case: 24 slots, then 26, 30 and 32 with the extras
    run_stated("worst legal case", make_shape(0, 16, 32, 12, 4, 8, 1, 0, 1, 1, 1));
    expect_walk(TrySearch, 1, 1, 0, 24);
    expect_walk(TryExtra, 1, 2, 0, 26);
    expect_walk(TryExtra, 1, 2, 1, 30);
    expect_walk(TryExtra, 1, 3, 1, 32);
    expect_result(TrySearch, 1, 1, 3, 1, 32, -1, 0);

    // The extras stop at the first that does not fit: at 2^15 a second target takes 70 of
    // 64 slots, so the second buffer (53) is never tried
    s = make_shape(0, 15, 2, 1, 1, 9, 9, 0, 0, 1, 1);
    s.top = 2;
    run_stated("extras stop at the first miss", s);
    expect_walk(TrySearch, 9, 1, 0, 52);
    expect_walk(TryExtra, 9, 2, 0, 70);
    for (int i = 0; i < got_count; i++)
      if (got_kind[i] == TryExtra && got_buffer[i] != 0) fail("second buffer tried after a miss");
    expect_result(TrySearch, 9, 1, 1, 0, 52, 20, 0);

    // Calls of the standard CONV at 2^16, level 31, k = 12, dnum 3
    run_stated("kernel call", make_shape(0, 16, 32, 12, 3, 9, 32, 0, 0, 1, 1));
    expect_walk(TryResident, 0, 0, 0, 392);
    expect_walk(TrySpill, 0, 0, 0, 155);
    expect_walk(TrySearch, 3, 1, 0, 26);
    expect_walk(TrySearch, 4, 1, 0, 30);
    expect_walk(TrySearch, 5, 1, 0, 34);
    expect_result(TrySearch, 3, 3, 2, 0, 32, 2252, 0);

    run_stated("channel sum", make_shape(0, 16, 32, 12, 3, 2, 1, 1, 0, 1, 1));
    expect_walk(TryResident, 0, 0, 0, 150);
    expect_walk(TrySpill, 0, 0, 0, 115);
    expect_result(TrySearch, 1, 1, 0, 0, 31, 56, 0);

    run_stated("last channel sum", make_shape(0, 16, 32, 12, 3, 2, 1, 1, 1, 1, 1));
    expect_walk(TryResident, 0, 0, 0, 215);
    expect_walk(TrySpill, 0, 0, 0, 180);
    expect_walk(TrySpillOut, 0, 0, 0, 117);
    expect_result(TrySearch, 1, 1, 0, 0, 31, 120, 0);

    run_stated("placement of group 0", make_shape(0, 16, 31, 12, 3, 1, 1, 0, 0, 0, 1));
    expect_walk(TryResident, 0, 0, 0, 153);
    expect_no_walk(TrySpill);
    expect_result(TrySearch, 1, 1, 0, 0, 12, 0, 0);

    run_stated("placement of later groups", make_shape(0, 16, 31, 12, 3, 1, 1, 0, 0, 1, 1));
    expect_walk(TryResident, 0, 0, 0, 153);
    expect_walk(TrySpill, 0, 0, 0, 119);
    expect_result(TrySearch, 1, 1, 0, 0, 31, 55, 0);

    run_stated("final rescale", make_shape(0, 16, 31, 12, 3, 1, 1, 1, 1, 0, 1));
    expect_walk(TryResident, 0, 0, 0, 210);
    expect_no_walk(TrySpill);
    expect_result(TrySearch, 1, 1, 0, 0, 12, 62, 0);

    // An output over the input: 29 slots with J = 3 and 33 with J = 4, copied in three groups
    s = make_shape(0, 16, 32, 12, 3, 8, 8, 0, 0, 1, 1);
    s.meets = 1;
    run_stated("outputs over the input", s);
    expect_walk(TrySearch, 3, 1, 0, 29);
    expect_walk(TrySearch, 4, 1, 0, 33);
    expect_result(TrySearch, 3, 3, 1, 0, 29, 268, 1);

    s.outputs = 2;
    run_stated("two outputs, one over the input", s);
    expect_result(TrySearch, 2, 1, 2, 1, 31, 80, 0);

    s.outputs = 8;
    s.rescale = 1;
    run_stated("outputs over the input with RESCALE", s);
    expect_walk(TrySearch, 3, 1, 0, 31);
    expect_walk(TrySearch, 4, 1, 0, 35);
    expect_result(TrySearch, 3, 3, 0, 0, 0, 716, 0);

    // Reduced build at 2^12
    run_stated("reduced 32 limbs with RESCALE", make_shape(1, 12, 32, 12, 3, 3, 2, 0, 1, 1, 1));
    expect_walk(TryResident, 0, 0, 0, 329);
    expect_walk(TrySpill, 0, 0, 0, 257);
    expect_walk(TrySpillOut, 0, 0, 0, 129);
    expect_walk(TrySearch, 1, 1, 0, 41);
    expect_walk(TrySearch, 2, 1, 0, 49);
    expect_result(TrySearch, 2, 1, 0, 0, 0, 208, 0);

    run_stated("reduced weights after ModDown", make_shape(1, 12, 32, 20, 4, 8, 9, 0, 0, 1, 0));
    expect_walk(TrySearch, 1, 1, 0, 49);
    expect_walk(TrySearch, 2, 1, 0, 49);
    expect_walk(TrySearch, 3, 1, 0, 57);
    expect_walk(TrySearch, 4, 1, 0, 57);
    expect_walk(TrySearch, 5, 1, 0, 65);
    expect_result(TrySearch, 4, 2, 0, 0, 0, 944, 0);

    s = make_shape(1, 12, 5, 3, 2, 4, 2, 0, 0, 1, 1);
    s.top = 6;
    run_stated("reduced spilled", s);
    expect_walk(TryResident, 0, 0, 0, 65);
    expect_walk(TrySpill, 0, 0, 0, 54);
    expect_result(TrySpill, 0, 0, 0, 0, 0, 0, 0);

    run_stated("full 32 limbs at 2^12", make_shape(0, 12, 32, 12, 3, 3, 2, 0, 1, 1, 1));
    expect_walk(TryResident, 0, 0, 0, 329);
    expect_result(TryResident, 0, 0, 0, 0, 0, 0, 0);

    // Largest streamed placement at J = 1: keyed, dnum 4, RESCALE, five weights before ModDown
    run_stated("largest full 2^12", make_shape(0, 12, 32, 20, 4, 5, 5, 0, 1, 1, 0));
    expect_walk(TrySearch, 1, 1, 0, 49);
    run_stated("largest full 2^13", make_shape(0, 13, 32, 20, 4, 5, 5, 0, 1, 1, 0));
    expect_walk(TrySearch, 1, 1, 0, 41);
    run_stated("largest full 2^14", make_shape(0, 14, 32, 12, 4, 5, 5, 0, 1, 1, 1));
    expect_walk(TrySearch, 1, 1, 0, 27);
    run_stated("largest full 2^15", make_shape(0, 15, 32, 12, 4, 5, 5, 0, 1, 1, 1));
    expect_walk(TrySearch, 1, 1, 0, 25);
    run_stated("largest full 2^16", make_shape(0, 16, 32, 12, 4, 5, 5, 0, 1, 1, 1));
    expect_walk(TrySearch, 1, 1, 0, 24);
    run_stated("largest reduced 2^12", make_shape(1, 12, 32, 20, 4, 5, 5, 0, 1, 1, 0));
    expect_walk(TrySearch, 1, 1, 0, 49);

    // MUL at 2^14, 12 limbs, k = 4, dnum 3 with RESCALE: 113 of 128 slots, resident
    run_stated("MUL resident at 2^14", make_mul(0, 14, 12, 12, 4, 3, 1, 1));
    expect_walk(TryResident, 0, 0, 0, 113);
    expect_result(TryResident, 0, 0, 0, 0, 0, 0, 0);

    // The same MUL at 32 limbs, k = 12 on the reduced build: 41 slots at J = 1 and
    // 216 workspace limbs, the tensor product after the call's own 120
    run_stated("MUL streamed on the reduced build", make_mul(1, 12, 32, 32, 12, 3, 1, 1));
    expect_walk(TrySearch, 1, 1, 0, 41);
    expect_result(TrySearch, 1, 1, 0, 0, 0, 216, 0);
    if (mul_offset[1] != WsLimbW'(120))
      fail($sformatf("tensor product at workspace limb %0d, stated 120", mul_offset[1]));

    // A MUL without RESCALE never copies its input, even with the output over it
    s = make_mul(1, 12, 32, 32, 12, 3, 0, 1);
    s.meets = 1;
    s.meets_elsewhere = 1;
    run_stated("MUL streamed over its input", s);
    expect_result(TrySearch, 1, 1, 0, 0, 0, -1, 0);

    // Level 0, spilled and deep calls on the full build
    run_stated("MUL at level 0", make_mul(0, 14, 1, 12, 4, 3, 0, 1));
    run_stated("MUL at 2^16 with 32 limbs", make_mul(0, 16, 32, 32, 12, 3, 1, 1));
    run_stated("MUL at 2^15 with a short digit", make_mul(0, 15, 10, 12, 4, 3, 1, 0));
  endtask

  // Random shapes within the ranges
  // Build, ring degree and context, drawn first for every kind of call
  function automatic void draw_context(ref shape_t s);
    s.build = $urandom_range(3) == 0 ? 1 : 0;
    s.log_n = s.build == 1 ? 12 : 12 + $urandom_range(4);
    s.top = 1 + $urandom_range(31);
    s.n = 1 + $urandom_range(s.top - 1);
    s.k = 1 + $urandom_range(11);
    s.dnum = 1 + $urandom_range(s.top < 4 ? s.top - 1 : 3);
  endfunction

  // Table packing and the output's overlap with the input, drawn last
  function automatic void draw_layout(ref shape_t s);
    s.tables_packed = $urandom_range(2) != 0;
    s.meets = $urandom_range(1);
    s.meets_elsewhere = s.meets && $urandom_range(1);
  endfunction

  function automatic shape_t draw_shape();
    shape_t s;
    draw_context(s);
    s.rotations = 1 + $urandom_range($urandom_range(1) ? 63 : 9);
    s.outputs = 1 + $urandom_range($urandom_range(1) ? 63 : 9);
    s.unit_weight = $urandom_range(3) == 0;
    s.rescale = $urandom_range(1);
    s.keyed = $urandom_range(4) != 0;
    draw_layout(s);
    s.mul = 0;
    return s;
  endfunction

  function automatic shape_t draw_mul();
    shape_t s;
    draw_context(s);
    s.rotations = 1;
    s.outputs = 1;
    s.unit_weight = 1;
    s.rescale = $urandom_range(1);
    s.keyed = 1;
    draw_layout(s);
    s.mul = 1;
    return s;
  endfunction

  // Random MUL calls, drawn after the other random cases
  task automatic random_mul_cases();
    shape_t s;
    for (int c = 0; c < RandomCases / 4; c++) begin
      s = draw_mul();
      name = $sformatf("random MUL %0d", c);
      shape = s;
      run_plan(s, $urandom_range(80));
      compare(s);
    end
  endtask

  // Random calls within the ranges against the reference
  task automatic random_cases();
    shape_t s;
    for (int c = 0; c < RandomCases; c++) begin
      s = draw_shape();
      name = $sformatf("random %0d", c);
      shape = s;
      run_plan(s, $urandom_range(80));
      compare(s);
    end
  endtask

  // Placement of a shape by the reference, spilled outputs counted as spilled, or Capacity
  function automatic int reference_kind(input shape_t s);
    int a, r_fits, r_kind, r_size, r_groups, r_targets, r_buffer, r_copy, r_limbs;
    a = (s.top + s.dnum - 1) / s.dnum;
    plan_ref_run(BuildLanes[s.build], BuildBanks[s.build], BuildRows[s.build], s.log_n, s.n, s.k, a,
                 (s.n + a - 1) / a, s.outputs, s.rotations, s.unit_weight, s.rescale, s.keyed,
                 s.tables_packed, s.meets, s.meets_elsewhere, s.mul);
    plan_ref_result(r_fits, r_kind, r_size, r_groups, r_targets, r_buffer, r_copy, r_limbs);
    if (r_fits == 0) return Capacity;
    return r_kind == TrySpillOut ? TrySpill : r_kind;
  endfunction

  // A drawn shape of one build that the reference places as aimed
  task automatic draw_placed(input int build, input int kind, output shape_t s);
    for (int i = 0; i < MaxDraws; i++) begin
      s = draw_shape();
      if (s.build == build && reference_kind(s) == kind) return;
    end
    fail($sformatf("no shape of build %0d placed as kind %0d in %0d draws", build, kind, MaxDraws));
  endtask

  // No done from a stop until the next start is taken
  logic stopped[NumBuilds];

  for (genvar b = 0; b < NumBuilds; b++) begin : g_stopped
    always @(posedge clk) begin
      if (!rst_n) begin
        stopped[b] <= 1'b0;
      end else begin
        if (stopped[b] && done[b]) fail($sformatf("done of build %0d after a stop", b));
        if (stop[b]) stopped[b] <= 1'b1;
        else if (start[b]) stopped[b] <= 1'b0;
      end
    end
  end

  // Stop a walk of a resident, spilled or streamed shape after 0 cycles up to past its end, then
  // start another shape after a gap of 0 cycles upwards and check that walk as any other
  task automatic stop_cases();
    shape_t first, next;
    int b, kind, length, overlap_delay, stop_after, stop_cycles, gap, points, past_end, gap_zero;
    int longest_gap, placed[NumBuilds][3];
    points = 0;
    past_end = 0;
    gap_zero = 0;
    longest_gap = 0;
    for (int i = 0; i < NumBuilds; i++) for (int j = 0; j < 3; j++) placed[i][j] = 0;
    for (int c = 0; c < StopCases * 3 * NumBuilds; c++) begin
      b = c % NumBuilds;
      kind = c / NumBuilds % 3 == 0 ? TryResident : c / NumBuilds % 3 == 1 ? TrySpill : TrySearch;
      draw_placed(b, kind, first);

      // Whole walk first, for its length
      name  = $sformatf("stop %0d, whole walk", c);
      shape = first;
      run_plan(first, $urandom_range(80));
      length = walk_cycles;
      compare(first);

      next = $urandom_range(3) == 0 ? draw_mul() : draw_shape();
      next.build = b;
      if (b == 1) next.log_n = 12;
      overlap_delay = $urandom_range(80);
      stop_after = $urandom_range(length + 8);
      stop_cycles = 1 + $urandom_range(3);
      gap = $urandom_range(3) == 0 ? 0 : $urandom_range(40);

      // Stopped walk
      name = $sformatf("stop %0d after %0d of %0d cycles, gap %0d", c, stop_after, length, gap);
      drive_shape(first);
      @(posedge clk);
      start[b] <= 1'b1;
      @(posedge clk);
      start[b] <= 1'b0;
      for (int i = 0; i < stop_after; i++) begin
        if (i >= overlap_delay) overlap_done <= 1'b1;
        @(posedge clk);
      end
      stop[b] <= 1'b1;
      repeat (stop_cycles) @(posedge clk);
      stop[b] <= 1'b0;
      repeat (gap) @(posedge clk);

      // Next walk, started after the gap
      shape = next;
      drive_shape(next);
      start[b] <= 1'b1;
      @(posedge clk);
      start[b] <= 1'b0;
      capture_walk(b, $urandom_range(80));
      compare(next);

      points++;
      placed[b][c/NumBuilds%3]++;
      if (stop_after >= length) past_end++;
      if (gap == 0) gap_zero++;
      if (gap > longest_gap) longest_gap = gap;
    end
    $display(
        "tb_plan: %0d stop points (full build %0d resident, %0d spilled, %0d streamed; reduced %0d, %0d, %0d), %0d stopped past the walk's end, %0d started with no gap, gaps up to %0d",
        points, placed[0][0], placed[0][1], placed[0][2], placed[1][0], placed[1][1], placed[1][2],
        past_end, gap_zero, longest_gap);
    if (past_end == 0 || gap_zero == 0) fail("stop points miss a stop past the end or a gap of 0");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int b = 0; b < NumBuilds; b++) begin
      start[b] = 1'b0;
      stop[b]  = 1'b0;
    end
    overlap_done = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    stated_cases();
    random_cases();
    random_mul_cases();
    stop_cases();
    $display("tb_plan: %0d plans, longest %0d cycles", cases_run, max_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
