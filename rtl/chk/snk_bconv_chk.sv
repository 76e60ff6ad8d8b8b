// Assertions on the base converter, bound into every instance
module snk_bconv_chk
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned OUT_DEPTH = 32,
    parameter int unsigned READ_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic              uop_valid,
    input logic              uop_ready,
    input issue_t            uop_issue,
    input logic              retire_valid,
    input logic   [TagW-1:0] retire_tag,
    input logic              busy,

    input logic                rd_req_valid,
    input logic                rd_req_ready,
    input logic [SpadRowW-1:0] rd_req_row,
    input logic                rd_req_pair,
    input logic                rd_rsp_valid,

    input logic                    wr_req_valid,
    input logic                    wr_req_ready,
    input logic [    SpadRowW-1:0] wr_req_row,
    input logic                    wr_req_pair,
    input logic [LANES*CoeffW-1:0] wr_req_data,

    input logic                            out_push,
    input logic                            out_full,
    input logic                            read_push,
    input logic                            read_full,
    input logic [$clog2(READ_DEPTH+1)-1:0] reads_outstanding,
    input logic                            product_valid,
    input logic                            source_rsp,
    input logic                            sum_valid,
    input logic                            sum_first,
    input logic                            sum_last
);

  issue_t open_ops[$];

  // Supported micro-ops
  a_source_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    uop_valid |-> uop_issue.uop.count != '0 && 32'(uop_issue.uop.count) <= MaxBconvSources);

  a_group_after_moduli :
  assert property (@(posedge clk) disable iff (!rst_n)
    uop_valid |-> uop_issue.uop.imm[15:0] >= 16'(uop_issue.uop.count));

  a_known_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
    uop_valid |-> uop_issue.uop.op inside {BconvOpConvert, BconvOpAccumulate});

  a_source_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    uop_valid && uop_issue.uop.op == BconvOpAccumulate |->
        6'(uop_issue.uop.imm[20:16]) < uop_issue.uop.count);

  // Nothing is taken in while in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !uop_ready);

  // Handshakes
  a_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    uop_valid && !uop_ready |=> uop_valid && $stable(
      uop_issue
  ));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_row
  ));

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      {wr_req_row, wr_req_data}
  ));

  a_whole_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_req_valid |-> !rd_req_pair) and (wr_req_valid |-> !wr_req_pair));

  // Queues never overrun, and no response arrives unasked
  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !out_full);

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> !read_full);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> reads_outstanding != '0);

  // An idle unit holds still, so its clock may stop
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy |-> !rd_req_valid && !wr_req_valid && !rd_rsp_valid && !product_valid);

  a_idle_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy && !(uop_valid && uop_ready) |=> !busy);

  // Values inside the read path, the multiply pipeline, the accumulator and
  // the output queue, counted where they enter and leave. A row's partial sum is
  // held from its first source to its last. The clock may stop once busy
  // falls, so a value still inside then would come out in the next micro-op.
  int unsigned reads_open;
  int unsigned sources_open;
  int unsigned sums_open;
  int unsigned queued_rows;
  int unsigned open_count;
  logic        pipelines_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open   <= 0;
      sources_open <= 0;
      sums_open    <= 0;
      queued_rows  <= 0;
      open_count   <= 0;
    end else begin
      reads_open <= reads_open + 32'(rd_req_valid && rd_req_ready) - 32'(rd_rsp_valid);
      sources_open <= sources_open + 32'(source_rsp) - 32'(sum_valid);
      sums_open <= sums_open + 32'(sum_valid && sum_first) - 32'(sum_valid && sum_last);
      queued_rows <= queued_rows + 32'(out_push) - 32'(wr_req_valid && wr_req_ready);
      open_count <= open_count + 32'(uop_valid && uop_ready) - 32'(retire_valid && open_count != 0);
    end
  end

  assign pipelines_empty = (reads_open == 0) && (sources_open == 0) && (sums_open == 0) &&
      !out_push && (queued_rows == 0);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> pipelines_empty);

  a_retire_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid && open_count == 1 |-> pipelines_empty);

  // Retire once and in issue order. The retire pulse comes a cycle after the last
  // write, so it is taken first, and every write then belongs to the oldest open
  // micro-op, lands in its rows and is below its prime.
  always @(posedge clk) begin
    if (!rst_n) begin
      open_ops.delete();
    end else begin
      if (uop_valid && uop_ready) begin
        open_ops.push_back(uop_issue);
      end
      if (retire_valid) begin
        a_retire_expected :
        assert (open_ops.size() != 0)
        else $error("bconv: retire with no micro-op open");
        if (open_ops.size() != 0) begin
          a_retire_order :
          assert (retire_tag == open_ops[0].tag)
          else $error("bconv: retired tag %0d, expected %0d", retire_tag, open_ops[0].tag);
          void'(open_ops.pop_front());
        end
      end
      if (wr_req_valid && wr_req_ready) begin
        a_write_owned :
        assert (open_ops.size() != 0)
        else $error("bconv: write with no micro-op open");
        if (open_ops.size() != 0) begin
          automatic uop_t op = open_ops[0].uop;
          automatic int unsigned first = 32'(op.dst[0].row) + 32'(op.first_row);
          a_write_in_range :
          assert (32'(wr_req_row) >= first && 32'(wr_req_row) < first + 32'(op.num_rows))
          else $error("bconv: write to row %0d outside the micro-op", wr_req_row);
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            a_write_reduced :
            assert (wr_req_data[lane*CoeffW+:CoeffW] < open_ops[0].prime.q)
            else $error("bconv: lane %0d written with a word not below t", lane);
          end
        end
      end
    end
  end

endmodule

bind snk_bconv snk_bconv_chk #(
    .LANES     (LANES),
    .OUT_DEPTH (OUT_DEPTH),
    .READ_DEPTH(READ_DEPTH)
) u_bconv_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .uop_valid        (uop.valid),
    .uop_ready        (uop.ready),
    .uop_issue        (uop.issue),
    .retire_valid     (uop.retire_valid),
    .retire_tag       (uop.retire_tag),
    .busy             (uop.busy),
    .rd_req_valid     (spad_rd.req_valid),
    .rd_req_ready     (spad_rd.req_ready),
    .rd_req_row       (spad_rd.req_row),
    .rd_req_pair      (spad_rd.req_pair),
    .rd_rsp_valid     (spad_rd.rsp_valid),
    .wr_req_valid     (spad_wr.req_valid),
    .wr_req_ready     (spad_wr.req_ready),
    .wr_req_row       (spad_wr.req_row),
    .wr_req_pair      (spad_wr.req_pair),
    .wr_req_data      (spad_wr.req_data),
    .out_push         (u_out_queue.push),
    .out_full         (u_out_queue.full),
    .read_push        (u_read_queue.push),
    .read_full        (u_read_queue.full),
    .reads_outstanding(reads_outstanding),
    .product_valid    (product_valid),
    .source_rsp       (source_rsp),
    .sum_valid        (y1_valid),
    .sum_first        (y1_first),
    .sum_last         (y1_last)
);
