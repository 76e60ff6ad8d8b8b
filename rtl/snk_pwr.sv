// Power controller: clock enables of the four gated domains, bank sleep, and
// the Q-channel to the SoC power manager. A domain's enable follows its work
// and busy flags with one cycle of hold and is forced on in reset. A bank
// sleeps after two idle cycles and wakes in the cycle it is needed again.
// Quiescence is accepted only when nothing in the engine is active, and reset
// leaves the Q-channel stopped until the synchronized QREQn is high.
module snk_pwr
  import snk_pkg::*;
#(
    parameter int unsigned BANKS = DefaultBanks
) (
    input logic clk,
    input logic rst_n,

    snk_pwr_if.pwr pwr,

    // Register port valids, for QACTIVE while the clock may be stopped
    input logic s_axil_awvalid,
    input logic s_axil_arvalid,

    // Q-channel
    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive
);

  localparam int unsigned SleepDelay = 2;

  typedef enum logic [1:0] {
    QRun,
    QStopped,
    QDenied
  } q_state_e;

  // Clock enables
  logic [NumGates-1:0] domain_active;
  logic [NumGates-1:0] domain_hold;

  assign domain_active = pwr.unit_work | pwr.unit_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      domain_hold <= '1;
    end else begin
      domain_hold <= domain_active;
    end
  end

  // The gate's latch passes the enable while the clock is low, so the reset
  // term reaches the gated flops at the first edge of the reset.
  assign pwr.clk_en = domain_active | domain_hold | {NumGates{!rst_n}};

  // Bank sleep
  logic [BANKS-1:0] bank_idle;
  logic [SleepDelay-1:0] idle_history[BANKS];
  logic [BANKS-1:0] bank_settled;

  assign bank_idle = ~pwr.bank_live & ~pwr.bank_wanted & ~pwr.bank_queued;

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (!rst_n) begin
        idle_history[bank] <= '0;
      end else begin
        idle_history[bank] <= {idle_history[bank][SleepDelay-2:0], bank_idle[bank]};
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_settled[bank] = &idle_history[bank];
    end
  end

  assign pwr.bank_sleep = bank_settled & bank_idle & {BANKS{rst_n}};

  // The wake state is the scratchpad's own concern
  logic unused_awake;
  assign unused_awake = ^pwr.bank_awake;

  // Q-channel
  logic     qreq_sync_n;
  q_state_e q_state;
  logic     qaccept_n_q;
  logic     qdeny_q;
  logic     engine_active;

  // QREQn is taken as low until the pin has passed both stages, so a reset
  // with QREQn low ends in Q_STOPPED and one with QREQn high in Q_EXIT.
  snk_sync #(
      .RESET_VALUE(1'b0)
  ) u_qreq_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (qreq_n),
      .out  (qreq_sync_n)
  );

  assign engine_active = pwr.cmd_active || pwr.mem_active || (|pwr.unit_work) || (|pwr.unit_busy);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_state     <= QStopped;
      qaccept_n_q <= 1'b0;
      qdeny_q     <= 1'b0;
    end else begin
      case (q_state)
        QRun: begin
          if (!qreq_sync_n) begin
            if (engine_active || s_axil_awvalid || s_axil_arvalid) begin
              q_state <= QDenied;
              qdeny_q <= 1'b1;
            end else begin
              q_state     <= QStopped;
              qaccept_n_q <= 1'b0;
            end
          end
        end
        QStopped: begin
          if (qreq_sync_n) begin
            q_state     <= QRun;
            qaccept_n_q <= 1'b1;
          end
        end
        QDenied: begin
          if (qreq_sync_n) begin
            q_state <= QRun;
            qdeny_q <= 1'b0;
          end
        end
        default: q_state <= QRun;
      endcase
    end
  end

  // Both outputs are low from the first reset cycle, before the registers
  // have taken their reset values.
  assign qaccept_n = rst_n && qaccept_n_q;
  assign qdeny = rst_n && qdeny_q;

  assign pwr.quiescent = (q_state == QStopped);

  // The register port valids reach QACTIVE with no flop, because the SoC may
  // have stopped our clock and must still see a waiting access.
  assign qactive = engine_active || s_axil_awvalid || s_axil_arvalid;

endmodule
