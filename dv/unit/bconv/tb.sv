// Unit test of the base converter against a direct centred sum in C and, for
// accumulated conversions, against the reference model's centred conversion
module tb;
  import snk_pkg::*;

  parameter int unsigned LANES = 8;

  localparam int unsigned LaneW = $clog2(LANES);
  localparam int unsigned MinLogN = 2 * LaneW;
  localparam int unsigned MaxLogN = MinLogN + 1;
  localparam int unsigned RateLogN = MinLogN + 2;
  localparam int unsigned MaxRows = 1 << (RateLogN - LaneW);
  localparam int unsigned TableRows = (3 * MaxBconvSources + 2 * LANES) / LANES + 2;
  localparam int unsigned SlotRows = (MaxBconvSources + 1) * MaxRows + TableRows;
  localparam int unsigned Rows = 3 * SlotRows + 8;
  localparam int unsigned RowDataW = LANES * CoeffW;
  localparam int unsigned NumPrimes = 20;
  localparam int unsigned Timeout = 400000;

  import "DPI-C" function longint unsigned ref_prime(
    input int index,
    input int from_top
  );
  import "DPI-C" function longint unsigned ref_mu(input longint unsigned q);
  import "DPI-C" function void ref_bconv_begin(
    input longint unsigned t,
    input int count
  );
  import "DPI-C" function void ref_bconv_modulus(
    input int index,
    input longint unsigned s
  );
  import "DPI-C" function longint unsigned ref_bconv_table(input int word);
  import "DPI-C" function void ref_bconv_value(
    input int index,
    input longint unsigned v
  );
  import "DPI-C" function longint unsigned ref_bconv_result();
  import "DPI-C" function void model_bconv_begin(
    input longint unsigned t,
    input int count,
    input int coeffs
  );
  import "DPI-C" function void model_bconv_modulus(
    input int index,
    input longint unsigned s
  );
  import "DPI-C" function void model_bconv_word(
    input int index,
    input int coeff,
    input longint unsigned v
  );
  import "DPI-C" function void model_bconv_run();
  import "DPI-C" function longint unsigned model_bconv_result(input int coeff);

  logic clk;
  logic rst_n;

  snk_uop_if uop ();
  snk_spad_rd_if #(.LANES(LANES)) spad_rd ();
  snk_spad_wr_if #(.LANES(LANES)) spad_wr ();

  // The unit clock is gated as the power controller gates it: on in reset,
  // while a micro-op is offered or the unit is busy, and for one cycle after
  logic        unit_clk;
  logic        clock_enable;
  logic        enable_hold;
  int unsigned gated_cycles;
  int unsigned flushes_met;

  assign clock_enable = !rst_n || uop.valid || uop.busy || enable_hold;

  always @(posedge clk) begin
    enable_hold <= !rst_n || uop.valid || uop.busy;
    if (!clock_enable) gated_cycles <= gated_cycles + 1;
  end

  snk_clk_gate u_clock_gate (
      .clk      (clk),
      .enable   (clock_enable),
      .test_en  (1'b0),
      .gated_clk(unit_clk)
  );

  snk_bconv #(
      .LANES(LANES)
  ) u_bconv (
      .clk    (unit_clk),
      .rst_n  (rst_n),
      .uop    (uop),
      .spad_rd(spad_rd),
      .spad_wr(spad_wr)
  );

  tb_spad #(
      .LANES(LANES),
      .ROWS (Rows)
  ) u_spad (
      .clk  (clk),
      .rst_n(rst_n),
      .rd   (spad_rd),
      .wr   (spad_wr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Retire and read-port monitors
  int unsigned                errors;
  logic            [TagW-1:0] retired    [$];
  longint unsigned            cycle;
  longint unsigned            first_read;
  longint unsigned            last_read;
  int unsigned                port_reads;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && uop.retire_valid) begin
      retired.push_back(uop.retire_tag);
      if (uop.retire_err != ERR_NONE) begin
        $error("bconv: retire with error %0d", uop.retire_err);
        errors++;
      end
    end
    if (rst_n && spad_rd.req_valid && spad_rd.req_ready) begin
      if (port_reads == 0) first_read <= cycle;
      last_read  <= cycle;
      port_reads <= port_reads + 1;
    end
  end

  typedef struct {
    issue_t              issue;
    int unsigned         rows;
    logic [RowDataW-1:0] expect_rows[$];
  } case_t;

  longint unsigned            low_primes   [NumPrimes];
  longint unsigned            high_primes  [NumPrimes];
  logic            [TagW-1:0] next_tag;
  int unsigned                checked_rows;
  int unsigned                negatives;

  // A source word below s, often on either side of the centre or at an end
  function automatic longint unsigned pick_value(longint unsigned s);
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return s - 1;
      2: return (s - 1) / 2;
      3: return (s + 1) / 2;
      default: return {$urandom, $urandom} % s;
    endcase
  endfunction

  // Conversion of S sources onto t, laid out in slot number slot
  task automatic prepare(output case_t item, input int unsigned slot, input int unsigned count,
                         input longint unsigned t, input bit t_low, input int unsigned log_n,
                         input bit whole);
    int unsigned     limb_rows = 1 << (log_n - LaneW);
    int unsigned     base = 3 + slot * SlotRows;
    int unsigned     table_row = base;
    int unsigned     src_row = base + TableRows;
    int unsigned     dst_row = src_row + count * limb_rows;
    int unsigned     group = count + $urandom_range(2 * LANES);
    int unsigned     first;
    int unsigned     rows;
    longint unsigned moduli                                    [MaxBconvSources];
    int unsigned     used                                      [              $];
    issue_t          issue;

    if (whole) begin
      first = 0;
      rows  = limb_rows;
    end else begin
      first = $urandom_range(limb_rows - 1);
      rows  = $urandom_range(limb_rows - first, 1);
    end

    // Distinct source primes from both ends of the range, none equal to t
    ref_bconv_begin(t, int'(count));
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned pick;
      bit          top;
      do begin
        pick = $urandom_range(2 * NumPrimes - 1);
        top  = pick >= NumPrimes;
      end while ((pick inside {used}) || (pick % NumPrimes == 0 && top != t_low));
      used.push_back(pick);
      moduli[i] = top ? high_primes[pick-NumPrimes] : low_primes[pick];
      ref_bconv_modulus(int'(i), moduli[i]);
    end

    // Table region: moduli at word 0, the group at word imm, other words random
    for (int unsigned row = 0; row < TableRows; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        int unsigned word = row * LANES + lane;
        longint unsigned value = {$urandom, $urandom} % (64'd1 << CoeffW);
        if (word < count) value = moduli[word];
        if (word >= group && word <= group + count) value = ref_bconv_table(int'(word - group));
        u_spad.poke(table_row + row, lane, value);
      end
    end

    // Sources, and the expected rows from the direct centred sum
    for (int unsigned i = 0; i < count; i++) begin
      for (int unsigned row = 0; row < limb_rows; row++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          u_spad.poke(src_row + i * limb_rows + row, lane, pick_value(moduli[i]));
        end
      end
    end
    item.expect_rows.delete();
    for (int unsigned row = 0; row < limb_rows; row++) begin
      logic [RowDataW-1:0] expect_row;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        longint unsigned value;
        for (int unsigned i = 0; i < count; i++) begin
          value = u_spad.peek(src_row + i * limb_rows + row, lane);
          if (2 * value > moduli[i]) negatives++;
          ref_bconv_value(int'(i), value);
        end
        value = ref_bconv_result();
        expect_row[lane*CoeffW+:CoeffW] = value[CoeffW-1:0];
        u_spad.poke(dst_row + row, lane, {$urandom, $urandom} % t);
      end
      item.expect_rows.push_back(
          (row >= first && row < first + rows) ? expect_row : u_spad.mem[dst_row+row]);
    end

    issue = '0;
    issue.tag = next_tag;
    next_tag++;
    issue.prime.q = t[CoeffW-1:0];
    issue.prime.mu = ref_mu(t) [MuW-1:0];
    issue.uop.unit = UNIT_BCONV;
    issue.uop.op = BconvOpConvert;
    issue.uop.log_n = LogNW'(log_n);
    issue.uop.first_row = LimbRowW'(first);
    issue.uop.num_rows = (LimbRowW + 1)'(rows);
    issue.uop.src[0].valid = 1'b1;
    issue.uop.src[0].row = SpadRowW'(src_row);
    issue.uop.src[1].valid = 1'b1;
    issue.uop.src[1].row = SpadRowW'(table_row);
    issue.uop.dst[0].valid = 1'b1;
    issue.uop.dst[0].row = SpadRowW'(dst_row);
    issue.uop.galois = GaloisW'(1);
    issue.uop.imm = CoeffW'(group);
    issue.uop.count = 6'(count);
    item.issue = issue;
    item.rows = limb_rows;
  endtask

  // An accumulated conversion: the table and the S sources laid out as for a
  // conversion, the partial sum after the sources or just before them, and the
  // expected rows from the reference model's conversion of all S sources
  typedef struct {
    int unsigned         count;
    longint unsigned     t;
    int unsigned         log_n;
    int unsigned         table_row;
    int unsigned         src_row;
    int unsigned         partial_row;
    int unsigned         group;
    int unsigned         first;
    int unsigned         rows;
    int unsigned         limb_rows;
    int unsigned         order[$];
    logic [RowDataW-1:0] expect_rows[$];
  } accum_t;

  int unsigned accumulated_steps;

  task automatic prepare_accumulated(output accum_t item, input int unsigned slot,
                                     input int unsigned count, input longint unsigned t,
                                     input bit t_low, input int unsigned log_n, input bit whole,
                                     input bit partial_first);
    int unsigned     limb_rows = 1 << (log_n - LaneW);
    int unsigned     base = 3 + slot * SlotRows;
    longint unsigned moduli                           [MaxBconvSources];
    int unsigned     used                             [              $];

    item.count = count;
    item.t = t;
    item.log_n = log_n;
    item.limb_rows = limb_rows;
    item.table_row = base;
    item.group = count + $urandom_range(2 * LANES);
    if (partial_first) begin
      item.partial_row = base + TableRows;
      item.src_row = item.partial_row + limb_rows;
    end else begin
      item.src_row = base + TableRows;
      item.partial_row = item.src_row + count * limb_rows;
    end
    if (whole) begin
      item.first = 0;
      item.rows  = limb_rows;
    end else begin
      item.first = $urandom_range(limb_rows - 1);
      item.rows  = $urandom_range(limb_rows - item.first, 1);
    end
    item.order.delete();
    for (int unsigned i = 0; i < count; i++) begin
      item.order.push_back(i);
    end

    // Distinct source primes from both ends of the range, none equal to t
    ref_bconv_begin(t, int'(count));
    model_bconv_begin(t, int'(count), int'(limb_rows * LANES));
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned pick;
      bit          top;
      do begin
        pick = $urandom_range(2 * NumPrimes - 1);
        top  = pick >= NumPrimes;
      end while ((pick inside {used}) || (pick % NumPrimes == 0 && top != t_low));
      used.push_back(pick);
      moduli[i] = top ? high_primes[pick-NumPrimes] : low_primes[pick];
      ref_bconv_modulus(int'(i), moduli[i]);
      model_bconv_modulus(int'(i), moduli[i]);
    end

    // Table: moduli at word 0, the group at word imm[15:0], other words random
    for (int unsigned row = 0; row < TableRows; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        int unsigned word = row * LANES + lane;
        longint unsigned value = {$urandom, $urandom} % (64'd1 << CoeffW);
        if (word < count) value = moduli[word];
        if (word >= item.group && word <= item.group + count) begin
          value = ref_bconv_table(int'(word - item.group));
        end
        u_spad.poke(item.table_row + row, lane, value);
      end
    end

    // Sources, and a partial-sum region of stale words that the first source overwrites
    for (int unsigned i = 0; i < count; i++) begin
      for (int unsigned row = 0; row < limb_rows; row++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          longint unsigned value = pick_value(moduli[i]);
          u_spad.poke(item.src_row + i * limb_rows + row, lane, value);
          model_bconv_word(int'(i), int'(row * LANES + lane), value);
          if (2 * value > moduli[i]) negatives++;
        end
      end
    end
    for (int unsigned row = 0; row < limb_rows; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        u_spad.poke(item.partial_row + row, lane, {$urandom, $urandom} % t);
      end
    end

    // The model's conversion, which the direct sum must also give
    model_bconv_run();
    item.expect_rows.delete();
    for (int unsigned row = 0; row < limb_rows; row++) begin
      logic [RowDataW-1:0] expect_row;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        longint unsigned value = model_bconv_result(int'(row * LANES + lane));
        for (int unsigned i = 0; i < count; i++) begin
          ref_bconv_value(int'(i), u_spad.peek(item.src_row + i * limb_rows + row, lane));
        end
        if (ref_bconv_result() != value) begin
          $error("bconv: the model and the direct sum differ at row %0d lane %0d", row, lane);
          errors++;
        end
        expect_row[lane*CoeffW+:CoeffW] = value[CoeffW-1:0];
      end
      item.expect_rows.push_back(
          (row >= item.first && row < item.first + item.rows) ?
                                 expect_row : u_spad.mem[item.partial_row+row]);
    end
  endtask

  // Accumulating micro-op of source i, the first of its conversion without src[2]
  function automatic issue_t accumulate_issue(input accum_t item, input int unsigned source,
                                              input bit first);
    issue_t issue;
    issue = '0;
    issue.tag = next_tag;
    next_tag++;
    issue.prime.q = item.t[CoeffW-1:0];
    issue.prime.mu = ref_mu(item.t) [MuW-1:0];
    issue.uop.unit = UNIT_BCONV;
    issue.uop.op = BconvOpAccumulate;
    issue.uop.log_n = LogNW'(item.log_n);
    issue.uop.first_row = LimbRowW'(item.first);
    issue.uop.num_rows = (LimbRowW + 1)'(item.rows);
    issue.uop.src[0].valid = 1'b1;
    issue.uop.src[0].row = SpadRowW'(item.src_row + source * item.limb_rows);
    issue.uop.src[1].valid = 1'b1;
    issue.uop.src[1].row = SpadRowW'(item.table_row);
    if (!first) begin
      issue.uop.src[2].valid = 1'b1;
      issue.uop.src[2].row   = SpadRowW'(item.partial_row);
    end
    issue.uop.dst[0].valid = 1'b1;
    issue.uop.dst[0].row = SpadRowW'(item.partial_row);
    issue.uop.galois = GaloisW'(1);
    issue.uop.imm = CoeffW'((source << 16) | item.group);
    issue.uop.count = 6'(item.count);
    return issue;
  endfunction

  task automatic check_accumulated(input accum_t item, input string name);
    for (int unsigned row = 0; row < item.limb_rows; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        longint unsigned got = u_spad.peek(item.partial_row + row, lane);
        longint unsigned want = 64'(item.expect_rows[row][lane*CoeffW+:CoeffW]);
        if (got != want) begin
          if (errors < 40) begin
            $display("ERROR: bconv %s: S %0d row %0d lane %0d got %h want %h", name, item.count,
                     row, lane, got, want);
          end
          errors++;
        end
      end
      checked_rows++;
    end
  endtask

  // Run the accumulated conversions side by side, one source of each in turn,
  // in the order each one holds. Source k of a target is sent once source k-1
  // of the same target has retired, as the scoreboard would hold it, so the
  // micro-ops of different targets overlap in the unit. Conversions in ahead
  // are sent first and checked at the end, and with measure the read port is
  // timed over the last micro-op alone.
  task automatic run_accumulated(input accum_t items[$], input string name, input case_t ahead[$],
                                 input bit measure = 1'b0);
    int unsigned sent;
    int unsigned last_sent   [$];
    int unsigned steps;
    real         utilisation;
    retired.delete();
    sent = 0;
    foreach (ahead[i]) begin
      send(ahead[i].issue);
      sent++;
    end
    steps = 0;
    foreach (items[i]) begin
      last_sent.push_back(0);
      if (items[i].count > steps) steps = items[i].count;
    end
    for (int unsigned step = 0; step < steps; step++) begin
      foreach (items[i]) begin
        if (step < items[i].count) begin
          if (step != 0) begin
            wait_count(last_sent[i] + 1);
          end
          if (measure && step + 1 == items[i].count && i == items.size() - 1) begin
            port_reads = 0;
          end
          send(accumulate_issue(items[i], items[i].order[step], step == 0));
          last_sent[i] = sent;
          sent++;
          accumulated_steps++;
        end
      end
    end
    wait_retired(sent);
    foreach (ahead[i]) begin
      check(ahead[i], name);
    end
    foreach (items[i]) begin
      check_accumulated(items[i], name);
    end
    if (measure) begin
      utilisation = real'(port_reads) / real'(last_read - first_read + 1);
      $display("bconv %s: %0d reads in %0d cycles, port busy %0.3f", name, port_reads,
               last_read - first_read + 1, utilisation);
      if (utilisation < 0.99) begin
        $error("bconv %s: read port idle while rows remained", name);
        errors++;
      end
    end
  endtask

  task automatic wait_count(input int unsigned count);
    int unsigned waited = 0;
    while (retired.size() < count && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    if (retired.size() < count) begin
      $fatal(1, "bconv: %0d of %0d micro-ops retired", retired.size(), count);
    end
  endtask

  // One target, accumulated in each given order of its sources
  task automatic accumulate_orders(input int unsigned count, input bit t_low,
                                   input int unsigned log_n, input bit whole,
                                   input int unsigned orders, input string name);
    accum_t items[$];
    accum_t item;
    case_t  none [$];
    prepare_accumulated(item, 0, count, t_low ? low_primes[1] : high_primes[1], t_low, log_n, whole,
                        orders % 2 == 1);
    for (int unsigned trial = 0; trial < orders; trial++) begin
      if (trial == 1) begin
        item.order.reverse();
      end else if (trial > 1) begin
        item.order.shuffle();
      end
      for (int unsigned row = 0; row < item.limb_rows; row++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (row < item.first || row >= item.first + item.rows) continue;
          u_spad.poke(item.partial_row + row, lane, {$urandom, $urandom} % item.t);
        end
      end
      items.delete();
      items.push_back(item);
      run_accumulated(items, $sformatf("%s order %0d", name, trial), none);
    end
  endtask

  // Every order of three sources, each a permutation of 0, 1, 2
  task automatic accumulate_permutations(input bit t_low, input int unsigned log_n);
    accum_t items[$];
    accum_t item;
    case_t none[$];
    int unsigned permutations[6][3] = '{
        '{0, 1, 2},
        '{0, 2, 1},
        '{1, 0, 2},
        '{1, 2, 0},
        '{2, 0, 1},
        '{2, 1, 0}
    };
    prepare_accumulated(item, 0, 3, t_low ? low_primes[2] : high_primes[2], t_low, log_n, 1'b1,
                        t_low);
    foreach (permutations[p]) begin
      item.order.delete();
      for (int unsigned k = 0; k < 3; k++) item.order.push_back(permutations[p][k]);
      items.delete();
      items.push_back(item);
      run_accumulated(items, $sformatf("three sources permutation %0d", p), none);
    end
  endtask

  // Drive just after the falling edge, so that ready is seen as the rising edge
  // will see it
  task automatic send(input issue_t issue, input bit at_once = 1'b0);
    if (!at_once) @(negedge clk);
    uop.valid = 1'b1;
    uop.issue = issue;
    #1;
    while (!uop.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    uop.valid = 1'b0;
  endtask

  task automatic wait_retired(input int unsigned count);
    int unsigned waited = 0;
    while (retired.size() < count && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    // A hang ends the test here instead of waiting out every later micro-op
    if (retired.size() < count) begin
      $fatal(1, "bconv: %0d of %0d micro-ops retired", retired.size(), count);
    end
    repeat (2) @(posedge clk);
    if (retired.size() > count) begin
      $error("bconv: %0d retires for %0d micro-ops", retired.size(), count);
      errors++;
    end
    if (uop.busy) begin
      $error("bconv: busy after the last retire");
      errors++;
    end
  endtask

  task automatic check(input case_t item, input string name);
    int unsigned dst_row = int'(item.issue.uop.dst[0].row);
    for (int unsigned row = 0; row < item.rows; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        longint unsigned got = u_spad.peek(dst_row + row, lane);
        longint unsigned want = 64'(item.expect_rows[row][lane*CoeffW+:CoeffW]);
        if (got != want) begin
          if (errors < 40) begin
            $display("ERROR: bconv %s: S %0d row %0d lane %0d got %h want %h", name,
                     item.issue.uop.count, row, lane, got, want);
          end
          errors++;
        end
      end
      checked_rows++;
    end
  endtask

  task automatic run_batch(input case_t items[$], input string name, input bit sent = 1'b0);
    if (!sent) retired.delete();
    if (!sent) foreach (items[i]) send(items[i].issue);
    wait_retired(items.size());
    foreach (items[i]) begin
      if (i < retired.size() && retired[i] != items[i].issue.tag) begin
        $error("bconv %s: retire %0d has tag %0d, expected %0d", name, i, retired[i],
               items[i].issue.tag);
        errors++;
      end
      check(items[i], name);
    end
  endtask

  task automatic run_one(input int unsigned count, input bit t_low, input int unsigned log_n,
                         input bit whole, input string name);
    case_t items[$];
    case_t item;
    items.delete();
    prepare(item, 0, count, t_low ? low_primes[0] : high_primes[0], t_low, log_n, whole);
    items.push_back(item);
    run_batch(items, name);
  endtask

  // One source row a cycle with no stalls
  task automatic measure(input int unsigned count, input string name);
    real utilisation;
    port_reads = 0;
    run_one(count, 1'b0, RateLogN, 1'b1, name);
    utilisation = real'(port_reads) / real'(last_read - first_read + 1);
    $display("bconv %s: %0d reads in %0d cycles, port busy %0.3f", name, port_reads,
             last_read - first_read + 1, utilisation);
    if (utilisation < 0.99) begin
      $error("bconv %s: read port idle while rows remained", name);
      errors++;
    end
  endtask

  // Two conversions back to back: the second loads its table while the first
  // still reads, so the read port stays busy across the boundary
  task automatic measure_pair(input string name);
    case_t items[$];
    real utilisation;
    items.delete();
    for (int unsigned slot = 0; slot < 2; slot++) begin
      case_t item;
      prepare(item, slot, 4, high_primes[0], 1'b0, RateLogN, 1'b1);
      items.push_back(item);
    end
    retired.delete();
    port_reads = 0;
    send(items[0].issue);
    send(items[1].issue, 1'b1);
    run_batch(items, name, 1'b1);
    utilisation = real'(port_reads) / real'(last_read - first_read + 1);
    $display("bconv %s: %0d reads in %0d cycles, port busy %0.3f", name, port_reads,
             last_read - first_read + 1, utilisation);
    if (utilisation < 0.97) begin
      $error("bconv %s: read port idle between micro-ops", name);
      errors++;
    end
  endtask

  // A stopping job raises flush after raise_after cycles of a conversion,
  // while the next one is already offered, so it can meet the table loads, the
  // source reads or the last rows draining. The unit must take the offered one
  // too and retire each once, and the flush holds until the unit is quiet, as
  // the dispatcher holds it. The clock then stops, and a conversion of the
  // next job must come out bit-exact.
  task automatic run_flush(input int unsigned raise_after);
    case_t       running;
    case_t       offered;
    case_t       next_item;
    case_t       items                     [$];
    int unsigned waited = 0;
    int unsigned gated_before;
    bit          t_low = $urandom_range(1);
    prepare(running, 0, $urandom_range(6, 1), t_low ? low_primes[0] : high_primes[0], t_low,
            RateLogN, 1'b1);
    prepare(offered, 1, $urandom_range(6, 1), t_low ? high_primes[1] : low_primes[1], !t_low,
            MinLogN, 1'b0);
    retired.delete();
    send(running.issue);
    fork
      send(offered.issue, 1'b1);
      begin
        repeat (raise_after) @(posedge clk);
        @(negedge clk);
        uop.flush = 1'b1;
        if (uop.busy) flushes_met++;
      end
    join
    while ((retired.size() < 2 || uop.busy) && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    uop.flush = 1'b0;
    if (retired.size() != 2 || retired[0] != running.issue.tag ||
        retired[1] != offered.issue.tag) begin
      $error("bconv flush: %0d retires across the flush, expected tags %0d and %0d",
             retired.size(), running.issue.tag, offered.issue.tag);
      errors++;
    end
    gated_before = gated_cycles;
    repeat (16) @(posedge clk);
    if (gated_cycles - gated_before < 8) begin
      $error("bconv flush: clock not stopped after the flush");
      errors++;
    end
    prepare(next_item, 2, $urandom_range(6, 1), t_low ? low_primes[2] : high_primes[2], t_low,
            RateLogN, 1'b1);
    items.push_back(next_item);
    run_batch(items, "after flush");
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    checked_rows = 0;
    negatives = 0;
    accumulated_steps = 0;
    next_tag = '0;
    cycle = 0;
    port_reads = 0;
    uop.valid = 1'b0;
    uop.issue = '0;
    uop.flush = 1'b0;
    gated_cycles = 0;
    flushes_met = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int unsigned i = 0; i < NumPrimes; i++) begin
      low_primes[i]  = ref_prime(int'(i), 0);
      high_primes[i] = ref_prime(int'(i), 1);
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    u_spad.min_latency = 8;
    u_spad.max_latency = 8;
    measure(1, "rescale rate");
    measure(4, "four source rate");
    measure_pair("back to back rate");

    // Rescale, three and four sources, the most sources, random counts; t at both ends
    u_spad.rd_stall_pct = 25;
    u_spad.wr_stall_pct = 25;
    u_spad.min_latency  = 2;
    u_spad.max_latency  = 12;
    for (int unsigned t_low = 0; t_low < 2; t_low++) begin
      for (int unsigned log_n = MinLogN; log_n <= MaxLogN; log_n++) begin
        run_one(1, t_low[0], log_n, 1'b1, "rescale");
        run_one(3, t_low[0], log_n, 1'b0, "three sources");
        run_one(4, t_low[0], log_n, 1'b1, "four sources");
        run_one($urandom_range(MaxBconvSources, 1), t_low[0], log_n, 1'b0, "random sources");
      end
      run_one(MaxBconvSources, t_low[0], MinLogN, 1'b0, "most sources");
    end

    // A write port that is mostly stalled fills the output queue
    u_spad.wr_stall_pct = 85;
    run_one(1, 1'b0, RateLogN, 1'b1, "slow writes rescale");
    run_one(2, 1'b1, RateLogN, 1'b1, "slow writes two sources");
    u_spad.wr_stall_pct = 25;

    // Back to back, so that a table reloads while the last rows drain
    for (int unsigned round = 0; round < 3; round++) begin
      case_t items[$];
      items.delete();
      for (int unsigned slot = 0; slot < 2; slot++) begin
        case_t item;
        automatic bit t_low = $urandom_range(1);
        prepare(item, slot, $urandom_range(5, 1), t_low ? low_primes[0] : high_primes[0], t_low,
                MinLogN, 1'b0);
        items.push_back(item);
      end
      run_batch(items, "batch");
    end

    // Accumulated conversions against the model: one source alone, every order
    // of three, and 2 to 32 sources in their order, reversed and shuffled, with
    // the partial sum before or after the sources
    u_spad.rd_stall_pct = 25;
    u_spad.wr_stall_pct = 25;
    for (int unsigned t_low = 0; t_low < 2; t_low++) begin
      for (int unsigned log_n = MinLogN; log_n <= MaxLogN; log_n++) begin
        accumulate_orders(1, t_low[0], log_n, 1'b1, 1, "accumulated one source");
        accumulate_orders(2, t_low[0], log_n, 1'b1, 2, "accumulated two sources");
        accumulate_permutations(t_low[0], log_n);
        accumulate_orders(4, t_low[0], log_n, 1'b0, 3, "accumulated four sources, some rows");
        accumulate_orders($urandom_range(31, 5), t_low[0], log_n, 1'b1, 4,
                          "accumulated random sources");
      end
      accumulate_orders(MaxBconvSources, t_low[0], MinLogN, 1'b1, 4, "accumulated most sources");
    end

    // Two targets fed from their own sources side by side, after a conversion
    // that still reads when the first accumulation arrives
    for (int unsigned round = 0; round < 3; round++) begin
      accum_t items[$];
      case_t ahead[$];
      case_t convert;
      items.delete();
      ahead.delete();
      prepare(convert, 2, $urandom_range(5, 1), high_primes[3], 1'b0, MinLogN, 1'b1);
      ahead.push_back(convert);
      for (int unsigned slot = 0; slot < 2; slot++) begin
        accum_t item;
        automatic bit t_low = (slot + round) % 2 == 1;
        prepare_accumulated(item, slot, $urandom_range(6, 1),
                            t_low ? low_primes[3] : high_primes[4], t_low, MinLogN, 1'b1,
                            round == slot);
        item.order.shuffle();
        items.push_back(item);
      end
      run_accumulated(items, "two targets", ahead);
    end

    // Two row reads an output row and no idle port cycle
    u_spad.rd_stall_pct = 0;
    u_spad.wr_stall_pct = 0;
    u_spad.min_latency  = 8;
    u_spad.max_latency  = 8;
    begin
      accum_t items[$];
      accum_t item;
      case_t  none [$];
      prepare_accumulated(item, 0, 3, high_primes[1], 1'b0, RateLogN, 1'b1, 1'b0);
      items.push_back(item);
      run_accumulated(items, "accumulate rate", none, 1'b1);
    end
    u_spad.rd_stall_pct = 25;
    u_spad.wr_stall_pct = 25;
    u_spad.min_latency  = 2;
    u_spad.max_latency  = 12;

    // Flush in mid-conversion, from its table loads to its last writes
    for (int unsigned round = 0; round < 8; round++) begin
      run_flush($urandom_range(6 * MaxRows + TableRows + 40, 1));
    end

    // Reset in mid-traffic, then a micro-op in the first cycle after it
    begin
      case_t item;
      case_t next_item;
      case_t items[$];
      items.delete();
      prepare(item, 0, 4, high_primes[0], 1'b0, MinLogN, 1'b1);
      send(item.issue);
      prepare(next_item, 1, 3, low_primes[0], 1'b1, MinLogN, 1'b0);
      repeat ($urandom_range(40, 5)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      if (uop.busy !== 1'b0) begin
        $error("bconv: busy not cleared by reset");
        errors++;
      end
      retired.delete();
      send(next_item.issue, 1'b1);
      items.push_back(next_item);
      run_batch(items, "after reset", 1'b1);
    end

    $display(
        "bconv: %0d rows checked, %0d centred negatives, %0d accumulating micro-ops, %0d flushes met a busy unit, %0d errors",
        checked_rows, negatives, accumulated_steps, flushes_met, errors);
    if (errors == 0 && checked_rows > 0 && negatives > 0 && accumulated_steps > 0 &&
        flushes_met > 0) begin
      $display("TEST PASSED");
    end else $display("TEST FAILED");
    $finish;
  end

endmodule
