// Unit test of the power controller against a cycle model of its rules
module tb;
  import snk_pkg::*;

  localparam int unsigned Banks = 8;
  localparam int unsigned Cycles = 60000;

  logic clk;
  logic rst_n;
  logic awvalid;
  logic arvalid;
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;

  snk_pwr_if #(.BANKS(Banks)) pwr ();

  snk_pwr #(
      .BANKS(Banks)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pwr           (pwr),
      .s_axil_awvalid(awvalid),
      .s_axil_arvalid(arvalid),
      .qreq_n        (qreq_n),
      .qaccept_n     (qaccept_n),
      .qdeny         (qdeny),
      .qactive       (qactive)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // Model state
  logic [NumGates-1:0] model_hold;
  logic [Banks-1:0] model_idle_1;
  logic [Banks-1:0] model_idle_2;
  logic [1:0] model_sync;
  logic model_accept_n;
  logic model_deny;

  // Stimulus knobs and the power manager's side of the Q-channel
  int unsigned activity_percent = 50;
  int unsigned request_percent = 2;
  bit requesting;
  bit force_idle;
  bit after_reset = 1'b0;
  bit reset_seen = 1'b0;
  int unsigned accepts;
  int unsigned denials;
  int unsigned wakes_by_access;

  // Directed stimulus, set between edges and driven at the next rising edge
  bit directed = 1'b0;
  logic directed_qreq_n = 1'b1;
  logic directed_cmd_active = 1'b0;
  logic directed_mem_active = 1'b0;

  function automatic logic model_active();
    return pwr.cmd_active || pwr.mem_active || (|pwr.unit_work) || (|pwr.unit_busy);
  endfunction

  always @(posedge clk) begin
    logic [NumGates-1:0] active;
    logic [Banks-1:0] idle;
    cycle <= cycle + 1;
    active = pwr.unit_work | pwr.unit_busy;
    idle   = ~pwr.bank_live & ~pwr.bank_wanted & ~pwr.bank_queued;

    // Compare every output with the model once the first reset edge is seen
    if (reset_seen) begin
      check(pwr.clk_en == (active | model_hold | {NumGates{!rst_n}}), $sformatf(
            "clock enables %b", pwr.clk_en));
      check(pwr.bank_sleep == (idle & model_idle_1 & model_idle_2 & {Banks{rst_n}}), $sformatf(
            "bank sleep %b", pwr.bank_sleep));
      check(qaccept_n == (rst_n && model_accept_n) && qdeny == (rst_n && model_deny), $sformatf(
            "q-channel accept_n %b deny %b", qaccept_n, qdeny));
      check(pwr.quiescent == !model_accept_n, "quiescent follows the accept");
      check(qactive == (model_active() || awvalid || arvalid), "qactive");
    end
    if (!rst_n) reset_seen = 1'b1;

    // Model update
    if (!rst_n) begin
      model_hold     <= '1;
      model_idle_1   <= '0;
      model_idle_2   <= '0;
      model_sync     <= 2'b00;
      model_accept_n <= 1'b0;
      model_deny     <= 1'b0;
    end else begin
      model_hold   <= active;
      model_idle_1 <= idle;
      model_idle_2 <= model_idle_1;
      model_sync   <= {model_sync[0], qreq_n};
      if (model_accept_n && !model_deny && !model_sync[1]) begin
        if (model_active() || awvalid || arvalid) begin
          model_deny <= 1'b1;
          denials++;
        end else begin
          model_accept_n <= 1'b0;
          accepts++;
        end
      end else if (!model_accept_n && model_sync[1]) begin
        model_accept_n <= 1'b1;
      end else if (model_deny && model_sync[1]) begin
        model_deny <= 1'b0;
      end
    end

    // After a reset the mover and the register port may still be busy in
    // Q_STOPPED, but no unit works until the engine is back in run
    if (!rst_n) after_reset = 1'b1;
    else if (qaccept_n) after_reset = 1'b0;

    // Power manager: request now and then, release on an answer or activity
    if (directed) begin
      qreq_n <= directed_qreq_n;
    end else if (!rst_n) begin
      qreq_n <= 1'b1;
      requesting = 1'b0;
    end else if (!requesting && qaccept_n && !qdeny && ($urandom % 100) < request_percent) begin
      qreq_n <= 1'b0;
      requesting = 1'b1;
    end else if (requesting && qdeny) begin
      qreq_n <= 1'b1;
      requesting = 1'b0;
    end else if (requesting && !qaccept_n && (qactive || ($urandom % 100) < 3)) begin
      if (qactive) wakes_by_access++;
      qreq_n <= 1'b1;
      requesting = 1'b0;
    end

    // Engine activity: none in reset or while quiescent but the register port
    // valids and, after a reset, the mover and the command unit. Held still
    // while a request waits for its answer.
    if (directed) begin
      pwr.unit_work   <= '0;
      pwr.unit_busy   <= '0;
      pwr.cmd_active  <= directed_cmd_active;
      pwr.mem_active  <= directed_mem_active;
      pwr.bank_wanted <= '0;
      awvalid         <= 1'b0;
      arvalid         <= 1'b0;
    end else if (!qaccept_n || (requesting && force_idle)) begin
      pwr.unit_work   <= '0;
      pwr.unit_busy   <= '0;
      pwr.cmd_active  <= after_reset && ($urandom % 100) < 30;
      pwr.mem_active  <= after_reset && ($urandom % 100) < 50;
      pwr.bank_wanted <= '0;
      awvalid         <= !qaccept_n && ($urandom % 100) < 5;
      arvalid         <= !qaccept_n && ($urandom % 100) < 5;
    end else if (!requesting && qreq_n) begin
      if (($urandom % 100) < activity_percent) begin
        pwr.unit_work   <= NumGates'($urandom) & NumGates'($urandom);
        pwr.unit_busy   <= NumGates'($urandom) & NumGates'($urandom);
        pwr.cmd_active  <= ($urandom % 100) < 30;
        pwr.mem_active  <= ($urandom % 100) < 30;
        pwr.bank_wanted <= Banks'($urandom) & Banks'($urandom) & Banks'($urandom);
        awvalid         <= ($urandom % 100) < 5;
        arvalid         <= ($urandom % 100) < 5;
      end else begin
        pwr.unit_work   <= '0;
        pwr.unit_busy   <= '0;
        pwr.cmd_active  <= 1'b0;
        pwr.mem_active  <= 1'b0;
        pwr.bank_wanted <= '0;
        awvalid         <= 1'b0;
        arvalid         <= 1'b0;
      end
    end
    if (($urandom % 100) < 10) begin
      pwr.bank_live <= Banks'($urandom) & Banks'($urandom);
    end

    // Scratchpad requests left in the port queues, as after a flush
    if (($urandom % 100) < 10) begin
      pwr.bank_queued <= Banks'($urandom) & Banks'($urandom) & Banks'($urandom);
    end
    pwr.bank_awake <= ~pwr.bank_sleep;
  end

  // Directed reset cases. The outputs are read at the falling edge, and cycle
  // 1 is the first with rst_n high. QREQn reaches the state register through
  // two synchronizer stages, so the engine raises qaccept_n in the fourth
  // cycle that QREQn is high.
  localparam int unsigned ResetCycles = 12;
  localparam int unsigned StoppedCycles = 60;
  localparam int unsigned ExitCycle = 4;

  int case_errors;
  int case_checks;

  task automatic check_case(input bit condition, input string what);
    checks++;
    case_checks++;
    if (!condition) begin
      errors++;
      case_errors++;
      if (case_errors <= 5) $display("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic start_case(input string name);
    int unsigned waited = 0;
    case_errors = 0;
    case_checks = 0;
    @(negedge clk);
    directed_qreq_n = qreq_n;
    directed_cmd_active = 1'b0;
    directed_mem_active = 1'b0;
    directed = 1'b1;
    requesting = 1'b0;

    // QREQn must not move in Q_REQUEST, Q_EXIT or Q_CONTINUE
    while ({qreq_n, qaccept_n, qdeny} inside {3'b010, 3'b100, 3'b111} && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    directed_qreq_n = 1'b1;
    waited = 0;
    @(negedge clk);
    while (!(qaccept_n && !qdeny) && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    check_case(qaccept_n && !qdeny, {name, ": engine in run before the reset"});
  endtask

  task automatic end_case(input string name);
    $display("%s: %s (%0d of %0d directed checks failed)", name,
             case_errors == 0 ? "passed" : "FAILED", case_errors, case_checks);
    directed_mem_active = 1'b0;
    @(negedge clk);
    directed = 1'b0;
  endtask

  // Ends at the rising edge that releases the reset
  task automatic check_reset_cycles(input string name);
    @(posedge clk);
    rst_n <= 1'b0;
    for (int unsigned count = 1; count <= ResetCycles; count++) begin
      @(negedge clk);
      check_case(!qaccept_n && !qdeny, $sformatf(
                 "%s: reset cycle %0d, accept_n %b deny %b", name, count, qaccept_n, qdeny));
    end
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Exit cycle 1 follows the last rising edge, and QREQn is high from then on
  task automatic check_exit(input string name);
    int unsigned exit_cycle = 0;
    for (int unsigned count = 1; count <= ExitCycle + 4; count++) begin
      @(negedge clk);
      if (exit_cycle == 0 && qaccept_n) exit_cycle = count;
      check_case(qaccept_n == (count >= ExitCycle) && !qdeny, $sformatf(
                 "%s: exit cycle %0d, accept_n %b deny %b", name, count, qaccept_n, qdeny));
      check_case(pwr.quiescent == !qaccept_n, $sformatf(
                 "%s: exit cycle %0d, quiescent %b", name, count, pwr.quiescent));
    end
    $display("%s: qaccept_n first high in exit cycle %0d", name, exit_cycle);
  endtask

  // Case A: idle engine in run, QREQn high through the reset
  task automatic reset_case_a();
    start_case("case A");
    check_reset_cycles("case A");
    check_exit("case A");
    end_case("case A");
  endtask

  // Case B: quiescent engine, QREQn low through the reset and for 60 cycles
  // after it, with the mover draining and a register response owed
  task automatic reset_case_b();
    int unsigned waited = 0;
    start_case("case B");
    directed_qreq_n = 1'b0;
    @(negedge clk);
    while (qaccept_n && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    check_case(!qaccept_n && !qdeny, "case B: request accepted before the reset");

    directed_cmd_active = 1'b1;
    directed_mem_active = 1'b1;
    check_reset_cycles("case B");
    for (int unsigned count = 1; count <= StoppedCycles; count++) begin
      @(negedge clk);
      check_case(!qaccept_n && !qdeny, $sformatf(
                 "case B: stopped cycle %0d, accept_n %b deny %b", count, qaccept_n, qdeny));
      check_case(pwr.quiescent, $sformatf("case B: stopped cycle %0d, not quiescent", count));
      if (count == 4) directed_cmd_active = 1'b0;
    end

    directed_qreq_n = 1'b1;
    check_exit("case B");
    end_case("case B");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    force_idle = 1'b0;
    qreq_n = 1'b1;
    awvalid = 1'b0;
    arvalid = 1'b0;
    pwr.unit_work = '0;
    pwr.unit_busy = '0;
    pwr.cmd_active = 1'b0;
    pwr.mem_active = 1'b0;
    pwr.bank_live = '0;
    pwr.bank_wanted = '0;
    pwr.bank_queued = '0;
    pwr.bank_awake = '1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    // Busy engine: mostly denials
    activity_percent = 90;
    request_percent  = 5;
    repeat (Cycles / 4) @(posedge clk);

    // Quiet engine: mostly accepts, some woken by a register access
    activity_percent = 5;
    force_idle = 1'b1;
    repeat (Cycles / 4) @(posedge clk);

    // Reset in the middle of a request and of activity
    activity_percent = 50;
    force_idle = 1'b0;
    repeat (Cycles / 8) @(posedge clk);
    rst_n <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles / 8) @(posedge clk);
    rst_n <= 1'b0;
    repeat (9) @(posedge clk);
    rst_n <= 1'b1;

    // Mixed
    request_percent = 10;
    force_idle = 1'b1;
    repeat (Cycles / 4) @(posedge clk);

    // Directed resets
    reset_case_a();
    reset_case_b();
    force_idle = 1'b0;
    repeat (Cycles / 8) @(posedge clk);

    check(accepts > 20, $sformatf("enough accepts (%0d)", accepts));
    check(denials > 20, $sformatf("enough denials (%0d)", denials));
    check(wakes_by_access > 5, $sformatf("enough exits on register access (%0d)", wakes_by_access));
    $display("accepts %0d, denials %0d, exits on access %0d", accepts, denials, wakes_by_access);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d of %0d checks)", errors, checks);
      $fatal(1, "unit test of the power controller failed");
    end
    $finish;
  end

endmodule
