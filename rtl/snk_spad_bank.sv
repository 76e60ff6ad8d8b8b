// One scratchpad bank: two half-bank arrays with their access and read-data
// registers. Each half takes the slot that the launch registers name for it.
// The bank tells the arbiter it is ready through a register, and its arrays
// enter retention sleep three cycles after bank_sleep rises.
module snk_spad_bank
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned PORTS = 8,
    parameter logic [PORTS-1:0] PORT_WRITE = '0,
    parameter int unsigned BANK_INDEX = 0,
    localparam int unsigned HalfW = LANES / 2 * CoeffW,
    localparam int unsigned RowBits = clog2_min1(BANK_ROWS),
    localparam int unsigned BankBits = clog2_min1(BANKS),
    localparam int unsigned TargetW = BankBits + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0]                         launch_valid,
    input logic [PORTS-1:0][      1:0][TargetW-1:0] launch_target,
    input logic [PORTS-1:0][      1:0][RowBits-1:0] launch_addr,
    input logic [      1:0][HalfW-1:0]              write_data,

    input  logic                  sleep,
    output logic                  ready,
    output logic [1:0]            half_access,
    output logic [1:0]            half_awake,
    output logic [1:0][HalfW-1:0] read_data
);

  // The arbiter sees ready a cycle late, and a grant reaches the arrays two
  // cycles after that, so the arrays sleep only once bank_sleep has been high
  // for three cycles. A grant taken on ready still finds them awake. Their
  // sleep also falls a cycle after bank_sleep, which keeps the wire from the
  // power controller off the awake outputs.
  localparam int unsigned SleepHold = 3;

  logic [SleepHold-1:0] sleep_history;
  logic                 array_sleep;
  logic                 ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sleep_history <= '0;
      ready_q       <= 1'b0;
    end else begin
      sleep_history <= {sleep_history[SleepHold-2:0], sleep};
      ready_q       <= &half_awake && !sleep;
    end
  end

  assign array_sleep = &sleep_history;
  assign ready       = ready_q;

  for (genvar hb = 0; hb < 2; hb++) begin : g_half
    localparam logic [TargetW-1:0] Self = {BankBits'(BANK_INDEX), 1'(hb)};

    // Slot select
    logic               hit;
    logic               hit_write;
    logic [RowBits-1:0] hit_addr;

    always_comb begin
      hit       = 1'b0;
      hit_write = 1'b0;
      hit_addr  = '0;
      for (int i = 0; i < PORTS; i++) begin
        for (int s = 0; s < 2; s++) begin
          if (launch_valid[i] && launch_target[i][s] == Self) begin
            hit       = 1'b1;
            hit_write = PORT_WRITE[i];
            hit_addr  = hit_addr | launch_addr[i][s];
          end
        end
      end
    end

    // Access register
    logic               access_q;
    logic               write_q;
    logic [RowBits-1:0] addr_q;
    logic [  HalfW-1:0] data_q;
    logic               read_done_q;
    logic [  HalfW-1:0] ram_rdata;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        access_q    <= 1'b0;
        write_q     <= 1'b0;
        read_done_q <= 1'b0;
      end else begin
        access_q    <= hit;
        write_q     <= hit_write;
        read_done_q <= access_q && !write_q;
      end
    end

    always_ff @(posedge clk) begin
      if (hit) begin
        addr_q <= hit_addr;
        data_q <= write_data[hb];
      end
    end

    snk_ram_1rw #(
        .WIDTH(HalfW),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .sleep(array_sleep),
        .awake(half_awake[hb]),
        .en   (access_q),
        .we   (write_q),
        .addr (addr_q),
        .wdata(data_q),
        .rdata(ram_rdata)
    );

    // Read-data register
    always_ff @(posedge clk) begin
      if (read_done_q) begin
        read_data[hb] <= ram_rdata;
      end
    end

    assign half_access[hb] = access_q;
  end

endmodule
