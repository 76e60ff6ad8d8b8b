// Banked scratchpad. Eight requester ports reach BANKS banks through a
// crossbar. Going in, a request passes the port queue, the launch register in
// the middle of the crossbar and the half-bank access register. Coming back,
// read data passes the half-bank read-data register and the port response
// register. A read returns exactly five cycles after its grant, so responses
// come back in request order on every port.
module snk_spad
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    localparam int unsigned HalfW = LANES / 2 * CoeffW,
    localparam int unsigned RowW = LANES * CoeffW,
    localparam int unsigned RowBits = clog2_min1(BANK_ROWS),
    localparam int unsigned BankBits = clog2_min1(BANKS),
    localparam int unsigned TargetW = BankBits + 1
) (
    input logic clk,
    input logic rst_n,

    snk_spad_rd_if.spad dma_rd,
    snk_spad_rd_if.spad ntt_rd,
    snk_spad_rd_if.spad lanes_rd,
    snk_spad_rd_if.spad bconv_rd,
    snk_spad_wr_if.spad dma_wr,
    snk_spad_wr_if.spad ntt_wr,
    snk_spad_wr_if.spad lanes_wr,
    snk_spad_wr_if.spad bconv_wr,

    snk_pwr_if.spad pwr
);

  // Ports 0 to 3 read, 4 to 7 write
  localparam int unsigned Ports = 8;
  localparam int unsigned ReadPorts = 4;
  localparam logic [Ports-1:0] PortWrite = 8'hf0;
  localparam int unsigned ReturnStages = 3;

  // The row fields must reach every row
  if (spad_row_bits(BANKS, BANK_ROWS) > SpadRowW) begin : g_row_width_check
    $error(
        "snk_spad: %0d banks of %0d rows exceed the %0d-bit row fields", BANKS, BANK_ROWS, SpadRowW
    );
  end

  // Requests gathered from the interfaces
  logic [    Ports-1:0]               req_valid;
  logic [    Ports-1:0]               req_ready;
  logic [    Ports-1:0][SpadRowW-1:0] req_row;
  logic [    Ports-1:0]               req_pair;
  logic [    Ports-1:0][SpadRowW-1:0] req_row_b;
  logic [    Ports-1:0]               req_half;
  logic [    Ports-1:0][    RowW-1:0] req_data;

  logic [ReadPorts-1:0]               rsp_valid;
  logic [ReadPorts-1:0][    RowW-1:0] rsp_data;

  assign req_valid = {
    bconv_wr.req_valid,
    lanes_wr.req_valid,
    ntt_wr.req_valid,
    dma_wr.req_valid,
    bconv_rd.req_valid,
    lanes_rd.req_valid,
    ntt_rd.req_valid,
    dma_rd.req_valid
  };
  assign req_row = {
    bconv_wr.req_row,
    lanes_wr.req_row,
    ntt_wr.req_row,
    dma_wr.req_row,
    bconv_rd.req_row,
    lanes_rd.req_row,
    ntt_rd.req_row,
    dma_rd.req_row
  };
  assign req_pair = {
    bconv_wr.req_pair,
    lanes_wr.req_pair,
    ntt_wr.req_pair,
    dma_wr.req_pair,
    bconv_rd.req_pair,
    lanes_rd.req_pair,
    ntt_rd.req_pair,
    dma_rd.req_pair
  };
  assign req_row_b = {
    bconv_wr.req_row_b,
    lanes_wr.req_row_b,
    ntt_wr.req_row_b,
    dma_wr.req_row_b,
    bconv_rd.req_row_b,
    lanes_rd.req_row_b,
    ntt_rd.req_row_b,
    dma_rd.req_row_b
  };
  assign req_half = {
    bconv_wr.req_half,
    lanes_wr.req_half,
    ntt_wr.req_half,
    dma_wr.req_half,
    bconv_rd.req_half,
    lanes_rd.req_half,
    ntt_rd.req_half,
    dma_rd.req_half
  };
  assign req_data = {
    bconv_wr.req_data, lanes_wr.req_data, ntt_wr.req_data, dma_wr.req_data, {ReadPorts{RowW'(0)}}
  };

  assign dma_rd.req_ready = req_ready[0];
  assign ntt_rd.req_ready = req_ready[1];
  assign lanes_rd.req_ready = req_ready[2];
  assign bconv_rd.req_ready = req_ready[3];
  assign dma_wr.req_ready = req_ready[4];
  assign ntt_wr.req_ready = req_ready[5];
  assign lanes_wr.req_ready = req_ready[6];
  assign bconv_wr.req_ready = req_ready[7];

  assign dma_rd.rsp_valid = rsp_valid[0];
  assign ntt_rd.rsp_valid = rsp_valid[1];
  assign lanes_rd.rsp_valid = rsp_valid[2];
  assign bconv_rd.rsp_valid = rsp_valid[3];
  assign dma_rd.rsp_data = rsp_data[0];
  assign ntt_rd.rsp_data = rsp_data[1];
  assign lanes_rd.rsp_data = rsp_data[2];
  assign bconv_rd.rsp_data = rsp_data[3];

  // Port queues
  logic [Ports-1:0]                                     head_valid;
  logic [Ports-1:0][     1:0][TargetW-1:0]              head_target;
  logic [Ports-1:0][     1:0][RowBits-1:0]              head_addr;
  logic [Ports-1:0][RowW-1:0]                           head_data;
  logic [Ports-1:0]                                     grant;
  logic [Ports-1:0][     1:0]                           queue_valid;
  logic [Ports-1:0][     1:0][        1:0][TargetW-1:0] queue_target;

  for (genvar p = 0; p < Ports; p++) begin : g_port
    localparam int unsigned DataW = PortWrite[p] ? RowW : 1;

    snk_spad_port #(
        .LANES     (LANES),
        .BANKS     (BANKS),
        .BANK_ROWS (BANK_ROWS),
        .DATA_W    (DataW),
        .PORTS     (Ports),
        .PORT_WRITE(PortWrite),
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
        .req_data        (req_data[p][DataW-1:0]),
        .head_valid      (head_valid[p]),
        .head_target     (head_target[p]),
        .head_addr       (head_addr[p]),
        .head_data       (head_data[p][DataW-1:0]),
        .head_pop        (grant[p]),
        .queue_valid     (queue_valid[p]),
        .queue_target    (queue_target[p]),
        .all_queue_valid (queue_valid),
        .all_queue_target(queue_target),
        .all_pop         (grant)
    );

    if (!PortWrite[p]) begin : g_read_only
      assign head_data[p][RowW-1:1] = '0;
    end
  end

  // Banks named by a request in a port queue. A unit counts a row as done once
  // its port takes it, so after a flush has cleared every region such rows can
  // still wait here for a waking bank. The power controller keeps these banks
  // awake until the rows land. The mask is registered because it crosses the
  // die to every bank's sleep input, and a request that meets a sleeping bank
  // waits for the wake anyway.
  logic [BANKS-1:0] queued_banks;
  logic [BANKS-1:0] queued_banks_q;

  always_comb begin
    queued_banks = '0;
    for (int p = 0; p < Ports; p++) begin
      for (int e = 0; e < 2; e++) begin
        for (int s = 0; s < 2; s++) begin
          if (queue_valid[p][e]) begin
            queued_banks[queue_target[p][e][s][TargetW-1:1]] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_banks_q <= '0;
    end else begin
      queued_banks_q <= queued_banks;
    end
  end

  assign pwr.bank_queued = queued_banks_q;

  // Arbiter
  logic [BANKS-1:0] bank_ready;

  snk_spad_arb #(
      .PORTS(Ports),
      .BANKS(BANKS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_valid (head_valid),
      .port_target(head_target),
      .bank_ready (bank_ready),
      .grant      (grant)
  );

  // Launch registers. Every grant is registered here, next to the arbiter,
  // so that the long wires out to the banks start at a flop.
  localparam int unsigned WritePorts = Ports - ReadPorts;

  logic [     Ports-1:0]                        launch_valid;
  logic [     Ports-1:0][     1:0][TargetW-1:0] launch_target;
  logic [     Ports-1:0][     1:0][RowBits-1:0] launch_addr;
  logic [WritePorts-1:0][RowW-1:0]              launch_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_valid <= '0;
    end else begin
      launch_valid <= grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (grant[p]) begin
        launch_target[p] <= head_target[p];
        launch_addr[p]   <= head_addr[p];
      end
    end
    // The data register follows the queue head while one is waiting, so the
    // late grant does not have to reach every data bit.
    for (int w = 0; w < WritePorts; w++) begin
      if (head_valid[ReadPorts+w]) begin
        launch_data[w] <= head_data[ReadPorts+w];
      end
    end
  end

  // Write rows go out to every bank, which picks its halves in its slot
  // select. Read ports launch no data.
  logic [Ports-1:0][RowW-1:0] launch_row;

  assign launch_row = {launch_data, {ReadPorts{RowW'(0)}}};

  // Banks; half_access is observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS-1:0][1:0]            half_access;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BANKS-1:0][1:0]            half_awake;
  logic [BANKS-1:0][1:0][HalfW-1:0] bank_read_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    snk_spad_bank #(
        .LANES     (LANES),
        .BANKS     (BANKS),
        .BANK_ROWS (BANK_ROWS),
        .PORTS     (Ports),
        .PORT_WRITE(PortWrite),
        .BANK_INDEX(b)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .launch_valid (launch_valid),
        .launch_target(launch_target),
        .launch_addr  (launch_addr),
        .launch_data  (launch_row),
        .sleep        (pwr.bank_sleep[b]),
        .ready        (bank_ready[b]),
        .half_access  (half_access[b]),
        .half_awake   (half_awake[b]),
        .read_data    (bank_read_data[b])
    );

    assign pwr.bank_awake[b] = &half_awake[b];
  end

  // Return path: track each launched read to its read-data register
  logic [ReadPorts-1:0][ReturnStages-1:0]                   track_valid;
  logic [ReadPorts-1:0][ReturnStages-1:0][1:0][TargetW-1:0] track_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid <= '0;
      rsp_valid   <= '0;
    end else begin
      for (int p = 0; p < ReadPorts; p++) begin
        track_valid[p] <= {track_valid[p][ReturnStages-2:0], launch_valid[p]};
        rsp_valid[p]   <= track_valid[p][ReturnStages-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < ReadPorts; p++) begin
      track_target[p] <= {track_target[p][ReturnStages-2:0], launch_target[p]};
      if (track_valid[p][ReturnStages-1]) begin
        for (int s = 0; s < 2; s++) begin
          rsp_data[p][s*HalfW+:HalfW] <= bank_read_data
              [track_target[p][ReturnStages-1][s][TargetW-1:1]]
              [track_target[p][ReturnStages-1][s][0]];
        end
      end
    end
  end

endmodule
