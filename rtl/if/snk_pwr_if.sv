// Power controller inputs from the sequencer, command unit, mover and scratchpad
interface snk_pwr_if #(
    parameter int unsigned BANKS = snk_pkg::DefaultBanks
);
  import snk_pkg::*;

  // Per gated domain: work queued for it, and the units' own busy flags
  logic [NumGates-1:0] unit_work;
  logic [NumGates-1:0] unit_busy;
  logic [NumGates-1:0] clk_en;

  // Banks: live data, accesses waiting in the pending queues and in the
  // scratchpad's port queues, sleep and state
  logic [BANKS-1:0] bank_live;
  logic [BANKS-1:0] bank_wanted;
  logic [BANKS-1:0] bank_queued;
  logic [BANKS-1:0] bank_sleep;
  logic [BANKS-1:0] bank_awake;

  // Q-channel inputs and the quiescent state
  logic cmd_active;
  logic mem_active;
  logic quiescent;

  modport seq(output unit_work, output bank_live, output bank_wanted);
  modport cmd(output cmd_active, input quiescent);
  modport mover(output mem_active);
  modport spad(input bank_sleep, output bank_awake, output bank_queued);
  modport pwr(input unit_work, input unit_busy, output clk_en, input bank_live,
              input bank_wanted, input bank_queued, output bank_sleep, input bank_awake,
              input cmd_active, input mem_active, output quiescent);
  modport monitor(input unit_work, input unit_busy, input clk_en, input bank_live,
                  input bank_wanted, input bank_queued, input bank_sleep, input bank_awake,
                  input cmd_active, input mem_active, input quiescent);
endinterface
