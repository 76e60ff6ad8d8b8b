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
  // Idle read-port cycles allowed before the second pass of LOP_TENSOR1, which
  // waits for one trip from its last read through the datapath to the write
  // (31 cycles at the test's read latency of 8)
  localparam int unsigned TripCycles = 40;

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

  import "DPI-C" function longint unsigned ref_tensor(
    input int op,
    input int result,
    input longint unsigned a0,
    input longint unsigned b0,
    input longint unsigned a1,
    input longint unsigned b1,
    input longint unsigned q
  );

  logic clk;
  logic rst_n;

  snk_uop_if uop ();
  snk_auto_rd_if #(.LANES(LANES)) auto_rd ();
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

  snk_lanes #(
      .LANES(LANES)
  ) u_lanes (
      .clk    (unit_clk),
      .rst_n  (rst_n),
      .uop    (uop),
      .rd     (auto_rd),
      .spad_wr(spad_wr)
  );

  snk_auto #(
      .LANES    (LANES),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_auto (
      .clk     (unit_clk),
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
  logic            [TagW-1:0] retired      [$];
  longint unsigned            cycle;
  longint unsigned            first_read;
  longint unsigned            last_read;
  int unsigned                port_reads;
  longint unsigned            taken_cycle;
  longint unsigned            retire_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && uop.valid && uop.ready) taken_cycle <= cycle;
    if (rst_n && uop.retire_valid) begin
      retire_cycle <= cycle;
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

  // Tensor cases keep their own layout of six limbs a slot: a0, b0, a1, b1,
  // d0 and d1. The reference applies each micro-op to a copy of the scratchpad,
  // and the whole scratchpad is compared, so a stray write is caught as well.
  localparam int unsigned TensorSlotRows = 6 * MaxRows;

  logic [RowDataW-1:0] model_mem[Rows];

  function automatic int unsigned tensor_row(int unsigned slot, int unsigned limb);
    return 5 + slot * TensorSlotRows + limb * MaxRows;
  endfunction

  function automatic longint unsigned model_word(int unsigned row, int unsigned lane);
    return 64'(model_mem[row][lane*CoeffW+:CoeffW]);
  endfunction

  task automatic tensor_fill(input int unsigned slot);
    for (int unsigned row = tensor_row(slot, 0); row < tensor_row(slot, 6); row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        u_spad.poke(row, lane, random_below(prime));
      end
    end
  endtask

  task automatic model_start();
    foreach (model_mem[row]) model_mem[row] = u_spad.mem[row];
  endtask

  // Results of a micro-op from the model as it stood before it, then written.
  // Operations other than the tensor pair are modelled with Galois element 1 only.
  task automatic model_apply(input issue_t issue);
    uop_t op = issue.uop;
    longint unsigned q = 64'(issue.prime.q);
    int unsigned first = int'(op.first_row);
    int unsigned count = int'(op.num_rows);
    logic [RowDataW-1:0] d0[$];
    logic [RowDataW-1:0] d1[$];
    logic [RowDataW-1:0] row_d0;
    logic [RowDataW-1:0] row_d1;

    if (!(op.op inside {LOP_TENSOR0, LOP_TENSOR1}) && op.galois != GaloisW'(1)) begin
      $error("lanes: the tensor model takes Galois element 1 only");
      errors++;
    end
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned row = first + i;
      int unsigned b_row = int'(op.src[1].row) + (op.src[1].block ? i : row);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        longint unsigned a0 = model_word(int'(op.src[0].row) + row, lane);
        longint unsigned b0 = model_word(b_row, lane);
        longint unsigned a1 = model_word(int'(op.src[2].row) + row, lane);
        longint unsigned b1 = model_word(int'(op.src[3].row) + row, lane);
        longint unsigned value[2];
        if (op.op inside {LOP_TENSOR0, LOP_TENSOR1}) begin
          value[0] = ref_tensor(int'(op.op), 0, a0, b0, a1, b1, q);
          value[1] = ref_tensor(int'(op.op), 1, a0, b0, a1, b1, q);
        end else begin
          value[0] = ref_lane_op(int'(op.op), a0, b0, a1, 64'(op.imm), q);
          value[1] = 0;
        end
        row_d0[lane*CoeffW+:CoeffW] = value[0][CoeffW-1:0];
        row_d1[lane*CoeffW+:CoeffW] = value[1][CoeffW-1:0];
      end
      d0.push_back(row_d0);
      d1.push_back(row_d1);
    end
    for (int unsigned i = 0; i < count; i++) begin
      model_mem[int'(op.dst[0].row)+first+i] = d0[i];
      if (op.op == LOP_TENSOR0) model_mem[int'(op.dst[1].row)+first+i] = d1[i];
    end
  endtask

  task automatic model_check(input string name);
    int unsigned wrong = 0;
    foreach (model_mem[row]) begin
      if (u_spad.mem[row] !== model_mem[row]) begin
        if (errors < 40) begin
          $display("ERROR: lanes %s: row %0d got %h want %h", name, row, u_spad.mem[row],
                   model_mem[row]);
        end
        errors++;
        wrong++;
      end
    end
    checked_rows += Rows - wrong;
  endtask

  function automatic issue_t lane_issue(input lane_op_e op, input int unsigned log_n,
                                        input int unsigned first, input int unsigned count);
    issue_t issue = '0;
    issue.tag = next_tag;
    next_tag++;
    issue.prime.q = prime[CoeffW-1:0];
    issue.prime.mu = ref_mu(prime) [MuW-1:0];
    issue.uop.unit = UNIT_LANES;
    issue.uop.op = 4'(op);
    issue.uop.log_n = LogNW'(log_n);
    issue.uop.first_row = LimbRowW'(first);
    issue.uop.num_rows = (LimbRowW + 1)'(count);
    issue.uop.galois = GaloisW'(1);
    return issue;
  endfunction

  function automatic operand_t operand_at(input int unsigned row);
    operand_t operand = '0;
    operand.valid = 1'b1;
    operand.row   = SpadRowW'(row);
    return operand;
  endfunction

  // A tensor micro-op on slot's limbs. A square names a0 and a1 again for b0
  // and b1, and in place writes d0 over a0 and d1 over a1.
  function automatic issue_t tensor_issue(input lane_op_e op, input int unsigned log_n,
                                          input int unsigned slot, input int unsigned first,
                                          input int unsigned count, input bit in_place,
                                          input bit square, input bit block_b = 1'b0);
    issue_t issue = lane_issue(op, log_n, first, count);
    issue.uop.src[0] = operand_at(tensor_row(slot, 0));
    issue.uop.src[1] = operand_at(tensor_row(slot, square ? 0 : 1));
    issue.uop.src[2] = operand_at(tensor_row(slot, 2));
    issue.uop.src[3] = operand_at(tensor_row(slot, square ? 2 : 3));
    issue.uop.dst[0] = operand_at(tensor_row(slot, in_place ? 0 : 4));
    issue.uop.src[1].block = block_b;
    if (op == LOP_TENSOR0) issue.uop.dst[1] = operand_at(tensor_row(slot, in_place ? 2 : 5));
    return issue;
  endfunction

  // Rows of a micro-op: a random range, or rows rows from a random first row
  function automatic void pick_rows(input int unsigned log_n, input int unsigned rows,
                                    output int unsigned first, output int unsigned count);
    int unsigned limb_rows = 1 << (log_n - LaneW);
    if (rows == 0) begin
      first = $urandom_range(limb_rows - 1);
      count = $urandom_range(limb_rows - first, 1);
    end else begin
      first = $urandom_range(limb_rows - rows);
      count = rows;
    end
  endfunction

  // Micro-ops without a dependency between them, back to back
  task automatic run_model(input issue_t issues[$], input string name);
    model_start();
    foreach (issues[i]) model_apply(issues[i]);
    retired.delete();
    foreach (issues[i]) send(issues[i]);
    wait_retired(issues.size());
    foreach (issues[i]) begin
      if (i < retired.size() && retired[i] != issues[i].tag) begin
        $error("lanes %s: retire %0d has tag %0d, expected %0d", name, i, retired[i],
               issues[i].tag);
        errors++;
      end
    end
    model_check(name);
  endtask

  task automatic run_tensor(input lane_op_e op, input int unsigned log_n, input int unsigned rows,
                            input bit in_place, input bit square, input string name,
                            input bit block_b = 1'b0);
    issue_t issues[$];
    int unsigned first;
    int unsigned count;
    pick_rows(log_n, rows, first, count);
    tensor_fill(0);
    issues.push_back(tensor_issue(op, log_n, 0, first, count, in_place, square, block_b));
    run_model(issues, name);
  endtask

  function automatic bit has_retired(input logic [TagW-1:0] tag);
    foreach (retired[i]) if (retired[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Returns at a falling edge, so that a micro-op can be offered at once
  task automatic wait_tag(input logic [TagW-1:0] tag);
    int unsigned waited = 0;
    bit done = has_retired(tag);
    while (!done && waited < Timeout) begin
      @(posedge clk);
      waited++;
      done = has_retired(tag);
    end
    @(negedge clk);
  endtask

  // The tensor step of a limb as the expander emits it: LOP_TENSOR1 into d1,
  // LOP_TENSOR0 into d0 and d2, then a multiply-accumulate of d1 by a constant
  // and a multiply of d2 by a constant. Each micro-op is offered as soon as
  // the scoreboard would issue it: LOP_TENSOR0 at once unless it overwrites
  // the inputs, and the others once their producer has retired.
  task automatic run_tensor_step(input int unsigned log_n, input int unsigned rows,
                                 input bit in_place, input bit square, input string name);
    issue_t issues[$];
    issue_t tensor1;
    issue_t tensor0;
    issue_t scale_d1;
    issue_t scale_d2;
    int unsigned first;
    int unsigned count;
    pick_rows(log_n, rows, first, count);
    tensor_fill(0);
    tensor_fill(1);
    tensor1 = tensor_issue(LOP_TENSOR1, log_n, 0, first, count, 1'b0, square);
    tensor1.uop.dst[0] = operand_at(tensor_row(1, 2));
    tensor0 = tensor_issue(LOP_TENSOR0, log_n, 0, first, count, in_place, square);
    scale_d1 = lane_issue(LOP_MACC, log_n, first, count);
    scale_d1.uop.src[0] = tensor1.uop.dst[0];
    scale_d1.uop.src[2] = operand_at(tensor_row(1, 0));
    scale_d1.uop.dst[0] = operand_at(tensor_row(1, 0));
    scale_d1.uop.imm = CoeffW'(random_below(prime));
    scale_d2 = lane_issue(LOP_MULC, log_n, first, count);
    scale_d2.uop.src[0] = tensor0.uop.dst[1];
    scale_d2.uop.dst[0] = operand_at(tensor_row(1, 1));
    scale_d2.uop.imm = CoeffW'(random_below(prime));
    issues = '{tensor1, tensor0, scale_d1, scale_d2};

    model_start();
    foreach (issues[i]) model_apply(issues[i]);
    retired.delete();
    send(tensor1);
    if (in_place) wait_tag(tensor1.tag);
    send(tensor0, 1'b1);
    wait_tag(tensor1.tag);
    send(scale_d1, 1'b1);
    wait_tag(tensor0.tag);
    send(scale_d2, 1'b1);
    wait_retired(issues.size());
    foreach (issues[i]) begin
      if (i < retired.size() && retired[i] != issues[i].tag) begin
        $error("lanes %s: retire %0d has tag %0d, expected %0d", name, i, retired[i],
               issues[i].tag);
        errors++;
      end
    end
    model_check(name);
  endtask

  // Cycles of a whole-limb tensor micro-op from the cycle it is taken to its
  // retire, with a read port at full rate. Its reads must run back to back
  // apart from one trip through the read path and the datapath before the
  // second pass of LOP_TENSOR1.
  task automatic measure_tensor(input lane_op_e op, input int unsigned log_n);
    issue_t issues[$];
    int unsigned rows = 1 << (log_n - LaneW);
    int unsigned reads = (op == LOP_TENSOR1) ? 5 * rows : 4 * rows;
    longint unsigned cycles;
    tensor_fill(0);
    issues.push_back(tensor_issue(op, log_n, 0, 0, rows, 1'b0, 1'b0));
    port_reads = 0;
    run_model(issues, $sformatf("tensor%0d rate", int'(op == LOP_TENSOR1)));
    cycles = retire_cycle - taken_cycle;
    $display("lanes tensor%0d n%0d: %0d rows, %0d reads in %0d cycles, %0d cycles to retire",
             int'(op == LOP_TENSOR1), log_n, rows, port_reads, last_read - first_read + 1, cycles);
    if (port_reads != reads) begin
      $error("lanes tensor: %0d reads, expected %0d", port_reads, reads);
      errors++;
    end
    if (last_read - first_read + 1 > reads + ((op == LOP_TENSOR1) ? TripCycles : 0)) begin
      $error("lanes tensor: read port idle while rows remained");
      errors++;
    end
  endtask

  // A stopping job raises flush after raise_after cycles of a micro-op, while
  // the next one is already offered. The unit must take that one too and
  // retire each once, and the flush holds until the unit is quiet, as the
  // dispatcher holds it. The clock then stops, and a micro-op of the next job
  // must come out bit-exact.
  task automatic flush_pair(input issue_t running, input issue_t offered,
                            input int unsigned raise_after, input string name);
    int unsigned waited = 0;
    int unsigned gated_before;
    retired.delete();
    send(running);
    fork
      send(offered, 1'b1);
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
    if (retired.size() != 2 || retired[0] != running.tag || retired[1] != offered.tag) begin
      $error("lanes %s: %0d retires across the flush, expected tags %0d and %0d", name,
             retired.size(), running.tag, offered.tag);
      errors++;
    end
    gated_before = gated_cycles;
    repeat (16) @(posedge clk);
    if (gated_cycles - gated_before < 8) begin
      $error("lanes %s: clock not stopped after the flush", name);
      errors++;
    end
  endtask

  task automatic run_flush(input int unsigned raise_after);
    case_t running;
    case_t offered;
    case_t next_items[$];
    case_t next_item;
    prepare(running, 0, lane_op_e'($urandom_range(9)), LARGE_LOG_N, galois_pick(
            LARGE_LOG_N, $urandom_range(7)), 1'b0, 1'b1);
    prepare(offered, 1, lane_op_e'($urandom_range(9)), MinLogN, galois_pick(
            MinLogN, $urandom_range(7)), 1'b0, 1'b0);
    flush_pair(running.issue, offered.issue, raise_after, "flush");
    prepare(next_item, 2, lane_op_e'($urandom_range(9)), LARGE_LOG_N, galois_pick(
            LARGE_LOG_N, $urandom_range(7)), 1'b0, 1'b1);
    next_items.push_back(next_item);
    run_batch(next_items, "after flush");
  endtask

  // The same with a LOP_TENSOR1 running, so that the flush can meet its first
  // pass, the wait for that pass's writes or its second pass
  task automatic run_flush_tensor(input int unsigned raise_after);
    issue_t next_issues[$];
    tensor_fill(0);
    tensor_fill(1);
    flush_pair(tensor_issue(LOP_TENSOR1, LARGE_LOG_N, 0, 0, MaxRows, 1'b0, 1'b0), tensor_issue(
               LOP_TENSOR0, MinLogN, 1, 0, 1 << (MinLogN - LaneW), 1'b0, 1'b0), raise_after,
               "tensor flush");
    next_issues.push_back(tensor_issue(LOP_TENSOR1, LARGE_LOG_N, 1, 0, MaxRows, 1'b0, 1'b0));
    run_model(next_issues, "tensor after flush");
  endtask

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
    gated_cycles = 0;
    flushes_met = 0;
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
    measure_tensor(LOP_TENSOR0, LARGE_LOG_N);
    measure_tensor(LOP_TENSOR1, LARGE_LOG_N);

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

    // Tensor micro-ops on random rows, in place, as squares and with a block b0
    for (int unsigned log_n = MinLogN; log_n <= LARGE_LOG_N; log_n += 2) begin
      automatic int unsigned limb_rows = 1 << (log_n - LaneW);
      run_tensor(LOP_TENSOR0, log_n, 0, 1'b0, 1'b0, $sformatf("tensor0 n%0d", log_n));
      run_tensor(LOP_TENSOR1, log_n, 0, 1'b0, 1'b0, $sformatf("tensor1 n%0d", log_n));
      run_tensor(LOP_TENSOR0, log_n, limb_rows, 1'b0, 1'b0, $sformatf("tensor0 whole n%0d", log_n));
      run_tensor(LOP_TENSOR1, log_n, limb_rows, 1'b0, 1'b0, $sformatf("tensor1 whole n%0d", log_n));
      run_tensor(LOP_TENSOR0, log_n, 0, 1'b1, 1'b0, $sformatf("tensor0 in place n%0d", log_n));
      run_tensor(LOP_TENSOR0, log_n, 0, 1'b0, 1'b1, $sformatf("tensor0 square n%0d", log_n));
      run_tensor(LOP_TENSOR1, log_n, 0, 1'b0, 1'b1, $sformatf("tensor1 square n%0d", log_n));
      run_tensor(LOP_TENSOR0, log_n, limb_rows, 1'b1, 1'b1, $sformatf(
                 "tensor0 square in place n%0d", log_n));
      run_tensor(LOP_TENSOR0, log_n, 0, 1'b0, 1'b0, $sformatf("tensor0 block n%0d", log_n), 1'b1);
      run_tensor(LOP_TENSOR1, log_n, 0, 1'b0, 1'b0, $sformatf("tensor1 block n%0d", log_n), 1'b1);
      run_tensor_step(log_n, 0, 1'b0, 1'b0, $sformatf("tensor step n%0d", log_n));
      run_tensor_step(log_n, limb_rows, 1'b1, 1'b0, $sformatf("tensor step in place n%0d", log_n));
      run_tensor_step(log_n, 0, 1'b1, 1'b1, $sformatf("tensor step square n%0d", log_n));
    end

    // One and two rows, so that the second pass of LOP_TENSOR1 reads rows whose
    // writes have only just been accepted
    for (int unsigned rows = 1; rows <= 2; rows++) begin
      for (int unsigned round = 0; round < 4; round++) begin
        run_tensor(LOP_TENSOR1, MinLogN, rows, 1'b0, round[0], $sformatf("tensor1 %0d rows", rows));
        run_tensor(LOP_TENSOR0, MinLogN, rows, round[1], round[0], $sformatf(
                   "tensor0 %0d rows", rows));
      end
    end

    // Independent tensor micro-ops back to back, and a mostly stalled write port
    for (int unsigned round = 0; round < 2; round++) begin
      automatic int unsigned limb_rows = 1 << (MinLogN - LaneW);
      issue_t issues[$];
      tensor_fill(0);
      tensor_fill(1);
      issues.delete();
      issues.push_back(tensor_issue(LOP_TENSOR1, MinLogN, round, 0, limb_rows, 1'b0, 1'b0));
      issues.push_back(tensor_issue(LOP_TENSOR0, MinLogN, 1 - round, 0, limb_rows, round[0], 1'b0));
      run_model(issues, "tensor batch");
    end
    u_spad.wr_stall_pct = 85;
    run_tensor(LOP_TENSOR1, LARGE_LOG_N, 1 << (LARGE_LOG_N - LaneW), 1'b0, 1'b0,
               "slow writes tensor1");
    run_tensor_step(LARGE_LOG_N, 0, 1'b1, 1'b0, "slow writes tensor step");
    u_spad.wr_stall_pct = 25;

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

    // Flush in mid-micro-op, from its first reads to its last writes
    for (int unsigned round = 0; round < 6; round++) begin
      run_flush($urandom_range(MaxRows * 3, 1));
      run_flush_tensor($urandom_range(MaxRows * 5 + TripCycles, 1));
    end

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

    // Reset during a LOP_TENSOR1, after 1 to all of the rows of its first pass
    // have been written, so mostly while its second pass waits for them, then
    // a LOP_TENSOR0 in the first cycle after the reset
    for (int unsigned round = 0; round < 4; round++) begin
      automatic int unsigned limb_rows = 1 << (MinLogN - LaneW);
      int unsigned writes_before;
      int unsigned reset_after;
      issue_t interrupted;
      issue_t next_issues[$];
      tensor_fill(0);
      tensor_fill(1);
      interrupted = tensor_issue(LOP_TENSOR1, MinLogN, 0, 0, limb_rows, 1'b0, 1'b0);
      next_issues.delete();
      next_issues.push_back(tensor_issue(LOP_TENSOR0, MinLogN, 1, 0, limb_rows, round[0], 1'b0));
      writes_before = u_spad.writes;
      reset_after   = $urandom_range(limb_rows, 1);
      send(interrupted);
      while (u_spad.writes - writes_before < reset_after) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      if (uop.busy !== 1'b0) begin
        $error("lanes: busy not cleared by reset");
        errors++;
      end
      model_start();
      model_apply(next_issues[0]);
      retired.delete();
      send(next_issues[0], 1'b1);
      wait_retired(1);
      if (retired.size() != 0 && retired[0] != next_issues[0].tag) begin
        $error("lanes: retired tag %0d after reset, expected %0d", retired[0], next_issues[0].tag);
        errors++;
      end
      model_check("tensor after reset");
    end

    $display("lanes: %0d rows checked, %0d flushes met a busy unit, %0d errors", checked_rows,
             flushes_met, errors);
    if (errors == 0 && checked_rows > 0 && flushes_met > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
