// Kernel sequencer of the modular lanes. It reads the operand rows of every
// output row in order (a through the automorphism, then b and c), assembles
// them as the responses return and launches the row into the datapath. Reads
// are issued only while the output queue has room for every row in flight,
// because neither the responses nor the datapath can be stalled. A block
// operand b holds just the micro-op's rows, so it is read from its own row on.
// A tensor micro-op runs as two passes of multiplies over its rows, and
// retires once, after the second.
module snk_lanes_ctrl
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned OUT_DEPTH = 32,
    parameter int unsigned READ_DEPTH = 32,
    localparam int unsigned RowDataW = LANES * CoeffW,
    localparam int unsigned SideW = SpadRowW + 1 + TagW
) (
    input logic                    clk,
    input logic                    rst_n,
          snk_uop_if.unit          uop,
          snk_auto_rd_if.lanes     rd,
          snk_spad_wr_if.requester spad_wr,

    // Datapath launch
    output logic                    launch_valid,
    output lane_op_e                launch_op,
    output logic     [  CoeffW-1:0] launch_q,
    output logic     [     MuW-1:0] launch_mu,
    output logic     [  CoeffW-1:0] launch_k,
    output logic     [RowDataW-1:0] launch_a,
    output logic     [RowDataW-1:0] launch_b,
    output logic     [RowDataW-1:0] launch_c,
    output logic     [   SideW-1:0] launch_side,

    // Datapath result
    input logic                result_valid,
    input logic [RowDataW-1:0] result_data,
    input logic [   SideW-1:0] result_side
);

  localparam int unsigned OutCountW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ReadCountW = $clog2(READ_DEPTH + 1);

  typedef enum logic [1:0] {
    OPERAND_A = 2'd0,
    OPERAND_B = 2'd1,
    OPERAND_C = 2'd2
  } operand_e;

  // Micro-op context, two slots so that one fills while the other drains
  typedef struct packed {
    logic [TagW-1:0]     tag;
    lane_op_e            op;
    lane_op_e            second_op;
    logic [CoeffW-1:0]   q;
    logic [MuW-1:0]      mu;
    logic [CoeffW-1:0]   k;
    logic [SpadRowW-1:0] dst;
    logic [SpadRowW-1:0] second_dst;
  } context_t;

  // Operands of the second pass of a tensor micro-op
  typedef struct packed {
    logic [SpadRowW-1:0] base_a;
    logic [SpadRowW-1:0] base_b;
    logic                block_b;
    logic [SpadRowW-1:0] base_c;
    logic                has_c;
    logic                drain;
  } pass_t;

  typedef struct packed {
    logic                slot;
    logic                second;
    operand_e            operand;
    logic                row_done;
    logic                last_row;
    logic [LimbRowW-1:0] index;
  } read_t;

  typedef struct packed {
    logic [SpadRowW-1:0] row;
    logic                last;
    logic [TagW-1:0]     tag;
  } side_t;

  localparam int unsigned ReadW = $bits(read_t);
  localparam int unsigned OutW = RowDataW + SideW;

  function automatic logic needs_b(input lane_op_e op);
    return op inside {LOP_ADD, LOP_SUB, LOP_MUL, LOP_MAC, LOP_SUBMULC, LOP_TENSOR0, LOP_TENSOR1};
  endfunction

  function automatic logic needs_c(input lane_op_e op);
    return op inside {LOP_MAC, LOP_MACC};
  endfunction

  context_t                  slots             [2];
  logic                      slot_used         [2];
  logic                      fill_slot;

  // Reader state
  logic                      reader_active;
  logic     [  LimbRowW-1:0] row_index;
  logic     [  LimbRowW-1:0] block_index;
  logic                      block_b;
  logic     [    LimbRowW:0] rows_left;
  operand_e                  operand;
  logic                      has_b;
  logic                      has_c;
  logic     [  SpadRowW-1:0] base_a;
  logic     [  SpadRowW-1:0] base_b;
  logic     [  SpadRowW-1:0] base_c;
  logic     [   GaloisW-1:0] galois;
  logic     [     LogNW-1:0] log_n;
  logic                      read_slot;

  // Tensor passes
  logic                      second_pass;
  logic                      second_pending;
  logic                      drain_wait;
  pass_t                     second_operands;
  logic     [  LimbRowW-1:0] first_row;
  logic     [    LimbRowW:0] num_rows;
  logic                      pass_end_row;
  logic                      pass_end;
  logic                      accept_tensor;
  logic                      accept_tensor1;
  uop_t                      offered;

  // Flow control counts
  logic     [ OutCountW-1:0] rows_inflight;
  logic     [ReadCountW-1:0] reads_outstanding;
  logic                      accept;
  logic                      read_fire;
  logic                      row_start;
  logic                      row_done;
  logic                      write_fire;
  logic                      launch_fire;
  logic                      launch_frees;

  assign uop.ready = rst_n && !reader_active && !slot_used[fill_slot];
  assign accept = uop.valid && uop.ready;
  assign offered = uop.issue.uop;

  // Read requests
  assign row_start = (operand == OPERAND_A);
  assign row_done = (operand == OPERAND_C) || (operand == OPERAND_B && !has_c) ||
      (operand == OPERAND_A && !has_b && !has_c);

  assign rd.req_valid = reader_active && !drain_wait && (32'(reads_outstanding) < READ_DEPTH) &&
      (!row_start || 32'(rows_inflight) < OUT_DEPTH);
  assign rd.req_index = (operand == OPERAND_B && block_b) ? block_index : row_index;
  assign rd.req_log_n = log_n;
  assign read_fire = rd.req_valid && rd.req_ready;

  assign rd.req_base = (operand == OPERAND_B) ? base_b : (operand == OPERAND_C) ? base_c : base_a;
  assign rd.req_galois = (operand == OPERAND_A) ? galois : GaloisW'(1'b1);

  assign accept_tensor = (offered.op inside {LOP_TENSOR0, LOP_TENSOR1});
  assign accept_tensor1 = (offered.op == LOP_TENSOR1);
  assign pass_end_row = row_done && (rows_left == (LimbRowW + 1)'(1'b1));
  assign pass_end = read_fire && pass_end_row;

  // Reader sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_active  <= 1'b0;
      operand        <= OPERAND_A;
      rows_left      <= '0;
      fill_slot      <= 1'b0;
      read_slot      <= 1'b0;
      second_pass    <= 1'b0;
      second_pending <= 1'b0;
    end else if (accept) begin
      reader_active  <= 1'b1;
      operand        <= OPERAND_A;
      rows_left      <= uop.issue.uop.num_rows;
      read_slot      <= fill_slot;
      fill_slot      <= !fill_slot;
      second_pass    <= 1'b0;
      second_pending <= accept_tensor;
    end else if (read_fire) begin
      if (pass_end && second_pending) begin
        operand        <= OPERAND_A;
        rows_left      <= num_rows;
        second_pass    <= 1'b1;
        second_pending <= 1'b0;
      end else if (row_done) begin
        operand   <= OPERAND_A;
        rows_left <= rows_left - 1'b1;
        if (pass_end) begin
          reader_active <= 1'b0;
        end
      end else if (operand == OPERAND_A && has_b) begin
        operand <= OPERAND_B;
      end else begin
        operand <= OPERAND_C;
      end
    end
  end

  // The second pass of LOP_TENSOR1 accumulates onto the rows of the first, so
  // its reads wait until every row of the first has been written. The
  // scratchpad performs a write before any later request on another port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_wait <= 1'b0;
    end else if (pass_end && second_pending) begin
      drain_wait <= second_operands.drain;
    end else if (rows_inflight == '0) begin
      drain_wait <= 1'b0;
    end
  end

  // Operands of each pass. LOP_TENSOR0 multiplies src 0 by 1 into dst 0, then
  // src 2 by 3 into dst 1. LOP_TENSOR1 multiplies src 0 by 3 into dst 0, then
  // adds src 2 times src 1 to it.
  always_ff @(posedge clk) begin
    if (accept) begin
      row_index               <= offered.first_row;
      block_index             <= '0;
      block_b                 <= offered.src[1].block && !accept_tensor1;
      has_b                   <= needs_b(lane_op_e'(offered.op));
      has_c                   <= needs_c(lane_op_e'(offered.op));
      base_a                  <= offered.src[0].row;
      base_b                  <= accept_tensor1 ? offered.src[3].row : offered.src[1].row;
      base_c                  <= offered.src[2].row;
      galois                  <= accept_tensor ? GaloisW'(1'b1) : offered.galois;
      log_n                   <= offered.log_n;
      first_row               <= offered.first_row;
      num_rows                <= offered.num_rows;
      second_operands.base_a  <= offered.src[2].row;
      second_operands.base_b  <= accept_tensor1 ? offered.src[1].row : offered.src[3].row;
      second_operands.block_b <= offered.src[1].block && accept_tensor1;
      second_operands.base_c  <= offered.dst[0].row;
      second_operands.has_c   <= accept_tensor1;
      second_operands.drain   <= accept_tensor1;
    end else if (pass_end && second_pending) begin
      row_index   <= first_row;
      block_index <= '0;
      block_b     <= second_operands.block_b;
      has_c       <= second_operands.has_c;
      base_a      <= second_operands.base_a;
      base_b      <= second_operands.base_b;
      base_c      <= second_operands.base_c;
    end else if (read_fire && row_done) begin
      row_index   <= row_index + 1'b1;
      block_index <= block_index + 1'b1;
    end
  end

  // Context slots
  always_ff @(posedge clk) begin
    if (accept) begin
      slots[fill_slot].tag        <= uop.issue.tag;
      slots[fill_slot].op         <= accept_tensor ? LOP_MUL : lane_op_e'(offered.op);
      slots[fill_slot].second_op  <= accept_tensor1 ? LOP_MAC : LOP_MUL;
      slots[fill_slot].q          <= uop.issue.prime.q;
      slots[fill_slot].mu         <= uop.issue.prime.mu;
      slots[fill_slot].k          <= offered.imm;
      slots[fill_slot].dst        <= offered.dst[0].row;
      slots[fill_slot].second_dst <= accept_tensor1 ? offered.dst[0].row : offered.dst[1].row;
    end
  end

  // A slot is free again once its last row has been launched
  read_t read_head;

  assign launch_frees = launch_fire && read_head.last_row;

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_used
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_used[slot] <= 1'b0;
      end else if (accept && fill_slot == slot[0]) begin
        slot_used[slot] <= 1'b1;
      end else if (launch_frees && read_head.slot == slot[0]) begin
        slot_used[slot] <= 1'b0;
      end
    end
  end

  // Reads in flight, in request order
  read_t read_entry;
  logic  read_empty;
  logic  read_full;

  assign read_entry.slot = read_slot;
  assign read_entry.second = second_pass;
  assign read_entry.operand = operand;
  assign read_entry.row_done = row_done;
  assign read_entry.last_row = pass_end_row && !second_pending;
  assign read_entry.index = row_index;

  snk_lanes_queue #(
      .WIDTH(ReadW),
      .DEPTH(READ_DEPTH)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_fire),
      .push_data(read_entry),
      .pop      (rd.rsp_valid),
      .head     (read_head),
      .empty    (read_empty),
      .full     (read_full),
      .count    (reads_outstanding)
  );

  // Operand assembly
  logic     [RowDataW-1:0] hold_a;
  logic     [RowDataW-1:0] hold_b;
  context_t                head_context;

  assign launch_fire  = rd.rsp_valid && read_head.row_done;
  assign head_context = slots[read_head.slot];

  always_ff @(posedge clk) begin
    if (rd.rsp_valid && read_head.operand == OPERAND_A) begin
      hold_a <= rd.rsp_data;
    end
    if (rd.rsp_valid && read_head.operand == OPERAND_B) begin
      hold_b <= rd.rsp_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
    end else begin
      launch_valid <= launch_fire;
    end
  end

  side_t                launch_fields;
  logic  [SpadRowW-1:0] launch_dst;

  assign launch_dst = read_head.second ? head_context.second_dst : head_context.dst;
  assign launch_fields.row = launch_dst + SpadRowW'(read_head.index);
  assign launch_fields.last = read_head.last_row;
  assign launch_fields.tag = head_context.tag;

  always_ff @(posedge clk) begin
    if (launch_fire) begin
      launch_op   <= read_head.second ? head_context.second_op : head_context.op;
      launch_q    <= head_context.q;
      launch_mu   <= head_context.mu;
      launch_k    <= head_context.k;
      launch_a    <= (read_head.operand == OPERAND_A) ? rd.rsp_data : hold_a;
      launch_b    <= (read_head.operand == OPERAND_B) ? rd.rsp_data : hold_b;
      launch_c    <= rd.rsp_data;
      launch_side <= launch_fields;
    end
  end

  // Output queue and writes
  logic  [                 OutW-1:0] out_head;
  side_t                             out_side;
  logic                              out_empty;
  logic                              out_full;
  logic  [$clog2(OUT_DEPTH + 6)-1:0] out_count;

  snk_lanes_row_queue #(
      .WIDTH(OutW),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (result_valid),
      .push_data({result_side, result_data}),
      .pop      (write_fire),
      .head     (out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign out_side = out_head[OutW-1-:SideW];
  assign spad_wr.req_valid = !out_empty;
  assign spad_wr.req_row = out_side.row;
  assign spad_wr.req_pair = 1'b0;
  assign spad_wr.req_row_b = '0;
  assign spad_wr.req_half = 1'b0;
  assign spad_wr.req_data = out_head[RowDataW-1:0];
  assign write_fire = spad_wr.req_valid && spad_wr.req_ready;

  // Rows from their first read to their write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_inflight <= '0;
    end else begin
      rows_inflight <= rows_inflight + OutCountW'(read_fire && row_start) - OutCountW'(write_fire);
    end
  end

  // Retire after the last write of a micro-op
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uop.retire_valid <= 1'b0;
      uop.retire_tag   <= '0;
    end else begin
      uop.retire_valid <= write_fire && out_side.last;
      if (write_fire && out_side.last) begin
        uop.retire_tag <= out_side.tag;
      end
    end
  end

  assign uop.retire_err = ERR_NONE;
  assign uop.busy = reader_active || (rows_inflight != '0) || uop.retire_valid;

  // The job flush needs nothing here: a micro-op always runs to its end. Of
  // the offered micro-op only the fields above are read.
  logic unused_ok;
  assign unused_ok = ^{uop.flush, read_empty, read_full, out_full, out_count, offered};

endmodule
