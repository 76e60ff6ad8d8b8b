// Stand-in for the command unit's descriptor check, with its two-stage timing.
// The code comes from the top two bits of the beat, so the prover may pick
// any of NONE, DESC and ALIGN for each descriptor.
module snk_cmd_check
  import snk_pkg::*;
#(
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned PAYLOAD_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 in_valid,
    input logic [    DescW-1:0] in_desc,
    input logic [PAYLOAD_W-1:0] in_payload,

    output logic                 out_valid,
    output err_e                 out_code,
    output logic [PAYLOAD_W-1:0] out_payload
);

  logic                 stage_valid;
  logic [PAYLOAD_W-1:0] stage_payload;
  err_e                 stage_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= in_valid;
      out_valid   <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_payload <= in_payload;
      stage_code    <= in_desc[DescW-1] ? ERR_DESC : in_desc[DescW-2] ? ERR_ALIGN : ERR_NONE;
    end
    if (stage_valid) begin
      out_payload <= stage_payload;
      out_code    <= stage_code;
    end
  end

endmodule
