// Scratchpad with flat ports, so that the proof can take it as its top
module m92_spad
  import snk_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned BANKS = 2,
    parameter int unsigned BANK_ROWS = 16,
    localparam int unsigned RowW = LANES * CoeffW
) (
    input logic clk,
    input logic rst_n,

    input  logic [3:0]               rd_valid,
    output logic [3:0]               rd_ready,
    input  logic [3:0][SpadRowW-1:0] rd_row,
    input  logic [3:0]               rd_pair,
    input  logic [3:0][SpadRowW-1:0] rd_row_b,
    input  logic [3:0]               rd_half,
    output logic [3:0]               rsp_valid,
    output logic [3:0][    RowW-1:0] rsp_data,

    input  logic [3:0]               wr_valid,
    output logic [3:0]               wr_ready,
    input  logic [3:0][SpadRowW-1:0] wr_row,
    input  logic [3:0]               wr_pair,
    input  logic [3:0][SpadRowW-1:0] wr_row_b,
    input  logic [3:0]               wr_half,
    input  logic [3:0][    RowW-1:0] wr_data,

    input  logic [BANKS-1:0] bank_sleep,
    output logic [BANKS-1:0] bank_awake,
    output logic [BANKS-1:0] bank_queued
);

  snk_spad_rd_if #(.LANES(LANES)) rd[4] ();
  snk_spad_wr_if #(.LANES(LANES)) wr[4] ();
  snk_pwr_if #(.BANKS(BANKS)) pwr ();

  for (genvar p = 0; p < 4; p++) begin : g_port
    assign rd[p].req_valid = rd_valid[p];
    assign rd[p].req_row   = rd_row[p];
    assign rd[p].req_pair  = rd_pair[p];
    assign rd[p].req_row_b = rd_row_b[p];
    assign rd[p].req_half  = rd_half[p];
    assign rd_ready[p]     = rd[p].req_ready;
    assign rsp_valid[p]    = rd[p].rsp_valid;
    assign rsp_data[p]     = rd[p].rsp_data;

    assign wr[p].req_valid = wr_valid[p];
    assign wr[p].req_row   = wr_row[p];
    assign wr[p].req_pair  = wr_pair[p];
    assign wr[p].req_row_b = wr_row_b[p];
    assign wr[p].req_half  = wr_half[p];
    assign wr[p].req_data  = wr_data[p];
    assign wr_ready[p]     = wr[p].req_ready;
  end

  assign pwr.bank_sleep = bank_sleep;
  assign bank_awake     = pwr.bank_awake;
  assign bank_queued    = pwr.bank_queued;

  snk_spad #(
      .LANES    (LANES),
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_spad (
      .clk     (clk),
      .rst_n   (rst_n),
      .dma_rd  (rd[0]),
      .ntt_rd  (rd[1]),
      .lanes_rd(rd[2]),
      .bconv_rd(rd[3]),
      .dma_wr  (wr[0]),
      .ntt_wr  (wr[1]),
      .lanes_wr(wr[2]),
      .bconv_wr(wr[3]),
      .pwr     (pwr)
  );

endmodule
