// Unit test of the modular lanes with the automorphism unit in their read path
module tb;
  import snk_pkg::*;

  parameter int unsigned LANES = 8;
  parameter int unsigned MAX_LOG_N = 12;
  parameter int unsigned LARGE_LOG_N = 2 * $clog2(LANES) + 2;

  localparam int unsigned LaneW = $clog2(LANES);
  localparam int unsigned MinLogN = 2 * LaneW;
  localparam int unsigned MaxRows = 1 << (LARGE_LOG_N - LaneW);
  localparam int unsigned Rows = 12 * MaxRows + 16;
  localparam int unsigned RowDataW = LANES * CoeffW;
  localparam int unsigned Timeout = 200000;

  import "DPI-C" function longint unsigned ref_prime(
    input int index,
    input int from_top
  );
  import "DPI-C" function longint unsigned ref_mu(input longint unsigned q);
  import "DPI-C" function void ref_limb_random(
    input int id,
    input int log_n,
    input longint unsigned q,
    input int seed
  );
  import "DPI-C" function longint unsigned ref_limb_eval(
    input int id,
    input int index
  );
  import "DPI-C" function void ref_limb_automorph(
    input int dst_id,
    input int src_id,
    input int galois
  );
  import "DPI-C" function longint unsigned ref_lane_op(
    input int op,
    input longint unsigned a,
    input longint unsigned b,
    input longint unsigned c,
    input longint unsigned k,
    input longint unsigned q
  );

  logic clk;
  logic rst_n;

  snk_uop_if uop ();
  snk_auto_rd_if #(.LANES(LANES)) auto_rd ();
  snk_spad_rd_if #(.LANES(LANES)) spad_rd ();
  snk_spad_wr_if #(.LANES(LANES)) spad_wr ();

  snk_lanes #(
      .LANES(LANES)
  ) u_lanes (
      .clk    (clk),
      .rst_n  (rst_n),
      .uop    (uop),
      .rd     (auto_rd),
      .spad_wr(spad_wr)
  );

  snk_auto #(
      .LANES    (LANES),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_auto (
      .clk     (clk),
      .rst_n   (rst_n),
      .lanes_rd(auto_rd),
      .spad_rd (spad_rd)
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
        $error("lanes: retire with error %0d", uop.retire_err);
        errors++;
      end
    end
    if (rst_n && auto_rd.req_valid && auto_rd.req_ready) begin
      if (port_reads == 0) first_read <= cycle;
      last_read  <= cycle;
      port_reads <= port_reads + 1;
    end
  end

  // One micro-op of a batch and what it should leave behind
  typedef struct {
    issue_t              issue;
    int unsigned         rows;
    logic [RowDataW-1:0] expect_rows[$];
    logic [RowDataW-1:0] before_rows[$];
  } case_t;

  longint unsigned            prime;
  logic            [TagW-1:0] next_tag;
  int unsigned                checked_rows;

  function automatic longint unsigned random_below(longint unsigned bound);
    int unsigned pick;
    pick = $urandom_range(15);
    if (pick == 0) return 0;
    if (pick == 1) return bound - 1;
    return {$urandom, $urandom} % bound;
  endfunction

  function automatic int unsigned power_mod(int unsigned base, int unsigned exponent,
                                            int unsigned modulus);
    longint unsigned result = 1;
    for (int unsigned i = 0; i < exponent; i++) result = (result * base) % modulus;
    return int'(result);
  endfunction

  // Lay out, fill and predict micro-op number slot of a batch. With block_b, b
  // is a block operand that holds only the micro-op's rows, from its own row.
  task automatic prepare(output case_t item, input int unsigned slot, input lane_op_e op,
                         input int unsigned log_n, input int unsigned galois, input bit in_place,
                         input bit whole, input bit block_b = 1'b0);
    int unsigned limb_rows = 1 << (log_n - LaneW);
    int unsigned base = 5 + slot * 4 * MaxRows;
    int unsigned a_row = base;
    int unsigned b_row = base + MaxRows;
    int unsigned c_row = base + 2 * MaxRows;
    int unsigned d_row = in_place ? c_row : base + 3 * MaxRows;
    int unsigned first;
    int unsigned count;
    longint unsigned k;
    issue_t issue;

    if (whole) begin
      first = 0;
      count = limb_rows;
    end else if (block_b) begin
      first = $urandom_range(limb_rows - 1, 1);
      count = $urandom_range(limb_rows - first, 1);
    end else begin
      first = $urandom_range(limb_rows - 1);
      count = $urandom_range(limb_rows - first, 1);
    end
    k = random_below(prime);

    // Operands: a through the reference transform, b and c random words below q
    ref_limb_random(2 * slot, log_n, prime, $urandom);
    ref_limb_automorph(2 * slot + 1, 2 * slot, galois);
    for (int unsigned row = 0; row < limb_rows; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        u_spad.poke(a_row + row, lane, ref_limb_eval(2 * slot, row * LANES + lane));
        u_spad.poke(b_row + row, lane, random_below(prime));
        u_spad.poke(c_row + row, lane, random_below(prime));
        if (!in_place) u_spad.poke(d_row + row, lane, random_below(prime));
      end
    end

    // Expected destination rows, and the rows around them that must not change
    item.expect_rows.delete();
    item.before_rows.delete();
    for (int unsigned row = 0; row < limb_rows; row++) begin
      logic [RowDataW-1:0] expect_row;
      int unsigned b_at;
      b_at = (block_b && row >= first) ? b_row + row - first : b_row + row;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        longint unsigned value;
        value = ref_lane_op(
            int'(op),
            ref_limb_eval(
                2 * slot + 1, row * LANES + lane
            ),
            u_spad.peek(
                b_at, lane
            ),
            u_spad.peek(
                c_row + row, lane
            ),
            k,
            prime
        );
        expect_row[lane*CoeffW+:CoeffW] = value[CoeffW-1:0];
      end
      item.before_rows.push_back(u_spad.mem[d_row+row]);
      item.expect_rows.push_back(
          (row >= first && row < first + count) ? expect_row : u_spad.mem[d_row+row]);
    end

    issue = '0;
    issue.tag = next_tag;
    next_tag++;
    issue.prime.q = prime[CoeffW-1:0];
    issue.prime.mu = ref_mu(prime) [MuW-1:0];
    issue.uop.unit = UNIT_LANES;
    issue.uop.op = 4'(op);
    issue.uop.log_n = LogNW'(log_n);
    issue.uop.first_row = LimbRowW'(first);
    issue.uop.num_rows = (LimbRowW + 1)'(count);
    issue.uop.src[0].valid = 1'b1;
    issue.uop.src[0].row = SpadRowW'(a_row);
    issue.uop.src[1].valid = 1'b1;
    issue.uop.src[1].block = block_b;
    issue.uop.src[1].row = SpadRowW'(b_row);
    issue.uop.src[2].valid = 1'b1;
    issue.uop.src[2].row = SpadRowW'(c_row);
    issue.uop.dst[0].valid = 1'b1;
    issue.uop.dst[0].row = SpadRowW'(d_row);
    issue.uop.galois = GaloisW'(galois);
    issue.uop.imm = k[CoeffW-1:0];
    item.issue = issue;
    item.rows = limb_rows;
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
    if (retired.size() < count) begin
      $error("lanes: %0d of %0d micro-ops retired", retired.size(), count);
      errors++;
    end
    repeat (2) @(posedge clk);
    if (retired.size() > count) begin
      $error("lanes: %0d retires for %0d micro-ops", retired.size(), count);
      errors++;
    end
    if (uop.busy) begin
      $error("lanes: busy after the last retire");
      errors++;
    end
  endtask

  task automatic check(input case_t item, input string name);
    int unsigned d_row = int'(item.issue.uop.dst[0].row);
    for (int unsigned row = 0; row < item.rows; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        longint unsigned got = u_spad.peek(d_row + row, lane);
        longint unsigned want = 64'(item.expect_rows[row][lane*CoeffW+:CoeffW]);
        if (got != want) begin
          if (errors < 40) begin
            $display("ERROR: lanes %s: op %0d g %0d row %0d lane %0d got %h want %h", name,
                     item.issue.uop.op, item.issue.uop.galois, row, lane, got, want);
          end
          errors++;
        end
      end
      checked_rows++;
    end
  endtask

  // Run a batch of micro-ops back to back and check every destination
  task automatic run_batch(input case_t items[$], input string name, input bit sent = 1'b0);
    if (!sent) retired.delete();
    if (!sent) foreach (items[i]) send(items[i].issue);
    wait_retired(items.size());
    foreach (items[i]) begin
      if (i < retired.size() && retired[i] != items[i].issue.tag) begin
        $error("lanes %s: retire %0d has tag %0d, expected %0d", name, i, retired[i],
               items[i].issue.tag);
        errors++;
      end
      check(items[i], name);
    end
  endtask

  task automatic run_one(input lane_op_e op, input int unsigned log_n, input int unsigned galois,
                         input bit in_place, input bit whole, input string name,
                         input bit block_b = 1'b0);
    case_t items[$];
    case_t item;
    prepare(item, 0, op, log_n, galois, in_place, whole, block_b);
    items.push_back(item);
    run_batch(items, name);
  endtask

  function automatic int unsigned galois_pick(int unsigned log_n, int unsigned pick);
    int unsigned two_n = 2 << log_n;
    case (pick)
      0: return 1;
      1: return 5;
      2: return power_mod(5, 2, two_n);
      3: return power_mod(5, 7, two_n);
      4: return power_mod(5, (1 << log_n) / 2 - 1, two_n);
      5: return two_n - 1;
      default: return ($urandom_range(two_n / 2 - 1) * 2) + 1;
    endcase
  endfunction

  // Throughput with no stalls: reads back to back on the lanes' read port
  task automatic measure(input lane_op_e op, input int unsigned log_n, input string name);
    real utilisation;
    port_reads = 0;
    run_one(op, log_n, galois_pick(log_n, 1), 1'b0, 1'b1, name);
    utilisation = real'(port_reads) / real'(last_read - first_read + 1);
    $display("lanes %s: %0d reads in %0d cycles, port busy %0.3f", name, port_reads,
             last_read - first_read + 1, utilisation);
    if (utilisation < 0.99) begin
      $error("lanes %s: read port idle while rows remained", name);
      errors++;
    end
  endtask

  // The operations that read b
  lane_op_e block_ops[5] = '{LOP_ADD, LOP_SUB, LOP_MUL, LOP_MAC, LOP_SUBMULC};

  initial begin
    int unsigned seed;
    errors = 0;
    checked_rows = 0;
    next_tag = '0;
    cycle = 0;
    port_reads = 0;
    uop.valid = 1'b0;
    uop.issue = '0;
    uop.flush = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    prime = ref_prime(int'(seed % 4), int'(seed % 2));

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Full-rate read port
    u_spad.min_latency = 8;
    u_spad.max_latency = 8;
    measure(LOP_COPY, LARGE_LOG_N, "copy rate");
    measure(LOP_MAC, LARGE_LOG_N, "mac rate");

    // Every operation and Galois element under stalls and random latency
    u_spad.rd_stall_pct = 25;
    u_spad.wr_stall_pct = 25;
    u_spad.min_latency  = 2;
    u_spad.max_latency  = 12;
    for (int unsigned log_n = MinLogN; log_n <= LARGE_LOG_N; log_n += 2) begin
      for (int unsigned pick = 0; pick < 7; pick++) begin
        automatic int unsigned galois = galois_pick(log_n, pick);
        run_one(LOP_COPY, log_n, galois, 1'b0, 1'b1, $sformatf("copy n%0d", log_n));
        run_one(lane_op_e'($urandom_range(9)), log_n, galois, 1'b0, 1'b0, $sformatf(
                "random op n%0d", log_n));
      end
      for (int unsigned op = 0; op < 10; op++) begin
        run_one(lane_op_e'(op), log_n, galois_pick(log_n, 7), 1'b0, 1'b0, $sformatf("op n%0d", log_n
                ));
      end
    end

    // A write port that is mostly stalled fills the output queue
    u_spad.wr_stall_pct = 85;
    run_one(LOP_MAC, LARGE_LOG_N, galois_pick(LARGE_LOG_N, 2), 1'b0, 1'b1, "slow writes mac");
    run_one(LOP_COPY, LARGE_LOG_N, galois_pick(LARGE_LOG_N, 6), 1'b0, 1'b1, "slow writes copy");
    u_spad.wr_stall_pct = 25;

    // In-place accumulation, c and d the same rows
    run_one(LOP_MAC, MinLogN, galois_pick(MinLogN, 3), 1'b1, 1'b1, "mac in place");
    run_one(LOP_MACC, MinLogN, galois_pick(MinLogN, 5), 1'b1, 1'b0, "macc in place");

    // The key or weight as a block operand, read from its own row while a reads
    // through the automorphism across the whole limb and c and d at first_row
    for (int unsigned log_n = MinLogN; log_n <= LARGE_LOG_N; log_n += 2) begin
      foreach (block_ops[i]) begin
        run_one(block_ops[i], log_n, galois_pick(log_n, i % 7), i == 3, 1'b0, $sformatf(
                "block b n%0d", log_n), 1'b1);
      end
      run_one(LOP_MAC, log_n, galois_pick(log_n, 1), 1'b1, 1'b1, $sformatf(
              "block b whole limb n%0d", log_n), 1'b1);
    end

    // Block and limb b in one batch, so that each context keeps its own kind
    for (int unsigned round = 0; round < 2; round++) begin
      case_t items[$];
      items.delete();
      for (int unsigned slot = 0; slot < 3; slot++) begin
        case_t item;
        prepare(item, slot, block_ops[$urandom_range(4)], MinLogN, galois_pick(
                MinLogN, $urandom_range(7)), slot == 1, 1'b0, slot != round);
        items.push_back(item);
      end
      run_batch(items, "block batch");
    end

    // Overlapping micro-ops of one batch
    for (int unsigned round = 0; round < 4; round++) begin
      case_t items[$];
      items.delete();
      for (int unsigned slot = 0; slot < 3; slot++) begin
        case_t item;
        prepare(item, slot, lane_op_e'($urandom_range(9)), MinLogN, galois_pick(
                MinLogN, $urandom_range(7)), slot == 1, 1'b0);
        items.push_back(item);
      end
      run_batch(items, "batch");
    end

    // Whole limbs back to back, each offered in the cycle after the last was
    // taken. Reads stall half the time and writes three quarters of it, so the
    // output queue fills and the next micro-op waits behind a held reader.
    u_spad.rd_stall_pct = 50;
    u_spad.wr_stall_pct = 75;
    for (int unsigned round = 0; round < 2; round++) begin
      case_t items[$];
      items.delete();
      for (int unsigned slot = 0; slot < 3; slot++) begin
        case_t item;
        prepare(item, slot, lane_op_e'($urandom_range(9)), LARGE_LOG_N, galois_pick(
                LARGE_LOG_N, $urandom_range(7)), slot == 2, 1'b1);
        items.push_back(item);
      end
      retired.delete();
      foreach (items[i]) send(items[i].issue, i != 0);
      run_batch(items, "back to back", 1'b1);
    end
    u_spad.rd_stall_pct = 25;
    u_spad.wr_stall_pct = 25;

    // Reset in mid-traffic, then a micro-op in the first cycle after it
    begin
      case_t item;
      case_t next_item;
      case_t items[$];
      items.delete();
      prepare(item, 0, LOP_MAC, MinLogN, galois_pick(MinLogN, 1), 1'b0, 1'b1);
      send(item.issue);
      prepare(next_item, 1, LOP_SUBMULC, MinLogN, galois_pick(MinLogN, 4), 1'b0, 1'b0);
      repeat ($urandom_range(40, 5)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      if (uop.busy !== 1'b0) begin
        $error("lanes: busy not cleared by reset");
        errors++;
      end
      retired.delete();
      send(next_item.issue, 1'b1);
      items.push_back(next_item);
      run_batch(items, "after reset", 1'b1);
    end

    $display("lanes: %0d rows checked, %0d errors", checked_rows, errors);
    if (errors == 0 && checked_rows > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
