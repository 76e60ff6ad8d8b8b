// Proof harness for the scratchpad's port queues and arbiter, wired as in
// snk_spad with no banks behind them. We follow one accepted request, chosen
// freely, through its port queue, and a second one accepted later on another
// port, to check that a queued write is granted before a later request that
// shares a half-bank with it.
module spad_port_fv
  import snk_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter logic [PORTS-1:0] PORT_WRITE = 4'b1100,
    parameter int unsigned BANKS = 2,
    parameter int unsigned BANK_ROWS = 4,
    parameter int unsigned DATA_W = 8,
    parameter bit ORDER = 1'b1,
    parameter bit HEAD_PROGRESS = 1'b1,
    parameter int unsigned READY_BOUND = 0,
    localparam int unsigned RowBits = clog2_min1(BANK_ROWS),
    localparam int unsigned BankBits = clog2_min1(BANKS),
    localparam int unsigned TargetW = BankBits + 1,
    localparam int unsigned PortBits = clog2_min1(PORTS),
    localparam int unsigned ReadyWaitW = clog2_min1(READY_BOUND + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0]               req_valid,
    input logic [PORTS-1:0][BankBits-1:0] req_bank,
    input logic [PORTS-1:0][ RowBits-1:0] req_addr,
    input logic [PORTS-1:0]               req_pair,
    input logic [PORTS-1:0][BankBits-1:0] req_bank_b,
    input logic [PORTS-1:0][ RowBits-1:0] req_addr_b,
    input logic [PORTS-1:0]               req_half,
    input logic [PORTS-1:0][  DATA_W-1:0] req_data,
    input logic [BANKS-1:0]               bank_ready,

    input logic [PortBits-1:0] watch_port,
    input logic                watch_pick,
    input logic [PortBits-1:0] later_port,
    input logic                later_pick
);

  localparam int unsigned Depth = 2;

  // Rows as the requesters give them
  logic [PORTS-1:0][SpadRowW-1:0] req_row;
  logic [PORTS-1:0][SpadRowW-1:0] req_row_b;

  for (genvar p = 0; p < PORTS; p++) begin : g_row
    assign req_row[p]   = SpadRowW'({req_bank[p], req_addr[p]});
    assign req_row_b[p] = SpadRowW'({req_bank_b[p], req_addr_b[p]});
  end

  // Port queues and arbiter
  logic [PORTS-1:0]                                       req_ready;
  logic [PORTS-1:0]                                       head_valid;
  logic [PORTS-1:0][       1:0][TargetW-1:0]              head_target;
  logic [PORTS-1:0][       1:0][RowBits-1:0]              head_addr;
  logic [PORTS-1:0][DATA_W-1:0]                           head_data;
  logic [PORTS-1:0]                                       grant;
  logic [PORTS-1:0][       1:0]                           queue_valid;
  logic [PORTS-1:0][       1:0][        1:0][TargetW-1:0] queue_target;
  logic [PORTS-1:0][       1:0][  PORTS-1:0][        1:0] entry_wait;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    snk_spad_port #(
        .LANES     (2),
        .BANKS     (BANKS),
        .BANK_ROWS (BANK_ROWS),
        .DATA_W    (DATA_W),
        .PORTS     (PORTS),
        .PORT_WRITE(PORT_WRITE),
        .SELF      (p)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .req_valid       (req_valid[p]),
        .req_ready       (req_ready[p]),
        .req_row         (req_row[p]),
        .req_pair        (req_pair[p]),
        .req_row_b       (req_row_b[p]),
        .req_half        (req_half[p]),
        .req_data        (req_data[p]),
        .head_valid      (head_valid[p]),
        .head_target     (head_target[p]),
        .head_addr       (head_addr[p]),
        .head_data       (head_data[p]),
        .head_pop        (grant[p]),
        .queue_valid     (queue_valid[p]),
        .queue_target    (queue_target[p]),
        .all_queue_valid (queue_valid),
        .all_queue_target(queue_target),
        .all_pop         (grant)
    );

    assign entry_wait[p] = u_port.entry_wait;
  end

  snk_spad_arb #(
      .PORTS(PORTS),
      .BANKS(BANKS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_valid (head_valid),
      .port_target(head_target),
      .bank_ready (bank_ready),
      .grant      (grant)
  );

  // Half-bank targets of a request: the bank from the row's high bits, and the
  // logical half swapped on rows of odd parity
  function automatic logic [1:0][TargetW-1:0] decode(
      input logic [BankBits-1:0] bank, input logic [RowBits-1:0] addr, input logic pair,
      input logic [BankBits-1:0] bank_b, input logic [RowBits-1:0] addr_b, input logic half);
    logic [1:0][TargetW-1:0] target;
    if (pair) begin
      target[0] = {bank, half ^ (^addr)};
      target[1] = {bank_b, half ^ (^addr_b)};
    end else begin
      target[0] = {bank, ^addr};
      target[1] = {bank, !(^addr)};
    end
    return target;
  endfunction

  function automatic logic [1:0][RowBits-1:0] addresses(
      input logic [RowBits-1:0] addr, input logic pair, input logic [RowBits-1:0] addr_b);
    return pair ? {addr_b, addr} : {addr, addr};
  endfunction

  function automatic logic shares_half(input logic [1:0][TargetW-1:0] first,
                                       input logic [1:0][TargetW-1:0] second);
    return first[0] == second[0] || first[0] == second[1] || first[1] == second[0]
        || first[1] == second[1];
  endfunction

  logic [PORTS-1:0][1:0][TargetW-1:0] req_target;
  logic [PORTS-1:0]                   push;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      req_target[p] =
          decode(req_bank[p], req_addr[p], req_pair[p], req_bank_b[p], req_addr_b[p], req_half[p]);
    end
  end

  assign push = req_valid & req_ready;

  // Reset first, then the requesters' side of the contract. A pair names two
  // different half-banks.
  logic                started = 1'b0;
  logic [PortBits-1:0] watch_port_q;
  logic [PortBits-1:0] later_port_q;

  always_ff @(posedge clk) begin
    started      <= 1'b1;
    watch_port_q <= watch_port;
    later_port_q <= later_port;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch_port == watch_port_q);
      assume (later_port == later_port_q);
    end
    assume (32'(watch_port) < PORTS);
    assume (32'(later_port) < PORTS);
    assume (later_port != watch_port);
    for (int p = 0; p < PORTS; p++) begin
      assume (!req_valid[p] || req_target[p][0] != req_target[p][1]);
    end
  end

  // Entries held by each queue
  logic [PORTS-1:0][1:0] held;
  logic [PORTS-1:0][1:0] held_left;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      held_left[p] = held[p] - 2'(grant[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        held[p] <= held_left[p] + 2'(push[p]);
      end
    end
  end

  // The watched request and the number of entries ahead of it
  logic                           watched;
  logic [       1:0]              watched_ahead;
  logic [       1:0][TargetW-1:0] watched_target;
  logic [       1:0][RowBits-1:0] watched_addr;
  logic [DATA_W-1:0]              watched_data;
  logic                           watched_pop;
  logic                           later;
  logic [       1:0]              later_ahead;

  assign watched_pop = watched && watched_ahead == 0 && grant[watch_port];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched <= 1'b0;
    end else if (!watched && !later && push[watch_port] && watch_pick) begin
      watched <= 1'b1;
      watched_ahead <= held_left[watch_port];
      watched_target <= req_target[watch_port];
      watched_addr <= addresses(req_addr[watch_port], req_pair[watch_port], req_addr_b[watch_port]);
      watched_data <= req_data[watch_port];
    end else if (watched && grant[watch_port]) begin
      watched       <= watched_ahead != 0;
      watched_ahead <= watched_ahead - 1'b1;
    end
  end

  // A later request on another port that shares a half-bank with the watched
  // one, if that is a write. It is taken only once the watched request is
  // queued, so it was accepted in a later cycle.
  logic later_shares;

  assign later_shares = watched && PORT_WRITE[watch_port] && shares_half(
      req_target[later_port], watched_target
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      later <= 1'b0;
    end else if (!later && push[later_port] && later_pick && later_shares) begin
      later       <= 1'b1;
      later_ahead <= held_left[later_port];
    end else if (later && grant[later_port]) begin
      later       <= later_ahead != 0;
      later_ahead <= later_ahead - 1'b1;
    end
  end

  // Cycles that an eligible head has waited, and that a port has not been
  // ready while every bank was
  logic [PORTS-1:0][    PortBits:0] head_wait;
  logic [PORTS-1:0][ReadyWaitW-1:0] ready_wait;
  logic [PORTS-1:0]                 head_eligible;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      head_eligible[p] = head_valid[p] && bank_ready[head_target[p][0][TargetW-1:1]]
          && bank_ready[head_target[p][1][TargetW-1:1]];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n || !head_eligible[p] || grant[p]) begin
        head_wait[p] <= '0;
      end else if (head_wait[p] != PORTS) begin
        head_wait[p] <= head_wait[p] + 1'b1;
      end
      if (!rst_n || req_ready[p] || !(&bank_ready)) begin
        ready_wait[p] <= '0;
      end else if (32'(ready_wait[p]) != READY_BOUND) begin
        ready_wait[p] <= ready_wait[p] + 1'b1;
      end
    end
  end

  // A pop leaves room, so the port is ready in the next cycle
  logic [PORTS-1:0] popped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped <= '0;
    end else begin
      popped <= grant;
    end
  end

  // Half-bank grants
  logic [(1 << TargetW)-1:0] half_grants;
  logic                      half_granted_twice;

  always_comb begin
    half_grants = '0;
    half_granted_twice = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      for (int s = 0; s < 2; s++) begin
        if (grant[p]) begin
          half_granted_twice |= half_grants[head_target[p][s]];
          half_grants[head_target[p][s]] = 1'b1;
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        // No request accepted without a free slot, none lost
        assert (!push[p] || held_left[p] < Depth);
        assert (held[p] == 2'(queue_valid[p][0]) + 2'(queue_valid[p][1]));

        // Pops only of a valid head whose banks are ready
        assert (!grant[p] || head_eligible[p]);

        // An entry waits only for writes queued on other ports, and never for
        // one that waits for it in turn
        if (ORDER) begin
          for (int e = 0; e < Depth; e++) begin
            for (int w = 0; w < PORTS; w++) begin
              if (queue_valid[p][e]) begin
                assert (entry_wait[p][e][w] <= held[w]);
                assert (entry_wait[p][e][w] == 0 || (PORT_WRITE[w] && w != p));
                for (int f = 0; f < Depth; f++) begin
                  assert (!(32'(f) < 32'(entry_wait[p][e][w]) && queue_valid[w][f]
                            && 32'(e) < 32'(entry_wait[w][f][p])));
                end
              end
            end
          end
        end

        // Progress
        if (HEAD_PROGRESS) begin
          assert (head_wait[p] < PORTS);
          assert (!popped[p] || req_ready[p]);
        end
        if (READY_BOUND != 0) begin
          assert (ready_wait[p] < READY_BOUND);
        end
      end

      // Order within a port
      if (ORDER && watched) begin
        assert (watched_ahead < held[watch_port]);
      end
      if (ORDER && watched && watched_ahead == 0) begin
        assert (head_target[watch_port] == watched_target);
        assert (head_addr[watch_port] == watched_addr);
        assert (head_data[watch_port] == watched_data);
      end

      // Order of a write against a later request on another port
      if (ORDER && later && later_ahead == 0 && grant[later_port]) begin
        assert (!watched || watched_pop);
      end

      assert (!half_granted_twice);
    end
  end

endmodule
