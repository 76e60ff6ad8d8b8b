// Convolution sequencer: the expander writes the in-order micro-op stream and
// the dispatcher queues, orders and issues it to the execution units.
module snk_seq
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned MAX_LIMBS = DefaultMaxLimbs
) (
    input logic clk,
    input logic rst_n,

    snk_job_if.seq       job,
    snk_mem_rd_if.client ctx_rd,

    snk_uop_if.seq load_uop,
    snk_uop_if.seq store_uop,
    snk_uop_if.seq ntt_uop,
    snk_uop_if.seq lanes_uop,
    snk_uop_if.seq bconv_uop,

    input logic [1:0] transfer_error,

    snk_pwr_if.seq pwr
);

  snk_seq_if seq_if ();

  snk_seq_expand #(
      .LANES    (LANES),
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS),
      .MAX_LOG_N(MAX_LOG_N),
      .MAX_LIMBS(MAX_LIMBS)
  ) u_expand (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .rd   (ctx_rd),
      .seq  (seq_if)
  );

  snk_seq_dispatch #(
      .LANES    (LANES),
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq           (seq_if),
      .load_uop      (load_uop),
      .store_uop     (store_uop),
      .ntt_uop       (ntt_uop),
      .lanes_uop     (lanes_uop),
      .bconv_uop     (bconv_uop),
      .transfer_error(transfer_error),
      .pwr           (pwr)
  );

endmodule
