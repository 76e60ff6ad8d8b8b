// Base converter with flat ports, for the equivalence proof of M47
module m47_bconv
  import snk_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic            uop_valid,
    input  issue_t          uop_issue,
    input  logic            uop_flush,
    output logic            uop_ready,
    output logic            uop_retire_valid,
    output logic [TagW-1:0] uop_retire_tag,
    output err_e            uop_retire_err,
    output logic            uop_busy,

    output logic                    rd_req_valid,
    output logic [    SpadRowW-1:0] rd_req_row,
    output logic                    rd_req_pair,
    output logic [    SpadRowW-1:0] rd_req_row_b,
    output logic                    rd_req_half,
    input  logic                    rd_req_ready,
    input  logic                    rd_rsp_valid,
    input  logic [LANES*CoeffW-1:0] rd_rsp_data,

    output logic                    wr_req_valid,
    output logic [    SpadRowW-1:0] wr_req_row,
    output logic                    wr_req_pair,
    output logic [    SpadRowW-1:0] wr_req_row_b,
    output logic                    wr_req_half,
    output logic [LANES*CoeffW-1:0] wr_req_data,
    input  logic                    wr_req_ready
);

  snk_uop_if uop ();
  snk_spad_rd_if #(.LANES(LANES)) spad_rd ();
  snk_spad_wr_if #(.LANES(LANES)) spad_wr ();

  assign uop.valid = uop_valid;
  assign uop.issue = uop_issue;
  assign uop.flush = uop_flush;
  assign uop_ready = uop.ready;
  assign uop_retire_valid = uop.retire_valid;
  assign uop_retire_tag = uop.retire_tag;
  assign uop_retire_err = uop.retire_err;
  assign uop_busy = uop.busy;

  assign rd_req_valid = spad_rd.req_valid;
  assign rd_req_row = spad_rd.req_row;
  assign rd_req_pair = spad_rd.req_pair;
  assign rd_req_row_b = spad_rd.req_row_b;
  assign rd_req_half = spad_rd.req_half;
  assign spad_rd.req_ready = rd_req_ready;
  assign spad_rd.rsp_valid = rd_rsp_valid;
  assign spad_rd.rsp_data = rd_rsp_data;

  assign wr_req_valid = spad_wr.req_valid;
  assign wr_req_row = spad_wr.req_row;
  assign wr_req_pair = spad_wr.req_pair;
  assign wr_req_row_b = spad_wr.req_row_b;
  assign wr_req_half = spad_wr.req_half;
  assign wr_req_data = spad_wr.req_data;
  assign spad_wr.req_ready = wr_req_ready;

  snk_bconv #(
      .LANES(LANES)
  ) u_bconv (
      .clk    (clk),
      .rst_n  (rst_n),
      .uop    (uop),
      .spad_rd(spad_rd),
      .spad_wr(spad_wr)
  );

endmodule
