// Proof harness for the power controller with two banks
module pwr_fv
  import snk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NumGates-1:0] unit_work,
    input logic [NumGates-1:0] unit_busy,
    input logic [         1:0] bank_live,
    input logic [         1:0] bank_wanted,
    input logic [         1:0] bank_queued,
    input logic [         1:0] bank_awake,
    input logic                cmd_active,
    input logic                mem_active,
    input logic                s_axil_awvalid,
    input logic                s_axil_arvalid,
    input logic                qreq_n
);

  localparam int unsigned Banks = 2;

  // LPI Q-channel states at the ports, as {QREQn, QACCEPTn, QDENY}
  localparam logic [2:0] QRun = 3'b110;
  localparam logic [2:0] QRequest = 3'b010;
  localparam logic [2:0] QStopped = 3'b000;
  localparam logic [2:0] QExit = 3'b100;
  localparam logic [2:0] QDenied = 3'b011;
  localparam logic [2:0] QContinue = 3'b111;

  logic qaccept_n;
  logic qdeny;
  logic qactive;

  snk_pwr_if #(.BANKS(Banks)) pwr ();

  assign pwr.unit_work   = unit_work;
  assign pwr.unit_busy   = unit_busy;
  assign pwr.bank_live   = bank_live;
  assign pwr.bank_wanted = bank_wanted;
  assign pwr.bank_queued = bank_queued;
  assign pwr.bank_awake  = bank_awake;
  assign pwr.cmd_active  = cmd_active;
  assign pwr.mem_active  = mem_active;

  snk_pwr #(
      .BANKS(Banks)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pwr           (pwr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_arvalid(s_axil_arvalid),
      .qreq_n        (qreq_n),
      .qaccept_n     (qaccept_n),
      .qdeny         (qdeny),
      .qactive       (qactive)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // History for the one-cycle checks
  logic [2:0] port_state;
  logic [2:0] port_state_q;
  logic       rst_n_q;
  logic       qaccept_n_q;
  logic [2:0] qreq_n_history;
  logic       idle_q;
  logic       engine_idle;

  assign port_state = {qreq_n, qaccept_n, qdeny};
  assign engine_idle = !cmd_active && !mem_active && (unit_work == '0) && (unit_busy == '0) &&
      !s_axil_awvalid && !s_axil_arvalid;

  always_ff @(posedge clk) begin
    port_state_q   <= port_state;
    rst_n_q        <= rst_n;
    qaccept_n_q    <= qaccept_n;
    qreq_n_history <= {qreq_n_history[1:0], qreq_n};
    idle_q         <= engine_idle;
  end

  // The power manager moves QREQn only from Q_RUN, Q_STOPPED and Q_DENIED.
  // QREQn may be high or low when the first reset starts.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else if (qreq_n != port_state_q[2]) begin
      assume ((port_state_q == QRun) || (port_state_q == QStopped) || (port_state_q == QDenied));
    end
  end

  // Clock enables and bank sleep
  always_comb begin
    if (started && rst_n) begin
      assert (((unit_work | unit_busy) & ~pwr.clk_en) == '0);
      assert ((pwr.bank_sleep & (bank_live | bank_wanted | bank_queued)) == '0);
    end
    if (started && !rst_n) begin
      assert (pwr.clk_en == '1);
      assert (pwr.bank_sleep == '0);
    end
  end

  // Q-channel: legal states, legal moves, and acceptance only when idle
  always_comb begin
    if (started && rst_n) begin
      assert (port_state != 3'b001 && port_state != 3'b101);
      assert (pwr.quiescent == !qaccept_n);
      assert (!(s_axil_awvalid || s_axil_arvalid) || qactive);
    end
    if (started && rst_n && rst_n_q) begin
      assert (!(!qaccept_n && qaccept_n_q) || idle_q);
      case (port_state_q)
        QRun: assert (port_state == QRun || port_state == QRequest);
        QRequest:
        assert (port_state == QRequest || port_state == QStopped || port_state == QDenied);
        QStopped: assert (port_state == QStopped || port_state == QExit);
        QExit: assert (port_state == QExit || port_state == QRun);
        QDenied: assert (port_state == QDenied || port_state == QContinue);
        QContinue: assert (port_state == QContinue || port_state == QRun);
        default: assert (1'b0);
      endcase
    end
  end

  // Reset: both outputs low from the first reset cycle and in the first cycle
  // after it, an exit only once QREQn has passed the synchronizer, and a
  // denial only from run
  always_comb begin
    if (!rst_n) begin
      assert (!qaccept_n && !qdeny);
    end
    if (started && !rst_n_q && rst_n) begin
      assert (!qaccept_n && !qdeny);
    end
    if (started && rst_n && qaccept_n && !qaccept_n_q) begin
      assert (qreq_n_history[2]);
    end
    if (started && rst_n && qdeny && !port_state_q[0]) begin
      assert (qaccept_n_q);
    end
  end

  // The engine answers within three cycles (two synchronizer stages and its
  // own register) in Q_REQUEST, Q_EXIT and Q_CONTINUE
  logic [2:0] answer_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !(port_state inside {QRequest, QExit, QContinue})) begin
      answer_wait <= '0;
    end else if (answer_wait != '1) begin
      answer_wait <= answer_wait + 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n && (port_state inside {QRequest, QExit, QContinue})) begin
      assert (answer_wait < 3'd3);
    end
  end

endmodule
