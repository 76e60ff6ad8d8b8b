// Sequencer core test: random micro-op streams checked against a program-order reference
module tb #(
    parameter int unsigned QUEUE_DEPTH = 4
);
  import snk_pkg::*;

  localparam int unsigned LANES = 8;
  localparam int unsigned BANKS = 16;
  localparam int unsigned BANK_ROWS = 512;
  localparam int unsigned MAX_LOG_N = 13;
  localparam int unsigned INFLIGHT_DEPTH = 2;
  localparam int unsigned SlotRows = 1024;
  localparam int unsigned TagCount = 1 << TagW;
  localparam int unsigned WatchdogCycles = 5000;

  // A head that the reference finds issuable must be enabled within this many cycles
  localparam int unsigned EnableLatency = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  snk_seq_if seq_if ();
  snk_uop_if load_uop ();
  snk_uop_if store_uop ();
  snk_uop_if ntt_uop ();
  snk_uop_if lanes_uop ();
  snk_uop_if bconv_uop ();
  snk_pwr_if #(.BANKS(BANKS)) pwr ();

  snk_seq_dispatch #(
      .LANES         (LANES),
      .BANKS         (BANKS),
      .BANK_ROWS     (BANK_ROWS),
      .MAX_LOG_N     (MAX_LOG_N),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .INFLIGHT_DEPTH(INFLIGHT_DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq           (seq_if),
      .load_uop      (load_uop),
      .store_uop     (store_uop),
      .ntt_uop       (ntt_uop),
      .lanes_uop     (lanes_uop),
      .bconv_uop     (bconv_uop),
      .transfer_error(2'b00),
      .pwr           (pwr)
  );

  // Unit models
  int unsigned ready_percent [NumUnits];
  int unsigned max_latency   [NumUnits];
  int unsigned error_permille;

  seq_unit_model #(
      .CAPACITY  (INFLIGHT_DEPTH),
      .ERROR_CODE(ERR_AXI_RD)
  ) u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (load_uop),
      .ready_percent (ready_percent[UNIT_DMA_RD]),
      .max_latency   (max_latency[UNIT_DMA_RD]),
      .error_permille(error_permille)
  );

  seq_unit_model #(
      .CAPACITY  (INFLIGHT_DEPTH),
      .ERROR_CODE(ERR_AXI_WR)
  ) u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (store_uop),
      .ready_percent (ready_percent[UNIT_DMA_WR]),
      .max_latency   (max_latency[UNIT_DMA_WR]),
      .error_permille(error_permille)
  );

  seq_unit_model #(
      .CAPACITY(INFLIGHT_DEPTH)
  ) u_ntt (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (ntt_uop),
      .ready_percent (ready_percent[UNIT_NTT]),
      .max_latency   (max_latency[UNIT_NTT]),
      .error_permille(error_permille)
  );

  seq_unit_model #(
      .CAPACITY(INFLIGHT_DEPTH)
  ) u_lanes (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (lanes_uop),
      .ready_percent (ready_percent[UNIT_LANES]),
      .max_latency   (max_latency[UNIT_LANES]),
      .error_permille(error_permille)
  );

  seq_unit_model #(
      .CAPACITY(INFLIGHT_DEPTH)
  ) u_bconv (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (bconv_uop),
      .ready_percent (ready_percent[UNIT_BCONV]),
      .max_latency   (max_latency[UNIT_BCONV]),
      .error_permille(error_permille)
  );

  // Unit ports as arrays
  logic   [NumUnits-1:0]           mon_valid;
  logic   [NumUnits-1:0]           mon_ready;
  issue_t [NumUnits-1:0]           mon_issue;
  logic   [NumUnits-1:0]           mon_retire;
  logic   [NumUnits-1:0][TagW-1:0] mon_retire_tag;
  err_e   [NumUnits-1:0]           mon_retire_err;
  logic   [NumUnits-1:0]           mon_flush;

  `define TB_SEQ_MONITOR(UNIT, PORT) \
  assign mon_valid[UNIT] = PORT.valid; \
  assign mon_ready[UNIT] = PORT.ready; \
  assign mon_issue[UNIT] = PORT.issue; \
  assign mon_retire[UNIT] = PORT.retire_valid; \
  assign mon_retire_tag[UNIT] = PORT.retire_tag; \
  assign mon_retire_err[UNIT] = PORT.retire_err; \
  assign mon_flush[UNIT] = PORT.flush;

  `TB_SEQ_MONITOR(UNIT_DMA_RD, load_uop)
  `TB_SEQ_MONITOR(UNIT_DMA_WR, store_uop)
  `TB_SEQ_MONITOR(UNIT_NTT, ntt_uop)
  `TB_SEQ_MONITOR(UNIT_LANES, lanes_uop)
  `TB_SEQ_MONITOR(UNIT_BCONV, bconv_uop)

  function automatic int unsigned gate_of(input int unsigned unit);
    case (unit_e'(unit))
      UNIT_NTT:   return int'(GATE_NTT);
      UNIT_BCONV: return int'(GATE_BCONV);
      UNIT_LANES: return int'(GATE_LANES);
      default:    return int'(GATE_DMA);
    endcase
  endfunction

  // Reference of program order
  typedef enum {
    OP_FREE,
    OP_ENTERED,
    OP_ACCEPTED,
    OP_RETIRED,
    OP_DROPPED
  } op_state_e;

  typedef struct {
    uop_t                  op;
    op_state_e             state;
    logic [NumRegions-1:0] reads;
    logic [NumRegions-1:0] writes;
  } ref_op_t;

  ref_op_t                          ops               [  TagCount];
  logic            [      TagW-1:0] order             [         $];
  logic            [      TagW-1:0] waiting           [  NumUnits] [$];
  logic            [      TagW-1:0] running           [  NumUnits] [$];
  logic            [      TagW-1:0] model_tag;
  prime_t                           prime_model       [ MaxPrimes];
  logic            [NumRegions-1:0] live_model;
  logic            [     BANKS-1:0] region_banks_model[NumRegions];
  err_e                             first_error;
  bit                               flush_active;
  int unsigned                      flush_accepts     [  NumUnits];
  int unsigned                      issuable_run      [  NumUnits];
  logic            [      TagW-1:0] run_tag           [  NumUnits];
  longint unsigned                  cycle;
  longint unsigned                  last_progress;
  int unsigned                      errors;

  // Coverage of the interesting cases, each required to be seen
  int unsigned                      n_entered;
  int unsigned                      n_accepted;
  int unsigned                      n_retired;
  int unsigned                      n_dropped;
  int unsigned                      n_raw_waits;
  int unsigned                      n_overwrite_waits;
  int unsigned                      n_in_place;
  int unsigned                      n_last_reads;
  int unsigned                      n_gated_waits;
  int unsigned                      n_flushes;
  int unsigned                      n_unit_errors;
  int unsigned                      n_full_stalls;
  int unsigned                      n_no_unit;
  int unsigned                      n_blocks;
  int unsigned                      n_footprints;

  // Micro-ops that name no unit, held by the dispatcher until the flush
  logic            [      TagW-1:0] held              [         $];
  bit                               no_unit_next;

  task automatic fail(input string message);
    errors++;
    $error("tb_seq: %s (cycle %0d)", message, cycle);
  endtask

  function automatic logic [BANKS-1:0] banks_of(input logic [SpadRowW-1:0] row, input int rows);
    logic [BANKS-1:0] mask;
    int first_bank;
    int last_bank;
    mask = '0;
    first_bank = int'(row) / BANK_ROWS;
    last_bank = (int'(row) + rows - 1) / BANK_ROWS;
    for (int b = first_bank; b <= last_bank; b++) begin
      if (b < BANKS) begin
        mask[b] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Earlier outstanding accesses that block a micro-op
  task automatic hazards(input logic [TagW-1:0] tag, output bit raw, output bit overwrite);
    logic [NumRegions-1:0] earlier_reads;
    logic [NumRegions-1:0] earlier_writes;
    earlier_reads = '0;
    earlier_writes = '0;
    raw = 1'b0;
    overwrite = 1'b0;
    foreach (order[i]) begin
      if (order[i] == tag) begin
        raw = |(earlier_writes & ops[tag].reads);
        overwrite = |((earlier_reads | earlier_writes) & ops[tag].writes);
        return;
      end
      earlier_reads |= ops[order[i]].reads;
      earlier_writes |= ops[order[i]].writes;
    end
    fail($sformatf("tag %0h is not outstanding", tag));
  endtask

  task automatic remove_order(input logic [TagW-1:0] tag);
    foreach (order[i]) begin
      if (order[i] == tag) begin
        order.delete(i);
        return;
      end
    end
  endtask

  task automatic model_reset();
    order.delete();
    for (int u = 0; u < NumUnits; u++) begin
      waiting[u].delete();
      running[u].delete();
      flush_accepts[u] = 0;
      issuable_run[u] = 0;
      run_tag[u] = '0;
    end
    for (int t = 0; t < TagCount; t++) begin
      ops[t].state = OP_FREE;
    end
    model_tag  = '0;
    live_model = '0;
    for (int r = 0; r < NumRegions; r++) begin
      region_banks_model[r] = '0;
    end
    first_error  = ERR_NONE;
    flush_active = 1'b0;
    held.delete();
  endtask

  task automatic model_enter(input uop_t op);
    logic [TagW-1:0] tag;
    int limb_rows;
    tag = model_tag;
    model_tag++;
    if ((ops[tag].state == OP_ENTERED) || (ops[tag].state == OP_ACCEPTED)) begin
      fail($sformatf("tag %0h reused while outstanding", tag));
    end
    ops[tag].op = op;
    ops[tag].state = OP_ENTERED;
    ops[tag].reads = '0;
    ops[tag].writes = '0;
    if (op.unit > UNIT_BCONV) begin
      order.push_back(tag);
      held.push_back(tag);
      if (first_error == ERR_NONE) begin
        first_error = ERR_INTERNAL;
      end
      n_entered++;
      n_no_unit++;
      last_progress = cycle;
      return;
    end
    for (int k = 0; k < 4; k++) begin
      if (op.src[k].valid) begin
        ops[tag].reads[op.src[k].region] = 1'b1;
      end
    end
    limb_rows = (1 << op.log_n) / LANES;
    for (int j = 0; j < 2; j++) begin
      if (op.dst[j].valid) begin
        ops[tag].writes[op.dst[j].region] = 1'b1;
        region_banks_model[op.dst[j].region] |= banks_of(
            op.dst[j].row, op.dst[j].block ? int'(op.num_rows) : limb_rows
        );
      end
    end
    order.push_back(tag);
    waiting[op.unit].push_back(tag);
    n_entered++;
    last_progress = cycle;
  endtask

  task automatic model_accept(input int unsigned unit, input issue_t issue);
    logic [TagW-1:0] tag;
    bit raw;
    bit overwrite;
    tag = issue.tag;
    if (ops[tag].state != OP_ENTERED) begin
      fail($sformatf("unit %0d took tag %0h in state %s", unit, tag, ops[tag].state.name()));
      return;
    end
    if ((waiting[unit].size() == 0) || (waiting[unit][0] != tag)) begin
      fail($sformatf("unit %0d took tag %0h out of program order", unit, tag));
    end else begin
      void'(waiting[unit].pop_front());
    end
    if (issue.uop != ops[tag].op) begin
      fail($sformatf("unit %0d took tag %0h with a different micro-op", unit, tag));
    end
    if (issue.uop.unit != unit_e'(unit)) begin
      fail($sformatf("unit %0d took a micro-op for unit %0d", unit, issue.uop.unit));
    end
    if (issue.prime != prime_model[issue.uop.prime]) begin
      fail($sformatf("unit %0d took tag %0h with the wrong prime %0d", unit, tag, issue.uop.prime));
    end
    hazards(tag, raw, overwrite);
    if (raw) begin
      fail($sformatf("unit %0d took tag %0h before an earlier producer retired", unit, tag));
    end
    if (overwrite) begin
      fail($sformatf("unit %0d took tag %0h before an earlier access retired", unit, tag));
    end
    if (|(ops[tag].reads & ops[tag].writes)) begin
      n_in_place++;
    end
    if (flush_active) begin
      flush_accepts[unit]++;
      if (flush_accepts[unit] > 1) begin
        fail($sformatf("unit %0d took a dropped micro-op after the flush", unit));
      end
    end
    live_model |= ops[tag].writes;
    ops[tag].state = OP_ACCEPTED;
    running[unit].push_back(tag);
    n_accepted++;
    last_progress = cycle;
  endtask

  task automatic model_retire(input int unsigned unit, input logic [TagW-1:0] tag, input err_e err);
    uop_t op;
    if ((running[unit].size() == 0) || (running[unit][0] != tag)) begin
      fail($sformatf("unit %0d retired tag %0h out of order", unit, tag));
      return;
    end
    void'(running[unit].pop_front());
    ops[tag].state = OP_RETIRED;
    remove_order(tag);
    op = ops[tag].op;

    // Last reads end a value unless the micro-op rewrites the region
    for (int r = 0; r < NumRegions; r++) begin
      bit last_hit;
      bit keep;
      last_hit = 1'b0;
      keep = 1'b0;
      for (int k = 0; k < 4; k++) begin
        if (op.src[k].valid && (op.src[k].region == RegionW'(r))) begin
          last_hit |= op.src[k].last_read;
        end
      end
      for (int j = 0; j < 2; j++) begin
        if (op.dst[j].valid && (op.dst[j].region == RegionW'(r))) begin
          last_hit |= op.dst[j].last_read;
          keep |= !op.dst[j].last_read;
        end
      end
      if (last_hit && !keep) begin
        live_model[r] = 1'b0;
        n_last_reads++;
      end
    end

    if ((err != ERR_NONE) && (first_error == ERR_NONE)) begin
      first_error = err;
    end
    if (err != ERR_NONE) begin
      n_unit_errors++;
    end
    n_retired++;
    last_progress = cycle;
  endtask

  // Everything not taken by a unit when the flush completes was dropped
  task automatic model_flush_done();
    for (int u = 0; u < NumUnits; u++) begin
      while (waiting[u].size() != 0) begin
        logic [TagW-1:0] tag;
        tag = waiting[u].pop_front();
        ops[tag].state = OP_DROPPED;
        remove_order(tag);
        n_dropped++;
      end
      flush_accepts[u] = 0;
    end
    while (held.size() != 0) begin
      logic [TagW-1:0] tag;
      tag = held.pop_front();
      ops[tag].state = OP_DROPPED;
      remove_order(tag);
    end
    live_model   = '0;
    first_error  = ERR_NONE;
    flush_active = 1'b0;
  endtask

  // Stream driver
  int unsigned stream_left;
  int unsigned gap_percent;
  int unsigned job_log_n;
  bit          driver_stop;
  uop_t        directed    [$];

  function automatic operand_t make_operand(input int unsigned region, input bit last);
    operand_t operand;
    operand = '0;
    operand.valid = 1'b1;
    operand.last_read = last;
    operand.region = RegionW'(region);
    operand.row = SpadRowW'((region % 8) * SlotRows);
    return operand;
  endfunction

  // One block at its row, somewhere in the slot of its region
  function automatic operand_t make_block(input int unsigned region, input bit last);
    operand_t operand;
    operand = make_operand(region, last);
    operand.block = 1'b1;
    operand.row = operand.row + SpadRowW'($urandom_range(SlotRows - 64));
    n_blocks++;
    return operand;
  endfunction

  // Mostly a few low regions, so that accesses meet, and some of the top 64
  function automatic int unsigned pick_region();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 85) return $urandom_range(5);
    if (pick < 92) return 60 + $urandom_range(3);
    return (pick < 96) ? 64 + $urandom_range(6) : NumRegions - 1 - $urandom_range(3);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic uop_t random_op(input int unsigned log_n);
    uop_t op;
    int unsigned pick;
    int unsigned dst_region;
    op   = '0;
    pick = $urandom_range(99);
    if (pick < 20) op.unit = UNIT_DMA_RD;
    else if (pick < 30) op.unit = UNIT_DMA_WR;
    else if (pick < 45) op.unit = UNIT_NTT;
    else if (pick < 85) op.unit = UNIT_LANES;
    else op.unit = UNIT_BCONV;
    op.op = 4'($urandom_range(15));
    op.prime = PrimeIdxW'($urandom_range(MaxPrimes - 1));
    op.log_n = LogNW'(log_n);
    op.first_row = LimbRowW'($urandom_range(63));
    op.num_rows = (LimbRowW + 1)'($urandom_range(1, 64));
    op.galois = GaloisW'($urandom);
    op.imm = CoeffW'({$urandom, $urandom});
    op.count = 6'($urandom_range(1, 3));
    op.mem_addr = AxiAddrW'({$urandom, $urandom, 6'b0});

    case (op.unit)
      UNIT_DMA_RD: begin
        op.dst[0] = chance(20) ? make_block(pick_region(), 1'b0) :
            make_operand(pick_region(), 1'b0);
      end
      UNIT_DMA_WR: begin
        op.src[0] = make_operand(pick_region(), chance(40));
      end
      UNIT_NTT: begin
        op.src[0] = make_operand(pick_region(), chance(25));
        op.dst[0] = make_operand(pick_region(), 1'b0);
        op.dst[1] = make_operand(pick_region(), chance(80));
      end
      UNIT_LANES: begin
        op.src[0] = make_operand(pick_region(), chance(25));
        if (chance(70)) begin
          op.src[1] = chance(30) ? make_block(pick_region(), chance(25)) :
              make_operand(pick_region(), chance(25));
        end
        dst_region = pick_region();
        op.dst[0]  = make_operand(dst_region, chance(5));
        if (chance(35)) begin
          op.src[2] = make_operand(dst_region, chance(10));
        end
      end
      default: begin
        op.src[0] = make_operand(pick_region(), chance(25));
        op.src[1] = make_operand(pick_region(), 1'b0);
        op.dst[0] = make_operand(pick_region(), 1'b0);
      end
    endcase
    if (no_unit_next) begin
      op.unit = unit_e'(3'(NumUnits + $urandom_range(2)));
      no_unit_next = 1'b0;
    end
    return op;
  endfunction

  // A micro-op may be presented during reset and waits there for the first cycle after it
  always @(posedge clk) begin
    if (rst_n && seq_if.uop_valid && !seq_if.uop_ready) begin
      n_full_stalls++;
    end
    if (driver_stop) begin
      seq_if.uop_valid <= 1'b0;
    end else if (!seq_if.uop_valid || (rst_n && seq_if.uop_ready)) begin
      if (directed.size() != 0) begin
        seq_if.uop_valid <= 1'b1;
        seq_if.uop <= directed.pop_front();
      end else if ((stream_left != 0) && chance(gap_percent)) begin
        seq_if.uop_valid <= 1'b1;
        seq_if.uop <= random_op(job_log_n);
        stream_left--;
      end else begin
        seq_if.uop_valid <= 1'b0;
      end
    end
  end

  // Monitor and checks
  bit flush_q_model;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (seq_if.uop_valid && seq_if.uop_ready) begin
        model_enter(seq_if.uop);
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (mon_valid[u] && mon_ready[u]) begin
          model_accept(u, mon_issue[u]);
        end
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (mon_retire[u]) begin
          model_retire(u, mon_retire_tag[u], mon_retire_err[u]);
        end
        if (mon_flush[u] != (seq_if.flush || flush_q_model)) begin
          fail($sformatf("unit %0d flush is %0b", u, mon_flush[u]));
        end
      end

      check_enables();

      if (seq_if.err_valid && ((first_error == ERR_NONE) || (seq_if.err_code != first_error))) begin
        fail($sformatf(
             "error %s reported, first unit error is %s", seq_if.err_code.name(), first_error.name()
             ));
      end

      // The flush ends in the cycle the core is idle
      if (seq_if.flush || flush_q_model) begin
        if (seq_if.idle) begin
          model_flush_done();
        end else begin
          flush_active = 1'b1;
        end
      end
      flush_q_model <= seq_if.flush || (flush_q_model && !seq_if.idle);
    end else begin
      flush_q_model <= 1'b0;
    end
  end

  // A unit may be enabled only for work that can run, and must be soon after
  task automatic check_enables();
    bit [NumGates-1:0] slot_busy;
    bit [NumGates-1:0] head_can_issue;
    slot_busy = '0;
    head_can_issue = '0;
    for (int u = 0; u < NumUnits; u++) begin
      bit can_issue;
      bit raw;
      bit overwrite;
      can_issue = 1'b0;
      if (mon_valid[u]) begin
        slot_busy[gate_of(u)] = 1'b1;
      end
      if (waiting[u].size() != 0) begin
        if (waiting[u][0] !== run_tag[u]) begin
          issuable_run[u] = 0;
          run_tag[u] = waiting[u][0];
        end
        hazards(waiting[u][0], raw, overwrite);
        can_issue = !raw && !overwrite;
        if (raw) n_raw_waits++;
        if (overwrite) n_overwrite_waits++;
      end
      if (can_issue) begin
        head_can_issue[gate_of(u)] = 1'b1;
      end
      issuable_run[u] = (can_issue && !flush_active) ? issuable_run[u] + 1 : 0;
      if ((issuable_run[u] > EnableLatency) && !pwr.unit_work[gate_of(u)]) begin
        fail($sformatf("unit %0d has an issuable head but no clock enable", u));
      end
    end
    for (int g = 0; g < NumGates; g++) begin
      if (slot_busy[g] && !pwr.unit_work[g]) begin
        fail($sformatf("gate %0d has a micro-op in its slot but no clock enable", g));
      end
      if (pwr.unit_work[g] && !slot_busy[g] && !head_can_issue[g]) begin
        fail($sformatf("gate %0d is enabled for a head that must wait", g));
      end
      if (!pwr.unit_work[g] && !slot_busy[g]) begin
        for (int u = 0; u < NumUnits; u++) begin
          if ((gate_of(u) == g) && (waiting[u].size() != 0)) begin
            n_gated_waits++;
            break;
          end
        end
      end
    end
  endtask

  // Sequence helpers
  task automatic set_knobs(input int unsigned ready_low, input int unsigned latency_high);
    for (int u = 0; u < NumUnits; u++) begin
      ready_percent[u] = $urandom_range(100, ready_low);
      max_latency[u]   = $urandom_range(latency_high);
    end
    gap_percent = $urandom_range(100, 40);
  endtask

  task automatic fill_primes();
    for (int i = 0; i < MaxPrimes; i++) begin
      prime_t value;
      value.q = CoeffW'({$urandom, $urandom});
      value.mu = MuW'({$urandom, $urandom});
      value.psi = CoeffW'({$urandom, $urandom});
      value.psi_inv = CoeffW'({$urandom, $urandom});
      value.n_inv = CoeffW'({$urandom, $urandom});
      @(posedge clk);
      seq_if.prime_we   <= 1'b1;
      seq_if.prime_idx  <= PrimeIdxW'(i);
      seq_if.prime_data <= value;
      prime_model[i] = value;
    end
    @(posedge clk);
    seq_if.prime_we <= 1'b0;
  endtask

  task automatic run_stream(input int unsigned count, input int unsigned log_n);
    job_log_n   = log_n;
    driver_stop = 1'b0;
    stream_left = count;
  endtask

  task automatic wait_quiet(input string what);
    last_progress = cycle;
    while (!(seq_if.idle && (stream_left == 0) && (directed.size() == 0) && !seq_if.uop_valid &&
             (order.size() == 0))) begin
      @(posedge clk);
      if (cycle - last_progress > longint'(WatchdogCycles)) begin
        fail($sformatf(
             "%s: no progress for %0d cycles, %0d outstanding", what, WatchdogCycles, order.size()
             ));
        $fatal(1, "tb_seq: hang");
      end
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic check_quiet_state(input string what);
    logic [BANKS-1:0] live_banks;
    live_banks = '0;
    // A drained core forgets the footprint of every dead region
    for (int r = 0; r < NumRegions; r++) begin
      if (!live_model[r]) region_banks_model[r] = '0;
    end
    for (int r = 0; r < NumRegions; r++) begin
      if (live_model[r]) begin
        live_banks |= region_banks_model[r];
      end
    end
    if (pwr.bank_live != live_banks) begin
      fail($sformatf("%s: bank_live %h, expected %h", what, pwr.bank_live, live_banks));
    end
    if (pwr.bank_wanted != '0) begin
      fail($sformatf("%s: bank_wanted %h with nothing pending", what, pwr.bank_wanted));
    end
    if (pwr.unit_work != '0) begin
      fail($sformatf("%s: unit_work %b with nothing pending", what, pwr.unit_work));
    end
    if (seq_if.err_valid != (first_error != ERR_NONE)) begin
      fail($sformatf(
           "%s: err_valid %0b, first unit error %s", what, seq_if.err_valid, first_error.name()));
    end
  endtask

  // Stop the stream and flush; a held flush stays up until the core is idle
  task automatic flush_now(input bit hold);
    @(posedge clk);
    driver_stop <= 1'b1;
    stream_left = 0;
    seq_if.flush <= 1'b1;
    n_flushes++;
    @(posedge clk);
    if (hold) begin
      while (!seq_if.idle) begin
        @(posedge clk);
      end
    end
    seq_if.flush <= 1'b0;
    wait_quiet("flush");
    driver_stop <= 1'b0;
  endtask

  task automatic wait_error(input string what);
    last_progress = cycle;
    while (!seq_if.err_valid) begin
      @(posedge clk);
      if (cycle - last_progress > longint'(WatchdogCycles)) begin
        fail($sformatf("%s: no error reported within %0d cycles", what, WatchdogCycles));
        $fatal(1, "tb_seq: hang");
      end
    end
  endtask

  task automatic wait_entered(input int unsigned count);
    int unsigned target;
    target = n_entered + count;
    while ((n_entered < target) && (stream_left != 0)) begin
      @(posedge clk);
    end
  endtask

  // Banks a micro-op names, by the rule of the specification: a limb from each
  // operand's row, count limbs for the sources of a converting micro-op, and
  // num_rows rows for a block operand
  function automatic logic [BANKS-1:0] footprint(input uop_t op);
    logic [BANKS-1:0] mask;
    int limb_rows;
    limb_rows = (1 << op.log_n) / LANES;
    mask = '0;
    for (int k = 0; k < 4; k++) begin
      int rows;
      rows = limb_rows;
      if ((k == 0) && (op.unit == UNIT_BCONV) && (op.op == BconvOpConvert)) begin
        rows = limb_rows * int'(op.count);
      end
      if (op.src[k].block) begin
        rows = int'(op.num_rows);
      end
      if (op.src[k].valid) begin
        mask |= banks_of(op.src[k].row, rows);
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (op.dst[j].valid) begin
        mask |= banks_of(op.dst[j].row, op.dst[j].block ? int'(op.num_rows) : limb_rows);
      end
    end
    return mask;
  endfunction

  function automatic operand_t at_row(input int unsigned region, input int unsigned row,
                                      input bit block, input bit last);
    operand_t operand;
    operand = make_operand(region, last);
    operand.row = SpadRowW'(row);
    operand.block = block;
    return operand;
  endfunction

  // One micro-op held in its unit's issue slot: the wanted banks must be its
  // footprint, and once it retires the live banks those of its destinations
  task automatic check_footprint(input uop_t op, input logic [BANKS-1:0] want, input string what);
    set_knobs(100, 4);
    for (int u = 0; u < NumUnits; u++) begin
      ready_percent[u] = 0;
    end
    directed.push_back(op);
    repeat (12) @(posedge clk);
    if (footprint(op) != want) begin
      fail($sformatf(
           "%s: the test's footprint %h differs from the worked %h", what, footprint(op), want));
    end
    if (pwr.bank_wanted != want) begin
      fail($sformatf("%s: bank_wanted %h, expected %h", what, pwr.bank_wanted, want));
    end
    for (int u = 0; u < NumUnits; u++) begin
      ready_percent[u] = 100;
    end
    wait_quiet(what);
    check_quiet_state(what);
    n_footprints++;
  endtask

  // Footprints of block operands and of both conversions, at N = 2^12 (512
  // rows a limb, one bank of 512 rows), with regions of the top half
  task automatic footprint_cases();
    uop_t op;

    // Converting micro-op: three source limbs from bank 0
    op = '0;
    op.unit = UNIT_BCONV;
    op.op = BconvOpConvert;
    op.log_n = LogNW'(12);
    op.num_rows = (LimbRowW + 1)'(512);
    op.count = 6'd3;
    op.src[0] = at_row(64, 0, 1'b0, 1'b1);
    op.src[1] = at_row(3, 5 * SlotRows, 1'b0, 1'b0);
    op.dst[0] = at_row(66, 6 * SlotRows, 1'b0, 1'b0);
    check_footprint(op, BANKS'('h1407), "converting footprint");

    // Accumulating micro-op: one source limb, the partial sum in place
    op.op = BconvOpAccumulate;
    op.imm = CoeffW'((1 << 16) | 3);
    op.src[0] = at_row(65, 0, 1'b0, 1'b1);
    op.src[2] = at_row(66, 6 * SlotRows, 1'b0, 1'b0);
    check_footprint(op, BANKS'('h1401), "accumulating footprint");

    // Accumulating micro-op whose source limb is not the first of its slot
    op.src[0] = at_row(64, SlotRows + 512, 1'b0, 1'b1);
    op.src[2] = '0;
    op.dst[0] = at_row(67, 7 * SlotRows + 512, 1'b0, 1'b0);
    check_footprint(op, BANKS'('h8408), "accumulating footprint, second limb");

    // Ring load of one block: 64 rows at row 2056 stay in bank 4
    op = '0;
    op.unit = UNIT_DMA_RD;
    op.log_n = LogNW'(12);
    op.num_rows = (LimbRowW + 1)'(64);
    op.dst[0] = at_row(NumRegions - 1, 2 * SlotRows + 8, 1'b1, 1'b0);
    check_footprint(op, BANKS'('h0010), "block load");

    // The same block across a bank boundary
    op.dst[0] = at_row(NumRegions - 1, 2 * SlotRows + 480, 1'b1, 1'b0);
    check_footprint(op, BANKS'('h0030), "block load across banks");

    // Lane micro-op whose key is a block at row 3172: bank 6 only for src[1]
    op = '0;
    op.unit = UNIT_LANES;
    op.op = 4'(LOP_MAC);
    op.log_n = LogNW'(12);
    op.first_row = LimbRowW'(64);
    op.num_rows = (LimbRowW + 1)'(32);
    op.src[0] = at_row(68, 0, 1'b0, 1'b0);
    op.src[1] = at_row(NumRegions - 1, 3 * SlotRows + 100, 1'b1, 1'b1);
    op.src[2] = at_row(70, 4 * SlotRows, 1'b0, 1'b0);
    op.dst[0] = at_row(70, 4 * SlotRows, 1'b0, 1'b0);
    check_footprint(op, BANKS'('h0141), "lane micro-op with a block key");

    // A limb operand at the same row keeps its whole limb
    op.src[1].block = 1'b0;
    check_footprint(op, BANKS'('h01c1), "lane micro-op with a limb key");
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_seq: seed %0d", seed);
    end

    errors = 0;
    cycle = 0;
    error_permille = 0;
    stream_left = 0;
    driver_stop = 1'b1;
    job_log_n = 12;
    gap_percent = 100;
    seq_if.prime_we = 1'b0;
    seq_if.prime_idx = '0;
    seq_if.prime_data = '0;
    seq_if.flush = 1'b0;
    no_unit_next = 1'b0;
    n_no_unit = 0;
    n_blocks = 0;
    n_footprints = 0;
    set_knobs(50, 20);
    model_reset();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fill_primes();

    // Plain jobs with varied backpressure
    for (int job = 0; job < 4; job++) begin
      set_knobs(20 + 20 * job, 40 - 8 * job);
      run_stream(400, 12 + (job % 2));
      wait_quiet("plain job");
      check_quiet_state("plain job");
    end

    footprint_cases();

    // Unit errors, then the flush that ends the job
    error_permille = 40;
    set_knobs(40, 20);
    run_stream(300, 13);
    wait_quiet("error job");
    check_quiet_state("error job");
    if (seq_if.err_valid == 1'b0) begin
      fail("no unit error was reported");
    end
    error_permille = 0;
    flush_now(1'b0);
    check_quiet_state("flush while idle");

    // Flush in mid-stream, as a pulse and held until idle
    for (int trial = 0; trial < 6; trial++) begin
      set_knobs(30, 30);
      error_permille = (trial % 3 == 2) ? 50 : 0;
      run_stream(300, 12);
      wait_entered(40 + $urandom_range(80));
      flush_now(trial % 2 == 1);
      check_quiet_state("mid-stream flush");
      error_permille = 0;
      run_stream(100, 13);
      wait_quiet("job after flush");
      check_quiet_state("job after flush");
    end

    // A micro-op that names no unit stops the stream and ends the job with INTERNAL
    for (int trial = 0; trial < 2; trial++) begin
      set_knobs(30, 30);
      run_stream(300, 12);
      wait_entered(20 + $urandom_range(60));
      no_unit_next = 1'b1;
      wait_error("micro-op with no unit");
      if (seq_if.err_code != ERR_INTERNAL) begin
        fail($sformatf("micro-op with no unit reported %s", seq_if.err_code.name()));
      end
      repeat ($urandom_range(20)) @(posedge clk);
      flush_now(trial == 1);
      check_quiet_state("micro-op with no unit");
      run_stream(100, 12);
      wait_quiet("job after a micro-op with no unit");
      check_quiet_state("job after a micro-op with no unit");
    end

    // Reset in mid-traffic, then a micro-op in the first cycle after it
    for (int trial = 0; trial < 3; trial++) begin
      set_knobs(30, 30);
      run_stream(300, 12);
      wait_entered(50 + $urandom_range(100));
      @(posedge clk);
      rst_n <= 1'b0;
      driver_stop <= 1'b1;
      seq_if.flush <= 1'b0;
      stream_left = 0;
      repeat (3) @(posedge clk);
      model_reset();
      driver_stop <= 1'b0;
      gap_percent = 100;
      run_stream(150, 12);
      @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (!seq_if.uop_valid) begin
        fail("no micro-op presented in the first cycle after reset");
      end
      wait_quiet("job after reset");
      check_quiet_state("job after reset");
    end

    if (n_entered == 0 || n_accepted == 0 || n_raw_waits == 0 || n_overwrite_waits == 0 ||
        n_in_place == 0 || n_last_reads == 0 || n_gated_waits == 0 || n_flushes == 0 ||
        n_dropped == 0 || n_unit_errors == 0 || n_full_stalls == 0 || n_no_unit == 0 ||
        n_blocks == 0 || n_footprints == 0) begin
      fail("a required case was never exercised");
    end
    $display(
        "tb_seq: entered %0d accepted %0d retired %0d dropped %0d in-place %0d last-reads %0d no unit %0d",
        n_entered, n_accepted, n_retired, n_dropped, n_in_place, n_last_reads, n_no_unit);
    $display("tb_seq: block operands %0d, footprint cases %0d", n_blocks, n_footprints);
    $display(
        "tb_seq: read waits %0d overwrite waits %0d gated waits %0d full stalls %0d flushes %0d unit errors %0d",
        n_raw_waits, n_overwrite_waits, n_gated_waits, n_full_stalls, n_flushes, n_unit_errors);
    if (errors != 0) begin
      $fatal(1, "tb_seq: FAILED with %0d errors", errors);
    end
    $display("tb_seq: PASSED");
    $finish;
  end

endmodule
