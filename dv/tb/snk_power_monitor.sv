// Clock-enable off fractions and bank sleep against live data, probed inside the engine
module snk_power_monitor
  import snk_tb_pkg::*;
#(
    parameter int unsigned GATES = 4,
    parameter int unsigned BANKS = 64,
    parameter int unsigned GRACE = SleepEntryAwakeCycles
) (
    input logic             clk,
    input logic             rst_n,
    input logic [GATES-1:0] clk_en,
    input logic [BANKS-1:0] bank_awake,
    input logic [BANKS-1:0] bank_live,
    input logic [BANKS-1:0] bank_wanted,
    input logic [BANKS-1:0] bank_sleep
);

  bit active = 0;
  longint unsigned cycles = 0;
  longint unsigned off_cycles[GATES];
  longint unsigned dead_bank_cycles = 0;
  longint unsigned awake_bank_cycles = 0;
  longint unsigned waiting_on_sleep = 0;
  longint unsigned sleeping_bank_cycles = 0;
  int unsigned peak_live = 0;
  int unsigned peak_awake = 0;
  int unsigned dead_run[BANKS];
  int unsigned first_dead_bank = 0;
  longint unsigned first_dead_cycle = 0;

  function automatic void start();
    active = 1;
    cycles = 0;
    dead_bank_cycles = 0;
    awake_bank_cycles = 0;
    waiting_on_sleep = 0;
    sleeping_bank_cycles = 0;
    peak_live = 0;
    peak_awake = 0;
    foreach (off_cycles[i]) off_cycles[i] = 0;
  endfunction

  function automatic void stop();
    active = 0;
  endfunction

  function automatic real off_percent(input int unsigned gate);
    return (cycles == 0) ? 0.0 : 100.0 * real'(off_cycles[gate]) / real'(cycles);
  endfunction

  // A bank awake with no live data and no pending access longer than GRACE cycles is dead
  always @(posedge clk) begin
    int unsigned live;
    int unsigned awake;
    if (rst_n !== 1'b1) begin
      foreach (dead_run[i]) dead_run[i] = 0;
    end else begin
      live = 0;
      awake = 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_live[bank] === 1'b1) live++;
        if (bank_awake[bank] === 1'b1) awake++;
        if (active && bank_sleep[bank] === 1'b1) sleeping_bank_cycles++;
        if (bank_awake[bank] === 1'b1 && bank_live[bank] !== 1'b1 && bank_wanted[bank] !== 1'b1)
          dead_run[bank]++;
        else
          dead_run[bank] = 0;
        // An access waits on a bank that is asleep or still waking
        if (active && bank_wanted[bank] === 1'b1 && bank_awake[bank] !== 1'b1) waiting_on_sleep++;
        if (active && dead_run[bank] > GRACE) begin
          if (dead_bank_cycles == 0) begin
            first_dead_bank = bank;
            first_dead_cycle = cycles;
          end
          dead_bank_cycles++;
        end
      end
      if (active) begin
        cycles++;
        awake_bank_cycles += awake;
        if (live > peak_live) peak_live = live;
        if (awake > peak_awake) peak_awake = awake;
        for (int gate = 0; gate < GATES; gate++) if (clk_en[gate] !== 1'b1) off_cycles[gate]++;
      end
    end
  end

endmodule
