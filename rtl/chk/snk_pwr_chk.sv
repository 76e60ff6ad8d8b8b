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
    input logic [   BANKS-1:0] bank_sleep,
    input logic                cmd_active,
    input logic                mem_active,
    input logic                quiescent,
    input logic                awvalid,
    input logic                arvalid,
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

  // Banks with live data or a waiting access stay awake
  a_no_sleep_when_needed :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_sleep & (bank_live | bank_wanted)) == '0);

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

  // The command unit and the units keep still while quiescent
  a_still_while_quiescent :
  assert property (@(posedge clk) disable iff (!rst_n) quiescent |-> !cmd_active &&
      !mem_active && !(|unit_work) && !(|unit_busy));

  a_qactive_from_valids :
  assert property (@(posedge clk) (awvalid || arvalid) |-> qactive);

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
    .bank_sleep (pwr.bank_sleep),
    .cmd_active (pwr.cmd_active),
    .mem_active (pwr.mem_active),
    .quiescent  (pwr.quiescent),
    .awvalid    (s_axil_awvalid),
    .arvalid    (s_axil_arvalid),
    .qreq_sync_n(qreq_sync_n),
    .qaccept_n  (qaccept_n),
    .qdeny      (qdeny),
    .qactive    (qactive)
);
