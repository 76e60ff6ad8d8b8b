// Scratchpad requester port. The port decodes each request into its two
// half-bank targets and holds up to two decoded requests for the arbiter. The
// low LANES/2 words (slot 0) and the high words (slot 1) each name one half-bank,
// so a whole row and a paired access look the same to the crossbar.
module snk_spad_port
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned DATA_W = LANES * CoeffW,
    parameter int unsigned PORTS = 8,
    parameter logic [PORTS-1:0] PORT_WRITE = '0,
    parameter int unsigned SELF = 0,
    localparam int unsigned RowBits = clog2_min1(BANK_ROWS),
    localparam int unsigned BankBits = clog2_min1(BANKS),
    localparam int unsigned TargetW = BankBits + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                req_valid,
    output logic                req_ready,
    input  logic [SpadRowW-1:0] req_row,
    input  logic                req_pair,
    input  logic [SpadRowW-1:0] req_row_b,
    input  logic                req_half,
    input  logic [  DATA_W-1:0] req_data,

    output logic                           head_valid,
    output logic [       1:0][TargetW-1:0] head_target,
    output logic [       1:0][RowBits-1:0] head_addr,
    output logic [DATA_W-1:0]              head_data,
    input  logic                           head_pop,

    // Queues of every port, for ordering behind earlier writes
    output logic [      1:0]                                queue_valid,
    output logic [      1:0][1:0][TargetW-1:0]              queue_target,
    input  logic [PORTS-1:0][1:0]                           all_queue_valid,
    input  logic [PORTS-1:0][1:0][        1:0][TargetW-1:0] all_queue_target,
    input  logic [PORTS-1:0]                                all_pop
);

  // Request decode
  logic [SpadRowW-1:0] slot_row[2];
  logic [1:0][TargetW-1:0] new_target;
  logic [1:0][RowBits-1:0] new_addr;

  always_comb begin
    slot_row[0] = req_row;
    slot_row[1] = req_pair ? req_row_b : req_row;
    for (int s = 0; s < 2; s++) begin
      logic logical_half;
      logic [BankBits-1:0] bank;
      logical_half = req_pair ? req_half : s[0];
      new_addr[s] = slot_row[s][RowBits-1:0];
      bank = (BANKS > 1) ? slot_row[s][RowBits+:BankBits] : '0;
      // Rows of odd parity keep their halves swapped
      new_target[s] = {bank, logical_half ^ (^new_addr[s])};
    end
  end

  // A new request waits for every write queued on another port that shares a
  // half-bank with it. A writer retires once its last row is accepted here, so
  // a dependent reader on another port can arrive while that row still waits.
  logic [PORTS-1:0][1:0] new_wait;

  always_comb begin
    for (int w = 0; w < PORTS; w++) begin
      logic [1:0] left_valid;
      logic [1:0][1:0][TargetW-1:0] left_target;
      logic [1:0] hit;
      left_valid = all_pop[w] ? {1'b0, all_queue_valid[w][1]} : all_queue_valid[w];
      left_target = all_pop[w] ? {all_queue_target[w][1], all_queue_target[w][1]}
                               : all_queue_target[w];
      for (int e = 0; e < 2; e++) begin
        hit[e] = 1'b0;
        for (int s = 0; s < 2; s++) begin
          for (int t = 0; t < 2; t++) begin
            if (new_target[s] == left_target[e][t]) begin
              hit[e] = 1'b1;
            end
          end
        end
        hit[e] = hit[e] && left_valid[e] && PORT_WRITE[w] && (w != SELF);
      end
      new_wait[w] = hit[1] ? 2'd2 : hit[0] ? 2'd1 : 2'd0;
    end
  end

  // Two-entry queue; entry 0 is the head, except for the data
  logic [1:0] entry_valid;
  logic [1:0][1:0][TargetW-1:0] entry_target;
  logic [1:0][1:0][RowBits-1:0] entry_addr;
  logic [1:0][DATA_W-1:0] entry_data;
  logic [1:0][PORTS-1:0][1:0] entry_wait;
  logic [1:0][PORTS-1:0][1:0] wait_left;
  logic push;
  logic [1:0] valid_after_pop;
  logic ready_q;

  assign push = req_valid && ready_q;
  assign valid_after_pop = head_pop ? {1'b0, entry_valid[1]} : entry_valid;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      for (int w = 0; w < PORTS; w++) begin
        wait_left[e][w] = entry_wait[e][w] - 2'((entry_wait[e][w] != 0) && all_pop[w]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_wait  <= '0;
      ready_q     <= 1'b0;
    end else begin
      entry_valid <= valid_after_pop;
      entry_wait  <= head_pop ? {wait_left[1], wait_left[1]} : wait_left;
      if (push) begin
        entry_valid[valid_after_pop[0]] <= 1'b1;
        entry_wait[valid_after_pop[0]]  <= new_wait;
      end
      ready_q <= !(valid_after_pop[0] && (valid_after_pop[1] || push));
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      entry_target[0] <= entry_target[1];
      entry_addr[0]   <= entry_addr[1];
    end
    if (push && !valid_after_pop[0]) begin
      entry_target[0] <= new_target;
      entry_addr[0]   <= new_addr;
    end
    if (push && valid_after_pop[0]) begin
      entry_target[1] <= new_target;
      entry_addr[1]   <= new_addr;
    end
  end

  // Row data stays in the slot it was written to, and two pointers name the
  // head and the tail. The grant then drives only the head pointer, not a
  // shift of every data bit, because it arrives late in the cycle.
  logic head_slot;
  logic tail_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_slot <= 1'b0;
      tail_slot <= 1'b0;
    end else begin
      head_slot <= head_slot ^ head_pop;
      tail_slot <= tail_slot ^ push;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_data[tail_slot] <= req_data;
    end
  end

  assign req_ready    = ready_q && rst_n;
  assign head_valid   = entry_valid[0] && (entry_wait[0] == '0);
  assign head_target  = entry_target[0];
  assign head_addr    = entry_addr[0];
  assign head_data    = entry_data[head_slot];
  assign queue_valid  = entry_valid;
  assign queue_target = entry_target;

endmodule
