// Assertions on the NTT unit, bound into every instance
module snk_ntt_chk
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned OUT_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic             uop_valid,
    input logic             uop_ready,
    input logic [LogNW-1:0] uop_log_n,
    input logic             retire_valid,
    input logic             busy,

    input logic                    rd_valid,
    input logic                    rd_ready,
    input logic [    SpadRowW-1:0] rd_row,
    input logic                    rd_pair,
    input logic [    SpadRowW-1:0] rd_row_b,
    input logic                    rd_half,
    input logic                    rsp_valid,
    input logic                    wr_valid,
    input logic                    wr_ready,
    input logic [    SpadRowW-1:0] wr_row,
    input logic                    wr_pair,
    input logic [    SpadRowW-1:0] wr_row_b,
    input logic                    wr_half,
    input logic [LANES*CoeffW-1:0] wr_data,
    input logic [      CoeffW-1:0] q,

    input logic base_pop,
    input logic base_valid,
    input logic buffer_push,
    input logic buffer_full,
    input logic twiddle_idle,

    // Pipeline ends
    input logic chain_in_valid,
    input logic chain_out_valid,
    input logic table_in_valid,
    input logic table_out_valid,
    input logic butterfly_in_valid
);

  // Micro-op handshake: one retire for every accepted micro-op
  logic pending;
  int   outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      outstanding <= 0;
    end else begin
      if (uop_valid && uop_ready) pending <= 1'b1;
      if (retire_valid) pending <= 1'b0;
      outstanding <= outstanding + int'(rd_valid && rd_ready) - int'(rsp_valid);
    end
  end

  a_size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    uop_valid && uop_ready |-> uop_log_n >= 12 && uop_log_n <= LogNW'(MAX_LOG_N));

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> pending);

  a_accept_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) uop_valid && uop_ready |-> !pending);

  a_busy_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending || retire_valid |-> busy);

  a_requests_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid || wr_valid |-> busy);

  a_twiddle_done_at_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> twiddle_idle);

  // Values inside each pipeline, counted at its ends. A unit that is not busy
  // may have its clock stopped, and anything still inside would surface in
  // the next micro-op.
  int chain_inside;
  int table_inside;
  int butterfly_inside;
  int writes_inside;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_inside     <= 0;
      table_inside     <= 0;
      butterfly_inside <= 0;
      writes_inside    <= 0;
    end else begin
      chain_inside     <= chain_inside + int'(chain_in_valid) - int'(chain_out_valid);
      table_inside     <= table_inside + int'(table_in_valid) - int'(table_out_valid);
      butterfly_inside <= butterfly_inside + int'(butterfly_in_valid) - int'(buffer_push);
      writes_inside    <= writes_inside + int'(buffer_push) - int'(wr_valid && wr_ready);
    end
  end

  a_chain_empty_at_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> chain_inside == 0);

  a_table_empty_at_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> table_inside == 0);

  a_pipelines_empty_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy |-> chain_inside == 0 && table_inside == 0 && butterfly_inside == 0
      && writes_inside == 0 && outstanding == 0);

  // A multiplier input in the cycle after an accept belongs to the micro-op
  // before, because the twiddle counters restart only at the end of that cycle
  logic accepted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 1'b0;
    end else begin
      accepted <= uop_valid && uop_ready;
    end
  end

  a_chain_input_in_uop :
  assert property (@(posedge clk) disable iff (!rst_n) chain_in_valid |-> pending && !accepted);

  a_table_input_in_uop :
  assert property (@(posedge clk) disable iff (!rst_n) table_in_valid |-> pending && !accepted);

  // Requests hold until accepted
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_row
  ) && $stable(
      rd_pair
  ) && $stable(
      rd_row_b
  ) && $stable(
      rd_half
  ));

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_row
  ) && $stable(
      wr_pair
  ) && $stable(
      wr_row_b
  ) && $stable(
      wr_half
  ) && $stable(
      wr_data
  ));

  // Responses cannot be stalled, so the buffer must always have room
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding > 0);

  a_reads_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUT_DEPTH);

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_push |-> !buffer_full);

  a_base_present :
  assert property (@(posedge clk) disable iff (!rst_n) base_pop |-> base_valid);

  // Every stored word is canonical
  logic all_below;

  always_comb begin
    all_below = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      if (wr_data[k*CoeffW+:CoeffW] >= q) all_below = 1'b0;
    end
  end

  a_words_below_q :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> all_below);

  // Cover points of the test plan
  c_dr09_inverse_2p16 :
  cover property (@(posedge clk) disable iff (!rst_n) uop_valid && uop_ready &&
      uop_log_n == LogNW'(16) && snk_ntt.new_inverse);

endmodule

bind snk_ntt snk_ntt_chk #(
    .LANES    (LANES),
    .MAX_LOG_N(MAX_LOG_N),
    .OUT_DEPTH(OUT_DEPTH)
) u_ntt_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .uop_valid         (uop.valid),
    .uop_ready         (uop.ready),
    .uop_log_n         (uop.issue.uop.log_n),
    .retire_valid      (uop.retire_valid),
    .busy              (uop.busy),
    .rd_valid          (spad_rd.req_valid),
    .rd_ready          (spad_rd.req_ready),
    .rd_row            (spad_rd.req_row),
    .rd_pair           (spad_rd.req_pair),
    .rd_row_b          (spad_rd.req_row_b),
    .rd_half           (spad_rd.req_half),
    .rsp_valid         (spad_rd.rsp_valid),
    .wr_valid          (spad_wr.req_valid),
    .wr_ready          (spad_wr.req_ready),
    .wr_row            (spad_wr.req_row),
    .wr_pair           (spad_wr.req_pair),
    .wr_row_b          (spad_wr.req_row_b),
    .wr_half           (spad_wr.req_half),
    .wr_data           (spad_wr.req_data),
    .q                 (op_q),
    .base_pop          (base_pop),
    .base_valid        (base_valid),
    .buffer_push       (out_valid[0]),
    .buffer_full       (wr_full),
    .twiddle_idle      (twiddle_idle),
    .chain_in_valid    (u_twiddle.u_chain_mul.in_valid),
    .chain_out_valid   (u_twiddle.u_chain_mul.out_valid),
    .table_in_valid    (u_twiddle.u_table_mul.in_valid),
    .table_out_valid   (u_twiddle.u_table_mul.out_valid),
    .butterfly_in_valid(in_valid)
);
