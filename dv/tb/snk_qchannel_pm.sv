// Q-channel power manager that stops the engine clock while the engine is quiescent
module snk_qchannel_pm
  import snk_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic qreq_n,
    input  logic qaccept_n,
    input  logic qdeny,
    input  logic qactive,

    output logic clock_enable
);

  typedef enum int {
    PmRun,
    PmRequest,
    PmStopped,
    PmExit
  } pm_state_e;

  pm_state_e state = PmRun;
  bit auto_exit = 1'b1;

  // Knobs: stop the clock on an accept, and hold it for a probe between two edges
  bit gate_clock = 1'b1;
  bit hold_clock = 1'b0;

  // Statistics
  int unsigned accepts = 0;
  int unsigned denials = 0;
  int unsigned exits = 0;
  longint unsigned stopped_cycles = 0;

  logic clock_on;

  initial begin
    qreq_n = 1'b1;
    clock_on = 1'b1;
  end

  // The reset controller runs the engine clock while it holds rst_n low
  assign clock_enable = (clock_on && !hold_clock) || rst_n !== 1'b1;

  // Ask for idle; returns whether the engine accepted
  task automatic request_idle(output bit accepted);
    if (state != PmRun) begin
      fail("qchannel_pm", "idle requested while not running");
      accepted = 0;
      return;
    end
    state = PmRequest;
    qreq_n <= 1'b0;
    do @(posedge clk); while (qaccept_n === 1'b1 && qdeny !== 1'b1);

    if (qdeny === 1'b1) begin
      denials++;
      accepted = 0;
      qreq_n <= 1'b1;
      do @(posedge clk); while (qdeny === 1'b1);
      state = PmRun;
    end else begin
      // An engine reset also drops QACCEPTn and leaves the engine in Q_STOPPED, with no accept
      if (rst_n === 1'b1) accepts++;
      accepted = 1;
      if (gate_clock) clock_on <= 1'b0;
      state = PmStopped;
    end
  endtask

  // Restart the clock first, because the engine answers the release on its own clock
  task automatic exit_idle();
    if (state != PmStopped) return;
    state = PmExit;
    clock_on <= 1'b1;
    repeat (2) @(posedge clk);
    qreq_n <= 1'b1;
    do @(posedge clk); while (qaccept_n !== 1'b1);
    exits++;
    state = PmRun;
  endtask

  function automatic bit running();
    return state == PmRun;
  endfunction

  task automatic wait_running();
    while (state != PmRun) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (state == PmStopped) begin
      stopped_cycles++;
      if (auto_exit && qactive === 1'b1) fork exit_idle(); join_none
    end
  end

  // Engine reset: QACCEPTn and QDENY fall in its first cycle. From run that is Q_EXIT until
  // QACCEPTn rises after the release. From a request, a denial or a stop it is Q_STOPPED until
  // this manager raises QREQn.
  bit reset_exit = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      if (state == PmRun) begin
        state = PmExit;
        reset_exit = 1'b1;
      end
    end else if (reset_exit && qaccept_n === 1'b1) begin
      reset_exit = 1'b0;
      state = PmRun;
    end
  end

  // Device side of the handshake
  logic last_qreq_n = 1'b1;
  logic last_qaccept_n = 1'b1;
  logic last_qdeny = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (qaccept_n === 1'b0 && qdeny === 1'b1) fail("qchannel_pm", "QACCEPTn and QDENY asserted together");
      if (last_qaccept_n === 1'b1 && qaccept_n === 1'b0 && last_qreq_n !== 1'b0)
        fail("qchannel_pm", "QACCEPTn fell without a request");
      if (last_qdeny === 1'b0 && qdeny === 1'b1 && last_qreq_n !== 1'b0)
        fail("qchannel_pm", "QDENY rose without a request");
      if (last_qaccept_n === 1'b0 && qaccept_n === 1'b1 && last_qreq_n !== 1'b1)
        fail("qchannel_pm", "QACCEPTn rose while QREQn was low");
      if (last_qdeny === 1'b1 && qdeny === 1'b0 && last_qreq_n !== 1'b1)
        fail("qchannel_pm", "QDENY fell while QREQn was low");
      if (qaccept_n !== 1'b0 && qaccept_n !== 1'b1) fail("qchannel_pm", "QACCEPTn unknown");
      if (qdeny !== 1'b0 && qdeny !== 1'b1) fail("qchannel_pm", "QDENY unknown");
    end
    last_qreq_n = qreq_n;
    last_qaccept_n = qaccept_n;
    last_qdeny = qdeny;
  end

endmodule
