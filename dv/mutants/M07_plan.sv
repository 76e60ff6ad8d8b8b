// Plan with log N held at 12 or above, the smallest ring degree the sequencer admits
module m07_plan
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows
) (
    input logic clk,
    input logic rst_n,

    input logic              start,
    input logic              stop,
    input logic [ LogNW-1:0] log_n,
    input logic [CountW-1:0] num_q,
    input logic [CountW-1:0] num_special,
    input logic [CountW-1:0] alpha,
    input logic [CountW-1:0] digits,
    input logic [CountW-1:0] outputs,
    input logic [CountW-1:0] inner_outputs,
    input logic              after,
    input logic              unit_weight,
    input logic [CountW-1:0] ring_set_slots,
    input logic              rescale,
    input logic              packed_tables,
    input logic              keyed,
    input logic              allow_spill,
    input logic              overlap_done,
    input logic              input_meets,
    input logic              input_meets_elsewhere,
    input logic              mul,

    output logic                done,
    output logic                fits,
    output logic                spill,
    output logic                spill_out,
    output logic                stream,
    output logic [  CountW-1:0] group_size,
    output logic [  CountW-1:0] groups,
    output logic [  CountW-1:0] down_targets,
    output logic                second_buffer,
    output logic                copy_input,
    output logic [ WsLimbW-1:0] stream_limbs,
    output logic [ WsLimbW-1:0] acc_offset,
    output logic [ WsLimbW-1:0] out_offset,
    output logic [ WsLimbW-1:0] digit_offset,
    output logic [ WsLimbW-1:0] copy_offset,
    output logic [SpadRowW-1:0] base_row     [NumPools]
);

  snk_seq_plan #(
      .LANES    (LANES),
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_plan (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .stop          (stop),
      .log_n         ((log_n < LogNW'(12)) ? LogNW'(12) : log_n),
      .num_q         (num_q),
      .num_special   (num_special),
      .alpha         (alpha),
      .digits        (digits),
      .outputs       (outputs),
      .inner_outputs (inner_outputs),
      .after         (after),
      .unit_weight   (unit_weight),
      .ring_set_slots(ring_set_slots),
      .rescale       (rescale),
      .packed_tables (packed_tables),
      .keyed         (keyed),
      .allow_spill   (allow_spill),
      .overlap_done  (overlap_done),
      .input_meets   (input_meets),
      .input_meets_elsewhere(input_meets_elsewhere),
      .mul           (mul),
      .done          (done),
      .fits          (fits),
      .spill         (spill),
      .spill_out     (spill_out),
      .stream        (stream),
      .group_size    (group_size),
      .groups        (groups),
      .down_targets  (down_targets),
      .second_buffer (second_buffer),
      .copy_input    (copy_input),
      .stream_limbs  (stream_limbs),
      .acc_offset    (acc_offset),
      .out_offset    (out_offset),
      .digit_offset  (digit_offset),
      .copy_offset   (copy_offset),
      .base_row      (base_row)
  );

endmodule
