// Scratchpad arbiter. Every cycle it grants a set of requesters whose
// half-bank targets are disjoint and whose banks are awake. Requesters are
// taken greedily in an order that rotates by one each cycle, so each one is
// first in line every PORTS cycles and none can starve. The rotation counts
// modulo PORTS, which need not be a power of two.
module snk_spad_arb
  import snk_pkg::*;
#(
    parameter int unsigned PORTS = 8,
    parameter int unsigned BANKS = DefaultBanks,
    localparam int unsigned BankBits = clog2_min1(BANKS),
    localparam int unsigned TargetW = BankBits + 1,
    localparam int unsigned PortBits = clog2_min1(PORTS),
    localparam int unsigned OffsetW = PortBits + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [PORTS-1:0]                   port_valid,
    input  logic [PORTS-1:0][1:0][TargetW-1:0] port_target,
    input  logic [BANKS-1:0]                   bank_ready,
    output logic [PORTS-1:0]                   grant
);

  // Pairwise half-bank conflicts
  logic [PORTS-1:0][PORTS-1:0] conflict;

  always_comb begin
    for (int i = 0; i < PORTS; i++) begin
      for (int j = 0; j < PORTS; j++) begin
        conflict[i][j] = 1'b0;
        for (int s = 0; s < 2; s++) begin
          for (int t = 0; t < 2; t++) begin
            if (i != j && port_target[i][s] == port_target[j][t]) begin
              conflict[i][j] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Eligible: both target banks awake
  logic [PORTS-1:0] eligible;

  always_comb begin
    for (int i = 0; i < PORTS; i++) begin
      eligible[i] = port_valid[i]
          && bank_ready[port_target[i][0][TargetW-1:1]]
          && bank_ready[port_target[i][1][TargetW-1:1]];
    end
  end

  // Greedy pick from the rotating first port
  logic [PortBits-1:0] first;

  always_comb begin
    grant = '0;
    for (int k = 0; k < PORTS; k++) begin
      logic [ OffsetW-1:0] offset;
      logic [PortBits-1:0] index;
      offset = OffsetW'(first) + OffsetW'(k);
      index = PortBits'((offset >= OffsetW'(PORTS)) ? offset - OffsetW'(PORTS) : offset);
      grant[index] = eligible[index] && !(|(conflict[index] & grant));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first <= '0;
    end else if (first == PortBits'(PORTS - 1)) begin
      first <= '0;
    end else begin
      first <= first + 1'b1;
    end
  end

endmodule
