// Assertions on the modular lanes, bound into every instance
module snk_lanes_chk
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
    input logic [SpadRowW-1:0] rd_req_base,
    input logic [LimbRowW-1:0] rd_req_index,
    input logic [ GaloisW-1:0] rd_req_galois,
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
    input logic                            launch_valid,
    input logic                            result_valid
);

  // Micro-ops issued and not yet retired, oldest first
  issue_t open_ops[$];

  // Only src[1] can be a block operand
  a_block_b_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    uop_valid |-> !uop_issue.uop.src[0].block && !uop_issue.uop.src[2].block &&
        !uop_issue.uop.src[3].block && !uop_issue.uop.dst[0].block &&
        !uop_issue.uop.dst[1].block);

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
    rd_req_valid && !rd_req_ready |=> rd_req_valid &&
        $stable(
      {rd_req_base, rd_req_index, rd_req_galois}
  ));

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      {wr_req_row, wr_req_data}
  ));

  a_whole_row_writes :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> !wr_req_pair);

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
    !busy |-> !rd_req_valid && !wr_req_valid && !rd_rsp_valid && !launch_valid);

  a_idle_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy && !(uop_valid && uop_ready) |=> !busy);

  // Retire once and in issue order. The retire pulse comes a cycle after the last
  // write, so it is taken first, and every write then belongs to the oldest open
  // micro-op, lands in its rows and is below its prime. A tensor micro-op writes
  // its rows twice, the first pass into dst 0, the second into dst 1 for
  // LOP_TENSOR0 and dst 0 again for LOP_TENSOR1.
  int unsigned oldest_writes;
  issue_t      newest;
  int unsigned newest_reads;

  function automatic bit is_tensor(input uop_t op);
    return op.op inside {LOP_TENSOR0, LOP_TENSOR1};
  endfunction

  function automatic int unsigned write_base(input uop_t op, input bit second);
    return (second && op.op == LOP_TENSOR0) ? 32'(op.dst[1].row) : 32'(op.dst[0].row);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      open_ops.delete();
      oldest_writes = 0;
      newest_reads  = 0;
    end else begin
      if (retire_valid) begin
        a_retire_expected :
        assert (open_ops.size() != 0)
        else $error("lanes: retire with no micro-op open");
        if (open_ops.size() != 0) begin
          automatic uop_t op = open_ops[0].uop;
          a_retire_order :
          assert (retire_tag == open_ops[0].tag)
          else $error("lanes: retired tag %0d, expected %0d", retire_tag, open_ops[0].tag);
          a_retire_all_written :
          assert (oldest_writes == (is_tensor(op) ? 2 : 1) * 32'(op.num_rows))
          else $error("lanes: retire after %0d writes of %0d rows", oldest_writes, op.num_rows);
          void'(open_ops.pop_front());
        end
        oldest_writes = 0;
      end

      // The second pass of LOP_TENSOR1 reads what the first wrote, so none of
      // its reads, from read 2 * num_rows on, may come before the first pass's
      // last write has been accepted
      if (rd_req_valid && rd_req_ready) begin
        a_read_owned :
        assert (open_ops.size() != 0)
        else $error("lanes: read with no micro-op open");
        if (newest.uop.op == LOP_TENSOR1 && newest_reads >= 2 * 32'(newest.uop.num_rows)) begin
          a_tensor_drained :
          assert (open_ops.size() == 1 && oldest_writes >= 32'(newest.uop.num_rows))
          else $error("lanes: second pass read before the first pass was written");
        end
        newest_reads++;
      end

      if (wr_req_valid && wr_req_ready) begin
        a_write_owned :
        assert (open_ops.size() != 0)
        else $error("lanes: write with no micro-op open");
        if (open_ops.size() != 0) begin
          automatic uop_t op = open_ops[0].uop;
          automatic int unsigned base = write_base(op, oldest_writes >= 32'(op.num_rows));
          automatic int unsigned first = base + 32'(op.first_row);
          a_write_in_range :
          assert (32'(wr_req_row) >= first && 32'(wr_req_row) < first + 32'(op.num_rows))
          else $error("lanes: write to row %0d outside the micro-op", wr_req_row);
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            a_write_reduced :
            assert (wr_req_data[lane*CoeffW+:CoeffW] < open_ops[0].prime.q)
            else $error("lanes: lane %0d written with a word not below q", lane);
          end
        end
        oldest_writes++;
      end

      if (uop_valid && uop_ready) begin
        open_ops.push_back(uop_issue);
        newest = uop_issue;
        newest_reads = 0;
      end
    end
  end

  // Busy while any micro-op is open, so its clock is never stopped under it
  logic [$clog2(OUT_DEPTH + 3):0] open_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + ($bits(open_count))'(uop_valid && uop_ready) -
          ($bits(open_count))'(retire_valid && open_count != '0);
    end
  end

  a_busy_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_count != '0 |-> busy);

  // Values inside the read path, the datapath and the output queue, counted where
  // they enter and leave. The clock may stop once busy falls, so a value still
  // inside then would come out in the next micro-op or job.
  int unsigned reads_open;
  int unsigned datapath_rows;
  int unsigned queued_rows;
  logic        pipelines_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open    <= 0;
      datapath_rows <= 0;
      queued_rows   <= 0;
    end else begin
      reads_open <= reads_open + 32'(rd_req_valid && rd_req_ready) - 32'(rd_rsp_valid);
      datapath_rows <= datapath_rows + 32'(launch_valid) - 32'(result_valid);
      queued_rows <= queued_rows + 32'(result_valid) - 32'(wr_req_valid && wr_req_ready);
    end
  end

  assign pipelines_empty = (reads_open == 0) && !launch_valid && (datapath_rows == 0) &&
      (queued_rows == 0);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> pipelines_empty);

  a_retire_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid && open_count == 1 |-> pipelines_empty);

endmodule

bind snk_lanes snk_lanes_chk #(
    .LANES     (LANES),
    .OUT_DEPTH (OUT_DEPTH),
    .READ_DEPTH(READ_DEPTH)
) u_lanes_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .uop_valid        (uop.valid),
    .uop_ready        (uop.ready),
    .uop_issue        (uop.issue),
    .retire_valid     (uop.retire_valid),
    .retire_tag       (uop.retire_tag),
    .busy             (uop.busy),
    .rd_req_valid     (rd.req_valid),
    .rd_req_ready     (rd.req_ready),
    .rd_req_base      (rd.req_base),
    .rd_req_index     (rd.req_index),
    .rd_req_galois    (rd.req_galois),
    .rd_rsp_valid     (rd.rsp_valid),
    .wr_req_valid     (spad_wr.req_valid),
    .wr_req_ready     (spad_wr.req_ready),
    .wr_req_row       (spad_wr.req_row),
    .wr_req_pair      (spad_wr.req_pair),
    .wr_req_data      (spad_wr.req_data),
    .out_push         (u_ctrl.u_out_queue.push),
    .out_full         (u_ctrl.u_out_queue.full),
    .read_push        (u_ctrl.u_read_queue.push),
    .read_full        (u_ctrl.u_read_queue.full),
    .reads_outstanding(u_ctrl.reads_outstanding),
    .launch_valid     (launch_valid),
    .result_valid     (result_valid)
);
