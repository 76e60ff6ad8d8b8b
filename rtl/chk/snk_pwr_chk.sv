// Assertions on the power controller, bound into every instance
module snk_pwr_chk
  import snk_pkg::*;
#(
    parameter int unsigned BANKS = DefaultBanks
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NumGates-1:0] unit_work,
    input logic [NumGates-1:0] unit_busy,
    input logic [NumGates-1:0] clk_en,
    input logic [   BANKS-1:0] bank_live,
    input logic [   BANKS-1:0] bank_wanted,
    input logic [   BANKS-1:0] bank_queued,
    input logic [   BANKS-1:0] bank_sleep,
    input logic                cmd_active,
    input logic                mem_active,
    input logic                quiescent,
    input logic                awvalid,
    input logic                arvalid,
    input logic                qreq_n,
    input logic                qreq_sync_n,
    input logic                qaccept_n,
    input logic                qdeny,
    input logic                qactive
);

  // Never gate a domain with work or a busy unit
  a_enable_with_work :
  assert property (@(posedge clk) disable iff (!rst_n) (unit_work | unit_busy) == ((unit_work | unit_busy) & clk_en));

  a_enable_in_reset :
  assert property (@(posedge clk) !rst_n |-> &clk_en);

  // Banks with live data, a waiting micro-op or a queued request stay awake
  a_no_sleep_when_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (bank_sleep & (bank_live | bank_wanted | bank_queued)) == '0);

  a_awake_in_reset :
  assert property (@(posedge clk) !rst_n |-> bank_sleep == '0);

  // Q-channel handshake
  a_accept_or_deny :
  assert property (@(posedge clk) disable iff (!rst_n) !(qdeny && !qaccept_n));

  a_accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qaccept_n) |-> $past(!qreq_sync_n));

  a_accept_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qaccept_n
  ) |-> $past(
      !cmd_active && !mem_active && !(|unit_work) && !(|unit_busy) && !awvalid && !arvalid
  ));

  a_exit_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qaccept_n) |-> $past(qreq_sync_n));

  a_deny_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!qreq_sync_n));

  a_deny_ends_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(qreq_sync_n));

  a_quiescent_is_accept :
  assert property (@(posedge clk) disable iff (!rst_n) quiescent == !qaccept_n);

  // The command unit and the units keep still after an accept. After a reset
  // the engine can wait in Q_STOPPED while the mover and the register port
  // finish what they owed from before it, so only the units are held there.
  logic stop_by_accept;
  logic stop_by_accept_q;
  logic qaccept_n_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_by_accept_q <= 1'b0;
    end else begin
      stop_by_accept_q <= stop_by_accept;
    end
    qaccept_n_q <= qaccept_n;
  end

  assign stop_by_accept = !qaccept_n && (stop_by_accept_q || qaccept_n_q);

  a_still_while_quiescent :
  assert property (@(posedge clk) disable iff (!rst_n) stop_by_accept |-> !cmd_active &&
      !mem_active && !(|unit_work) && !(|unit_busy));

  a_no_work_while_quiescent :
  assert property (@(posedge clk) disable iff (!rst_n) quiescent |-> !(|unit_work) &&
      !(|unit_busy));

  a_qactive_from_valids :
  assert property (@(posedge clk) (awvalid || arvalid) |-> qactive);

  // LPI states at the ports, as {QREQn, QACCEPTn, QDENY}
  localparam logic [2:0] QRun = 3'b110;
  localparam logic [2:0] QRequest = 3'b010;
  localparam logic [2:0] QStopped = 3'b000;
  localparam logic [2:0] QExit = 3'b100;
  localparam logic [2:0] QDenied = 3'b011;
  localparam logic [2:0] QContinue = 3'b111;

  logic [2:0] q_port;
  logic [2:0] q_port_q;
  logic       rst_n_q;

  assign q_port = {qreq_n, qaccept_n, qdeny};

  always_ff @(posedge clk) begin
    q_port_q <= q_port;
    rst_n_q  <= rst_n;
  end

  // The power manager moves QREQn only in Q_RUN, Q_STOPPED and Q_DENIED
  m_qreq_moves :
  assume property (@(posedge clk) disable iff (!rst_n) rst_n_q && (qreq_n != q_port_q[2]) |->
                   q_port_q inside {QRun, QStopped, QDenied});

  a_q_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   q_port inside {QRun, QRequest, QStopped, QExit, QDenied, QContinue});

  a_q_from_run :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && q_port_q == QRun |->
                   q_port inside {QRun, QRequest});

  a_q_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && q_port_q == QRequest |->
                   q_port inside {QRequest, QStopped, QDenied});

  a_q_from_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && q_port_q == QStopped |->
                   q_port inside {QStopped, QExit});

  a_q_from_exit :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && q_port_q == QExit |->
                   q_port inside {QExit, QRun});

  a_q_from_denied :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && q_port_q == QDenied |->
                   q_port inside {QDenied, QContinue});

  a_q_from_continue :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && q_port_q == QContinue |->
                   q_port inside {QContinue, QRun});

  // An answer in Q_REQUEST, Q_EXIT and Q_CONTINUE within three cycles, the
  // synchronizer's two and the state register's one
  logic [2:0] answer_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !(q_port inside {QRequest, QExit, QContinue})) begin
      answer_wait <= '0;
    end else if (answer_wait != '1) begin
      answer_wait <= answer_wait + 1'b1;
    end
  end

  a_q_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   q_port inside {QRequest, QExit, QContinue} |-> answer_wait < 3'd3);

  // Reset: both outputs low from the first reset cycle, and Q_STOPPED or
  // Q_EXIT at the release
  a_q_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !qaccept_n && !qdeny);

  a_q_low_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n_q |-> !qaccept_n && !qdeny);

  // QREQn must have been high at the pin three cycles earlier, two for the
  // synchronizer and one for the state register. A synchronizer stage that
  // keeps its value across a reset breaks this.
  a_exit_after_pin :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qaccept_n) |-> $past(qreq_n, 3));

  a_deny_from_run :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(qaccept_n));

  // Cover points of the test plan
  logic [BANKS-1:0] held_data;

  // Banks that held live data during the current spell of activity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_data <= '0;
    end else begin
      held_data <= cmd_active ? held_data | bank_live : '0;
    end
  end

  c_q_accept :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(qaccept_n));

  c_q_deny :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny));

  c_q_exit :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qaccept_n));

  c_dr03_dead_bank_sleeps :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_active && |(held_data & bank_sleep));

  c_dr08_live_banks_past_budget :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(bank_live) * 64 > 29 * BANKS);

  c_dr10_deny_with_job :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) && cmd_active);

  c_dr14_enable_forced_in_reset :
  cover property (@(posedge clk) !rst_n && &clk_en && (unit_work | unit_busy) != '1);

endmodule

bind snk_pwr snk_pwr_chk #(
    .BANKS(BANKS)
) u_pwr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .unit_work  (pwr.unit_work),
    .unit_busy  (pwr.unit_busy),
    .clk_en     (pwr.clk_en),
    .bank_live  (pwr.bank_live),
    .bank_wanted(pwr.bank_wanted),
    .bank_queued(pwr.bank_queued),
    .bank_sleep (pwr.bank_sleep),
    .cmd_active (pwr.cmd_active),
    .mem_active (pwr.mem_active),
    .quiescent  (pwr.quiescent),
    .awvalid    (s_axil_awvalid),
    .arvalid    (s_axil_arvalid),
    .qreq_n     (qreq_n),
    .qreq_sync_n(qreq_sync_n),
    .qaccept_n  (qaccept_n),
    .qdeny      (qdeny),
    .qactive    (qactive)
);
