// Proof harness for the plan walk and the overlap scan of one call. Both are
// wired as the expander wires them, and we keep our own record of the call:
// started and not yet answered (pending), and the cycles since its start. The
// remaining-cycle bound below is the measure that closes the induction.
module seq_plan_fv
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic stop,

    input logic [   LogNW-1:0] log_n,
    input logic [  CountW-1:0] num_q,
    input logic [  CountW-1:0] num_special,
    input logic [  CountW-1:0] alpha,
    input logic [  CountW-1:0] digits,
    input logic [  CountW-1:0] outputs,
    input logic [  CountW-1:0] inner_outputs,
    input logic                after,
    input logic                unit_weight,
    input logic [  CountW-1:0] ring_set_slots,
    input logic                rescale,
    input logic                packed_tables,
    input logic                keyed,
    input logic                allow_spill,
    input logic                mul,
    input logic [AxiAddrW-1:0] in_addr,
    input logic [AxiAddrW-1:0] out_addr,
    input logic [AxiAddrW-1:0] out_stride,
    input logic [AxiAddrW-1:0] poly_bytes
);

  // Plan states and walk kinds. The harness cannot name the plan's enum
  // literals, so these follow their order of declaration there.
  localparam logic [3:0] PlanIdle = 4'd0;
  localparam logic [3:0] PlanWalk = 4'd1;
  localparam logic [3:0] PlanCheck = 4'd2;
  localparam logic [3:0] PlanGroups = 4'd3;
  localparam logic [3:0] PlanSize = 4'd4;
  localparam logic [3:0] PlanExtra = 4'd5;
  localparam logic [3:0] PlanProducts = 4'd6;
  localparam logic [3:0] PlanLimbs = 4'd7;
  localparam logic [3:0] PlanDone = 4'd8;

  localparam logic [2:0] TryResident = 3'd0;
  localparam logic [2:0] TrySpill = 3'd1;
  localparam logic [2:0] TrySpillOut = 3'd2;
  localparam logic [2:0] TrySearch = 3'd3;
  localparam logic [2:0] TryExtra = 3'd4;

  // Cycle counts of the walk. A trial is 16 walk steps and its check, and
  // every loop counter is CountW bits wide, so no loop takes more than 128
  // rounds. An extra trial costs one more cycle in PlanExtra.
  localparam int unsigned MeasureW = 16;
  localparam int unsigned Rounds = 1 << CountW;
  localparam int unsigned TrialCycles = NumResidentPools + 1;
  localparam int unsigned ExtraCycles = TrialCycles + 1;
  localparam int unsigned ExtraMax = Rounds * ExtraCycles + 1;
  localparam int unsigned AfterSearch = Rounds + Rounds + ExtraMax + TrialCycles;
  localparam int unsigned SearchMax = (Rounds - 1) * TrialCycles + 1 + AfterSearch;
  localparam int unsigned ProductsTail = 3;

  // Done comes at most this many cycles after start: the worst walk is the
  // resident, spilled and spilled-output trials, 128 search trials, 128 rounds
  // of each division, 128 extra trials and the final one, then the products,
  // the limbs and the done cycle (4,809 cycles)
  localparam int unsigned WalkBound =
      1 + NumResidentPools + 3 * TrialCycles + SearchMax + ProductsTail;
  localparam int unsigned ElapsedW = $clog2(WalkBound + 2);
  // Slot count width of the plan
  localparam int unsigned PlanW = SlotW + 3;

  logic                plan_done;
  logic                fits;
  logic                spill;
  logic                spill_out;
  logic                stream;
  logic [  CountW-1:0] group_size;
  logic [  CountW-1:0] groups;
  logic [  CountW-1:0] down_targets;
  logic                second_buffer;
  logic                copy_input;
  logic [ WsLimbW-1:0] stream_limbs;
  logic [ WsLimbW-1:0] acc_offset;
  logic [ WsLimbW-1:0] out_offset;
  logic [ WsLimbW-1:0] digit_offset;
  logic [ WsLimbW-1:0] copy_offset;
  logic [SpadRowW-1:0] base_row              [NumPools];
  logic                scan_done;
  logic                input_meets;
  logic                input_meets_elsewhere;

  snk_seq_plan u_plan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (start),
      .stop                 (stop),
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
      .allow_spill          (allow_spill),
      .overlap_done         (scan_done),
      .input_meets          (input_meets),
      .input_meets_elsewhere(input_meets_elsewhere),
      .mul                  (mul),
      .done                 (plan_done),
      .fits                 (fits),
      .spill                (spill),
      .spill_out            (spill_out),
      .stream               (stream),
      .group_size           (group_size),
      .groups               (groups),
      .down_targets         (down_targets),
      .second_buffer        (second_buffer),
      .copy_input           (copy_input),
      .stream_limbs         (stream_limbs),
      .acc_offset           (acc_offset),
      .out_offset           (out_offset),
      .digit_offset         (digit_offset),
      .copy_offset          (copy_offset),
      .base_row             (base_row)
  );

  snk_seq_overlap u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .stop           (stop),
      .in_addr        (in_addr),
      .out_addr       (out_addr),
      .out_stride     (out_stride),
      .poly_bytes     (poly_bytes),
      .outputs        (outputs),
      .done           (scan_done),
      .meets          (input_meets),
      .meets_elsewhere(input_meets_elsewhere)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Call shape as one vector, for the stability assumption
  localparam int unsigned ShapeW = LogNW + 7 * CountW + 7 + 4 * AxiAddrW;

  logic [ShapeW-1:0] shape;
  logic [ShapeW-1:0] shape_q;

  assign shape = {
    log_n,
    num_q,
    num_special,
    alpha,
    digits,
    outputs,
    inner_outputs,
    ring_set_slots,
    after,
    unit_weight,
    rescale,
    packed_tables,
    keyed,
    allow_spill,
    mul,
    in_addr,
    out_addr,
    out_stride,
    poly_bytes
  };

  // Record of the call
  logic                plan_pending;
  logic                scan_pending;
  logic [ElapsedW-1:0] elapsed;
  logic [    CountW:0] scan_elapsed;
  logic                rst_n_q;
  logic                start_q;
  logic                stop_q;

  always_ff @(posedge clk) begin
    shape_q <= shape;
    rst_n_q <= rst_n;
    start_q <= start;
    stop_q  <= stop;
    if (!rst_n) begin
      plan_pending <= 1'b0;
      scan_pending <= 1'b0;
      elapsed <= '0;
      scan_elapsed <= '0;
    end else if (start) begin
      plan_pending <= 1'b1;
      scan_pending <= 1'b1;
      elapsed <= ElapsedW'(1);
      scan_elapsed <= (CountW + 1)'(1);
    end else begin
      if (stop || plan_done) begin
        plan_pending <= 1'b0;
      end
      if (stop || scan_done) begin
        scan_pending <= 1'b0;
      end
      if (elapsed != '1) begin
        elapsed <= elapsed + 1'b1;
      end
      scan_elapsed <= scan_elapsed + 1'b1;
    end
  end

  // The expander starts a call only after the last one ended with done or a
  // stop, never together with a stop, and holds its shape until the plan and
  // the scan have both answered or the call is stopped
  logic plan_outstanding;

  assign plan_outstanding = plan_pending && !plan_done;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!(start && stop));
    if (started && rst_n) begin
      if (start) begin
        assume (!plan_outstanding);
      end
      if ((plan_pending || scan_pending) && !start) begin
        assume (shape == shape_q);
      end
    end
  end

  // Cycles to the end of the scan, and an upper bound on the cycles from now
  // to the plan's done
  logic [MeasureW-1:0] scan_left;
  logic [MeasureW-1:0] walk_left;
  logic [MeasureW-1:0] plan_left;
  logic [MeasureW-1:0] check_left;
  logic [MeasureW-1:0] division_left;

  assign scan_left = scan_done ? '0 : !u_scan.busy ? '0 :
      MeasureW'(CountW'(outputs - 1'b1 - u_scan.index)) + 1'b1;

  assign division_left = (MeasureW'(u_plan.covered) < MeasureW'(inner_outputs)) ?
      MeasureW'(inner_outputs) - MeasureW'(u_plan.covered) + 1'b1 : MeasureW'(1);

  always_comb begin
    case (u_plan.try_kind)
      TryResident: check_left = MeasureW'(3 * TrialCycles + SearchMax);
      TrySpill: check_left = MeasureW'(2 * TrialCycles + SearchMax);
      TrySpillOut: check_left = MeasureW'(TrialCycles + SearchMax);
      TrySearch:
      check_left = MeasureW'(CountW'(inner_outputs - u_plan.trial_size)) * MeasureW'(TrialCycles) +
          MeasureW'(1 + AfterSearch);
      TryExtra:
      check_left = MeasureW'(Rounds - 1 - u_plan.extra) * MeasureW'(ExtraCycles) +
          MeasureW'(2 + TrialCycles);
      default: check_left = MeasureW'(1);
    endcase

    case (u_plan.state)
      PlanWalk: walk_left = MeasureW'(NumResidentPools) - MeasureW'(u_plan.walk) + check_left;
      PlanCheck: walk_left = check_left;
      PlanGroups: walk_left = division_left + MeasureW'(Rounds + ExtraMax + TrialCycles);
      PlanSize: walk_left = division_left + MeasureW'(ExtraMax + TrialCycles);
      PlanExtra:
      walk_left = MeasureW'(Rounds - u_plan.extra) * MeasureW'(ExtraCycles) +
          MeasureW'(1 + TrialCycles);
      default: walk_left = '0;
    endcase

    // The products wait for the scan, then come the limbs and the done cycle
    case (u_plan.state)
      PlanIdle: plan_left = '0;
      PlanLimbs: plan_left = MeasureW'(2);
      PlanDone: plan_left = MeasureW'(1);
      default:
      plan_left = ((walk_left > scan_left) ? walk_left : scan_left) + MeasureW'(ProductsTail);
    endcase
  end

  // Stop: in the next cycle the plan is idle with done low, and the scan is idle
  always_comb begin
    if (started && rst_n && rst_n_q && stop_q) begin
      assert (u_plan.state == PlanIdle);
      assert (!plan_done);
      assert (!u_scan.busy);
    end
  end

  // Done only for a call started since the last stop, and once per start
  always_comb begin
    if (started && rst_n && plan_done) begin
      assert (plan_pending);
    end
  end

  // A start after a done or a stop finds the plan idle and is taken, and done
  // follows within the bound
  always_comb begin
    if (started && rst_n) begin
      if (start) begin
        assert (u_plan.state == PlanIdle);
      end
      if (rst_n_q && start_q) begin
        assert (u_plan.state == PlanWalk);
      end
      if (plan_pending) begin
        assert (elapsed <= ElapsedW'(WalkBound));
      end
    end
  end

  // Scan: done low from start until the scan ends, and the end within the
  // call's outputs (128 cycles for a count of 0)
  logic [CountW:0] scan_limit;

  assign scan_limit = (outputs == '0) ? (CountW + 1)'(Rounds) : (CountW + 1)'(outputs);

  always_comb begin
    if (started && rst_n) begin
      if (scan_pending) begin
        assert (scan_done != u_scan.busy);
      end
      if (u_scan.busy) begin
        assert (scan_pending);
      end
      if (u_scan.busy && !start) begin
        assert (scan_elapsed <= scan_limit);
      end
    end
  end

  // Strengthening invariants: the plan's state against our record, the loop
  // counters of the search and the divisions, and the remaining-cycle bound
  always_comb begin
    if (started && rst_n) begin
      assert (u_plan.state <= PlanDone);
      assert (!plan_done || u_plan.state == PlanIdle);
      assert (plan_pending || (u_plan.state == PlanIdle && !plan_done));
      assert (!plan_outstanding || u_plan.state != PlanIdle);
      assert (!plan_pending || u_plan.state == PlanIdle || u_scan.busy || scan_done);
      assert (u_plan.state != PlanWalk || u_plan.walk < PoolIdxW'(NumResidentPools));
      if ((u_plan.state == PlanWalk || u_plan.state == PlanCheck) &&
          u_plan.try_kind <= TrySearch) begin
        assert (u_plan.size_max == u_plan.trial_size - 1'b1);
        assert (CountW'(u_plan.trial_size - 1'b1) <= CountW'(inner_outputs - 1'b1));
      end
      if ((u_plan.state == PlanWalk || u_plan.state == PlanCheck) &&
          u_plan.try_kind == TryExtra) begin
        assert (u_plan.extra != '1);
      end
      if (u_plan.state == PlanGroups) begin
        assert (u_plan.count != '0);
        assert (u_plan.covered >= PlanW'(inner_outputs) ||
                (u_plan.size_max != '0 && PlanW'(u_plan.count) <= u_plan.covered));
      end
      if (u_plan.state == PlanSize) begin
        assert (groups != '0);
      end
      if (u_scan.busy) begin
        assert (!scan_done);
        assert (scan_elapsed == (CountW + 1)'(u_scan.index) + 1'b1);
      end
      if (plan_pending) begin
        assert (MeasureW'(elapsed) + plan_left <= MeasureW'(WalkBound));
      end
    end
  end

  // Reachability: a resident plan, a streamed plan through the products, no
  // fit, and a done for a call started after a stop
  logic stopped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else if (stop && plan_pending) begin
      stopped <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (plan_done && fits && !stream);
      cover (plan_done && fits && stream);
      cover (plan_done && !fits);
      cover (plan_done && stopped);
    end
  end

endmodule
