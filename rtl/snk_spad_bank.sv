// One scratchpad bank: two half-bank arrays with their access and read-data
// registers. The bank takes the slot that the arbiter granted to each half,
// and holds its arrays in retention sleep one cycle after bank_sleep rises.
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

    input logic [PORTS-1:0]                         grant,
    input logic [PORTS-1:0][      1:0][TargetW-1:0] port_target,
    input logic [PORTS-1:0][      1:0][RowBits-1:0] port_addr,
    input logic [      1:0][HalfW-1:0]              write_data,

    input  logic                  sleep,
    output logic                  ready,
    output logic [1:0]            half_access,
    output logic [1:0]            half_awake,
    output logic [1:0][HalfW-1:0] read_data
);

  // Sleep reaches the arrays a cycle late, so an access granted in the cycle
  // before bank_sleep rose still finds them awake.
  logic sleep_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sleep_q <= 1'b0;
    end else begin
      sleep_q <= sleep;
    end
  end

  assign ready = &half_awake && !sleep;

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
          if (grant[i] && port_target[i][s] == Self) begin
            hit       = 1'b1;
            hit_write = PORT_WRITE[i];
            hit_addr  = hit_addr | port_addr[i][s];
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
        .sleep(sleep_q),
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
