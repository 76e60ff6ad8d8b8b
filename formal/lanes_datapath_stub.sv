// Stand-in for the lanes' datapath that keeps its 11-cycle latency (three
// operand stages and the 8-stage multiplier) and its side band, without the
// multipliers, which the prover cannot take at 8 lanes.
module snk_lanes_datapath
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned RowDataW = LANES * CoeffW
) (
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input lane_op_e                in_op,
    input logic     [  CoeffW-1:0] in_q,
    input logic     [     MuW-1:0] in_mu,
    input logic     [  CoeffW-1:0] in_k,
    input logic     [RowDataW-1:0] in_a,
    input logic     [RowDataW-1:0] in_b,
    input logic     [RowDataW-1:0] in_c,
    input logic     [  SIDE_W-1:0] in_side,

    output logic                out_valid,
    output logic [RowDataW-1:0] out_data,
    output logic [  SIDE_W-1:0] out_side
);

  localparam int unsigned Latency = 11;

  logic [Latency-1:0]             valid_pipe;
  logic [Latency-1:0][SIDE_W-1:0] side_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[Latency-2:0], in_valid};
    end
    side_pipe <= {side_pipe[Latency-2:0], in_side};
  end

  assign out_valid = valid_pipe[Latency-1];
  assign out_side  = side_pipe[Latency-1];
  assign out_data  = '0;

endmodule
