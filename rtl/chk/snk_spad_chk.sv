// Scratchpad assertions, bound into snk_spad
module snk_spad_chk
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    localparam int unsigned Ports = 8,
    localparam int unsigned ReadPorts = 4,
    localparam int unsigned RowW = LANES * CoeffW,
    localparam int unsigned RowBits = clog2_min1(BANK_ROWS),
    localparam int unsigned BankBits = clog2_min1(BANKS),
    localparam int unsigned TargetW = BankBits + 1,
    localparam int unsigned ReadLatency = 5
) (
    input logic clk,
    input logic rst_n,

    input logic [Ports-1:0]               req_valid,
    input logic [Ports-1:0]               req_ready,
    input logic [Ports-1:0][SpadRowW-1:0] req_row,
    input logic [Ports-1:0]               req_pair,
    input logic [Ports-1:0][SpadRowW-1:0] req_row_b,
    input logic [Ports-1:0]               req_half,
    input logic [Ports-1:0][    RowW-1:0] req_data,

    input logic [    Ports-1:0]                             head_valid,
    input logic [    Ports-1:0][     1:0][TargetW-1:0]      head_target,
    input logic [    Ports-1:0][     1:0][RowBits-1:0]      head_addr,
    input logic [    Ports-1:0][RowW-1:0]                   head_data,
    input logic [    Ports-1:0][     1:0]                   queue_valid,
    input logic [    Ports-1:0][     1:0][  Ports-1:0][1:0] entry_wait,
    input logic [    Ports-1:0]                             grant,
    input logic [    Ports-1:0]                             launch_valid,
    input logic [    Ports-1:0][RowW-1:0]                   launch_row,
    input logic [    BANKS-1:0]                             bank_ready,
    input logic [    BANKS-1:0][     1:0]                   half_access,
    input logic [    BANKS-1:0][     1:0]                   half_awake,
    input logic [    BANKS-1:0]                             bank_queued,
    input logic [ReadPorts-1:0]                             rsp_valid
);

  localparam int unsigned TotalRows = BANKS * BANK_ROWS;

  default clocking cb @(posedge clk);
  endclocking

  // Requests
  for (genvar p = 0; p < Ports; p++) begin : g_port
    logic [SpadRowW+1+SpadRowW+1+RowW-1:0] payload;
    assign payload = {req_row[p], req_pair[p], req_row_b[p], req_half[p], req_data[p]};

    // Held request, compared against a registered copy. The copy is taken only
    // on a stall and the rows are compared outside the property, because
    // sampling rows of 64 lanes on every cycle took two fifths of a full-build run.
    logic [$bits(payload)-1:0] payload_q;
    logic                      stalled_q;
    logic                      payload_held;

    always_ff @(posedge clk) begin
      stalled_q <= rst_n && req_valid[p] && !req_ready[p];
      if (rst_n && req_valid[p] && !req_ready[p]) begin
        payload_q <= payload;
      end
    end

    assign payload_held = !stalled_q || (payload == payload_q);

    a_req_stable :
    assert property (disable iff (!rst_n) stalled_q |-> req_valid[p] && payload_held);

    a_no_ready_in_reset :
    assert property (!rst_n |-> !req_ready[p]);

    a_row_in_range :
    assert property (disable iff (!rst_n) req_valid[p] |->
                     32'(req_row[p]) < TotalRows && (!req_pair[p] || 32'(req_row_b[p]) < TotalRows));

    // A pair must name two different half-banks
    a_pair_disjoint :
    assert property (disable iff (!rst_n) head_valid[p] |-> head_target[p][0] != head_target[p][1]);

    a_grant_ready :
    assert property (disable iff (!rst_n) grant[p] |->
                     head_valid[p] && bank_ready[head_target[p][0][TargetW-1:1]]
                     && bank_ready[head_target[p][1][TargetW-1:1]]);
  end

  // Responses: fixed latency from the grant keeps them in request order
  for (genvar p = 0; p < ReadPorts; p++) begin : g_read
    logic [7:0] outstanding;
    logic [ReadLatency-1:0] grant_history;

    // The history is reset, because grants sampled in reset are unknown
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding   <= '0;
        grant_history <= '0;
      end else begin
        outstanding   <= outstanding + 8'(req_valid[p] && req_ready[p]) - 8'(rsp_valid[p]);
        grant_history <= {grant_history[ReadLatency-2:0], grant[p]};
      end
    end

    a_rsp_latency :
    assert property (disable iff (!rst_n) rsp_valid[p] == grant_history[ReadLatency-1]);

    a_rsp_requested :
    assert property (disable iff (!rst_n) rsp_valid[p] |-> outstanding != 0);
  end

  // Half-banks: one grant each, and only while awake
  logic [BANKS-1:0][1:0] multi_grant;
  logic [BANKS-1:0][1:0] half_granted;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < 2; h++) begin
        int hits;
        hits = 0;
        for (int p = 0; p < Ports; p++) begin
          for (int s = 0; s < 2; s++) begin
            if (grant[p] && head_target[p][s] == TargetW'({b[BankBits-1:0], h[0]})) begin
              hits++;
            end
          end
        end
        multi_grant[b][h]  = hits > 1;
        half_granted[b][h] = hits != 0;
      end
    end
  end

  a_one_grant :
  assert property (disable iff (!rst_n) multi_grant == '0);

  a_launch_after_grant :
  assert property (disable iff (!rst_n) launch_valid == $past(grant));

  // Every grant reaches its arrays exactly two cycles later, whatever the
  // port, so the arrays see accesses in grant order
  logic [BANKS-1:0][1:0] half_granted_q1;
  logic [BANKS-1:0][1:0] half_granted_q2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_granted_q1 <= '0;
      half_granted_q2 <= '0;
    end else begin
      half_granted_q1 <= half_granted;
      half_granted_q2 <= half_granted_q1;
    end
  end

  a_access_in_grant_order :
  assert property (disable iff (!rst_n) half_access == half_granted_q2);

  // No access reaches an array that is asleep or still waking
  a_access_awake :
  assert property (disable iff (!rst_n) (half_access & ~half_awake) == '0);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar h = 0; h < 2; h++) begin : g_half
      a_grant_finds_awake :
      assert property (disable iff (!rst_n) half_granted[b][h] |-> ##2 half_awake[b][h]);
    end
  end

  // Ordering: a write accepted on another port before a granted request, and
  // sharing a half-bank with it, must have been granted already. Each port
  // keeps a copy of its queue with the cycle each entry was accepted in.
  function automatic logic [1:0][TargetW-1:0] decode(
      input logic [SpadRowW-1:0] row, input logic pair, input logic [SpadRowW-1:0] row_b,
      input logic half);
    logic [1:0][TargetW-1:0] target;
    for (int s = 0; s < 2; s++) begin
      logic [SpadRowW-1:0] slot_row;
      logic [ RowBits-1:0] addr;
      logic [BankBits-1:0] bank;
      logic                logical_half;
      slot_row = (s == 1 && pair) ? row_b : row;
      addr = slot_row[RowBits-1:0];
      bank = (BANKS > 1) ? slot_row[RowBits+:BankBits] : '0;
      logical_half = pair ? half : s[0];
      target[s] = {bank, logical_half ^ (^addr)};
    end
    return target;
  endfunction

  function automatic logic [1:0][RowBits-1:0] slot_addr(
      input logic [SpadRowW-1:0] row, input logic pair, input logic [SpadRowW-1:0] row_b);
    return {pair ? row_b[RowBits-1:0] : row[RowBits-1:0], row[RowBits-1:0]};
  endfunction

  logic [31:0] now;
  logic [Ports-1:0][1:0] shadow_valid;
  logic [Ports-1:0][1:0][31:0] shadow_stamp;
  logic [Ports-1:0][1:0][1:0][TargetW-1:0] shadow_target;
  logic [Ports-1:0][1:0][1:0][RowBits-1:0] shadow_addr;
  logic [Ports-1:0][1:0][RowW-1:0] shadow_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now          <= '0;
      shadow_valid <= '0;
    end else begin
      now <= now + 1'b1;
      for (int p = 0; p < Ports; p++) begin
        logic [1:0] left;
        left = shadow_valid[p];
        if (grant[p]) begin
          left = {1'b0, shadow_valid[p][1]};
          shadow_stamp[p][0]  <= shadow_stamp[p][1];
          shadow_target[p][0] <= shadow_target[p][1];
          shadow_addr[p][0]   <= shadow_addr[p][1];
          shadow_data[p][0]   <= shadow_data[p][1];
        end
        shadow_valid[p] <= left;
        if (req_valid[p] && req_ready[p]) begin
          shadow_valid[p][left[0]]  <= 1'b1;
          shadow_stamp[p][left[0]]  <= now;
          shadow_target[p][left[0]] <= decode(req_row[p], req_pair[p], req_row_b[p], req_half[p]);
          shadow_addr[p][left[0]]   <= slot_addr(req_row[p], req_pair[p], req_row_b[p]);
          shadow_data[p][left[0]]   <= req_data[p];
        end
      end
    end
  end

  logic [Ports-1:0] order_broken;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      order_broken[p] = 1'b0;
      for (int w = ReadPorts; w < Ports; w++) begin
        for (int e = 0; e < 2; e++) begin
          logic shared;
          shared = 1'b0;
          for (int s = 0; s < 2; s++) begin
            for (int t = 0; t < 2; t++) begin
              if (shadow_target[w][e][s] == shadow_target[p][0][t]) begin
                shared = 1'b1;
              end
            end
          end
          if (grant[p] && w != p && shadow_valid[w][e] && !(e == 0 && grant[w])
              && shadow_stamp[w][e] < shadow_stamp[p][0] && shared) begin
            order_broken[p] = 1'b1;
          end
        end
      end
    end
  end

  a_write_order :
  assert property (disable iff (!rst_n) order_broken == '0);

  // Queued banks, from the copies of the queues and a cycle late like the
  // mask that the power controller sees
  logic [BANKS-1:0] shadow_banks;
  logic [BANKS-1:0] shadow_banks_q;

  always_comb begin
    shadow_banks = '0;
    for (int p = 0; p < Ports; p++) begin
      for (int e = 0; e < 2; e++) begin
        for (int s = 0; s < 2; s++) begin
          if (shadow_valid[p][e]) begin
            shadow_banks[shadow_target[p][e][s][TargetW-1:1]] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_banks_q <= '0;
    end else begin
      shadow_banks_q <= shadow_banks;
    end
  end

  a_queued_banks :
  assert property (disable iff (!rst_n) bank_queued == shadow_banks_q);

  for (genvar p = 0; p < Ports; p++) begin : g_shadow
    // Rows compared outside the properties, like the held request above
    logic            head_data_match;
    logic [RowW-1:0] granted_data;
    logic            launch_data_match;

    assign head_data_match = (head_data[p] == shadow_data[p][0]);

    always_ff @(posedge clk) begin
      if (grant[p]) begin
        granted_data <= head_data[p];
      end
    end

    assign launch_data_match = (launch_row[p] == granted_data);

    a_head_decoded :
    assert property (disable iff (!rst_n) head_valid[p] |->
                     shadow_valid[p][0] && head_target[p] == shadow_target[p][0]);

    // Each port queue holds its requests in order, and takes none while full
    a_queue_room :
    assert property (disable iff (!rst_n) req_valid[p] && req_ready[p] |->
                     !shadow_valid[p][1] || grant[p]);

    a_queue_level :
    assert property (disable iff (!rst_n) queue_valid[p] == shadow_valid[p]);

    a_head_row :
    assert property (disable iff (!rst_n) shadow_valid[p][0] |->
                     head_target[p] == shadow_target[p][0] && head_addr[p] == shadow_addr[p][0]
                     && head_data_match);

    a_ready_after_pop :
    assert property (disable iff (!rst_n) grant[p] |=> req_ready[p]);

    // The launch register takes the granted head's row
    a_launch_data :
    assert property (disable iff (!rst_n) grant[p] |=> launch_data_match);

    // An entry waits only for writes queued on other ports, never for more
    // than are queued, and never for an entry that waits for it in turn
    for (genvar e = 0; e < 2; e++) begin : g_entry
      for (genvar w = 0; w < Ports; w++) begin : g_wait
        logic mutual;

        always_comb begin
          mutual = 1'b0;
          for (int f = 0; f < 2; f++) begin
            if (f < entry_wait[p][e][w] && queue_valid[w][f] && e < entry_wait[w][f][p]) begin
              mutual = 1'b1;
            end
          end
        end

        a_wait_queued :
        assert property (disable iff (!rst_n) queue_valid[p][e] && entry_wait[p][e][w] != 0 |->
                         w >= ReadPorts && w != p
                         && entry_wait[p][e][w] <= 2'(queue_valid[w][0]) + 2'(queue_valid[w][1])
                         && !mutual);
      end
    end
  end

  // Progress while the banks are ready. A head whose banks are ready is
  // granted within Ports cycles, because the arbiter's first port rotates.
  // A full port waits at most for its own head and every write queued ahead
  // of it, each granted within Ports cycles.
  localparam int unsigned WritePorts = Ports - ReadPorts;
  localparam int unsigned ReadyBound = (2 * WritePorts + 1) * Ports + 1;

  logic [Ports-1:0] head_eligible;
  logic [Ports-1:0][7:0] head_wait;
  logic [Ports-1:0][7:0] ready_wait;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      head_eligible[p] = head_valid[p] && bank_ready[head_target[p][0][TargetW-1:1]]
          && bank_ready[head_target[p][1][TargetW-1:1]];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!rst_n || !head_eligible[p] || grant[p]) begin
        head_wait[p] <= '0;
      end else if (head_wait[p] != 8'hff) begin
        head_wait[p] <= head_wait[p] + 1'b1;
      end
      if (!rst_n || req_ready[p] || !(&bank_ready)) begin
        ready_wait[p] <= '0;
      end else if (ready_wait[p] != 8'hff) begin
        ready_wait[p] <= ready_wait[p] + 1'b1;
      end
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_progress
    a_head_granted :
    assert property (disable iff (!rst_n) 32'(head_wait[p]) < Ports);

    a_ready_returns :
    assert property (disable iff (!rst_n) 32'(ready_wait[p]) < ReadyBound);
  end

  // Cover points of the test plan
  logic [Ports-1:0] wait_sleeping;

  // A port head that names a sleeping half-bank holds until that bank wakes
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      wait_sleeping[p] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (!half_awake[head_target[p][s][TargetW-1:1]][head_target[p][s][0]]) begin
          wait_sleeping[p] = head_valid[p];
        end
      end
    end
  end

  c_wake_by_dma_rd :
  cover property (disable iff (!rst_n) wait_sleeping[0]);

  c_wake_by_ntt_rd :
  cover property (disable iff (!rst_n) wait_sleeping[1]);

  c_wake_by_lanes_rd :
  cover property (disable iff (!rst_n) wait_sleeping[2]);

  c_wake_by_bconv_rd :
  cover property (disable iff (!rst_n) wait_sleeping[3]);

  c_wake_by_dma_wr :
  cover property (disable iff (!rst_n) wait_sleeping[4]);

  c_wake_by_ntt_wr :
  cover property (disable iff (!rst_n) wait_sleeping[5]);

  c_wake_by_lanes_wr :
  cover property (disable iff (!rst_n) wait_sleeping[6]);

  c_wake_by_bconv_wr :
  cover property (disable iff (!rst_n) wait_sleeping[7]);

endmodule

bind snk_spad snk_spad_chk #(
    .LANES    (LANES),
    .BANKS    (BANKS),
    .BANK_ROWS(BANK_ROWS)
) u_spad_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_row(req_row),
    .req_pair(req_pair),
    .req_row_b(req_row_b),
    .req_half(req_half),
    .req_data(req_data),
    .head_valid(head_valid),
    .head_target(head_target),
    .head_addr(head_addr),
    .head_data(head_data),
    .queue_valid(queue_valid),
    .entry_wait({
      g_port[7].u_port.entry_wait,
      g_port[6].u_port.entry_wait,
      g_port[5].u_port.entry_wait,
      g_port[4].u_port.entry_wait,
      g_port[3].u_port.entry_wait,
      g_port[2].u_port.entry_wait,
      g_port[1].u_port.entry_wait,
      g_port[0].u_port.entry_wait
    }),
    .grant(grant),
    .launch_valid(launch_valid),
    .launch_row(launch_row),
    .bank_ready(bank_ready),
    .half_access(half_access),
    .half_awake(half_awake),
    .bank_queued(pwr.bank_queued),
    .rsp_valid(rsp_valid)
);
