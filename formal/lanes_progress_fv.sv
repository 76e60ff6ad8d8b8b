// Proof harness for the lanes' progress at 8 lanes, a read queue of 2 and an
// output queue of 4. The read port answers every request two cycles later and
// the scratchpad write port is always ready, so nothing stalls the unit. Each
// micro-op covers 1 or 2 rows. With TENSOR set every micro-op is a tensor
// micro-op, otherwise none is.
module lanes_progress_fv
  import snk_pkg::*;
#(
    parameter bit TENSOR = 1'b0
) (
    input logic            clk,
    input logic            rst_n,
    input logic            uop_valid,
    input logic [TagW-1:0] uop_tag,
    input logic [     3:0] uop_op,
    input logic [     1:0] uop_rows
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned MaxRows = 2;
  localparam int unsigned Bound = TENSOR ? 44 : 23;
  localparam int unsigned WaitW = 6;
  localparam int unsigned Held = 8;

  snk_uop_if uop ();
  snk_auto_rd_if #(.LANES(Lanes)) rd ();
  snk_spad_wr_if #(.LANES(Lanes)) spad_wr ();

  // Only the fields that steer the unit's control are free
  always_comb begin
    uop.issue = '0;
    uop.issue.tag = uop_tag;
    uop.issue.uop.op = uop_op;
    uop.issue.uop.num_rows = (LimbRowW + 1)'(uop_rows);
  end

  assign uop.valid = uop_valid;
  assign uop.flush = 1'b0;

  snk_lanes #(
      .LANES     (Lanes),
      .OUT_DEPTH (4),
      .READ_DEPTH(2)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .uop    (uop),
      .rd     (rd),
      .spad_wr(spad_wr)
  );

  // Read port with a fixed latency, write port always ready
  logic [ReadLatency-1:0] read_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[ReadLatency-2:0], rd.req_valid && rd.req_ready};
    end
  end

  assign rd.req_ready = 1'b1;
  assign rd.rsp_valid = read_pipe[ReadLatency-1];
  assign rd.rsp_data = '0;
  assign spad_wr.req_ready = 1'b1;

  // Start in reset; an offered micro-op stays until taken
  logic started = 1'b0;
  logic offer_wait_q;
  logic [TagW+5:0] offer_q;

  always_ff @(posedge clk) begin
    started      <= 1'b1;
    offer_wait_q <= rst_n && uop.valid && !uop.ready;
    offer_q      <= {uop_tag, uop_op, uop_rows};
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (offer_wait_q) begin
      assume (uop.valid && {uop_tag, uop_op, uop_rows} == offer_q);
    end
    assume (uop_rows != '0);
    assume (TENSOR == (uop_op inside {LOP_TENSOR0, LOP_TENSOR1}));
    assume (32'(uop_rows) <= MaxRows);
  end

  // Micro-ops taken and not yet retired, oldest first, and the cycles since
  // the oldest was taken or the one before it retired
  logic [Held-1:0][TagW-1:0] held_tag;
  logic [$clog2(Held):0]      held_count;
  logic [WaitW-1:0]     waited;
  logic                 take;

  assign take = uop.valid && uop.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
      waited     <= '0;
    end else begin
      logic [$clog2(Held):0] count;
      count = held_count;
      if (uop.retire_valid) begin
        for (int i = 0; i < Held - 1; i++) begin
          held_tag[i] <= held_tag[i+1];
        end
        count = count - 1'b1;
      end
      if (take) begin
        held_tag[count] <= uop.issue.tag;
        count = count + 1'b1;
      end
      held_count <= count;
      if (uop.retire_valid || held_count == '0) begin
        waited <= '0;
      end else if (waited != '1) begin
        waited <= waited + 1'b1;
      end
    end
  end

  // Retire in order, never unasked, and within the bound
  always_comb begin
    if (started && rst_n) begin
      assert (32'(held_count) < Held);
      if (uop.retire_valid) begin
        assert (held_count != '0);
        assert (uop.retire_tag == held_tag[0]);
      end
      assert (32'(waited) <= Bound);
      assert (uop.busy || held_count == '0);
    end
  end

endmodule
