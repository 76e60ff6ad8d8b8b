// Call control and emit stage of the expander. Once the plan of a call is
// taken we start its sub-expanders in turn (the tensor pre-pass of a streamed
// MUL, the resident or streamed key switch, then the rescale), or the layer
// adder for an add call. Their micro-ops pass the constant lookup and a small
// FIFO on the way to the dispatcher, and a stop flushes both.
module snk_seq_expand_call
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job control
    input  ex_state_e  state,
    input  logic       stop_pending,
    input  logic       plan_taken,
    input  logic       mul_first,
    input  logic       plan_stream,
    input  call_kind_e call_kind,
    output logic       mul_done,
    output logic       ks_done,
    output logic       rs_done,
    output logic       add_done,
    output logic       emit_empty,

    // Call shape and placement
    input job_cfg_t                run_cfg,
    input logic     [SpadRowW-1:0] base_row[NumPools],
    input call_t                   call,

    // Key directory
    output logic                     dir_read,
    output logic       [DirIdxW-1:0] dir_index,
    input  dir_entry_t               dir_entry,

    // Level constants from the setup
    input logic                 const_we,
    input logic [PrimeIdxW-1:0] const_idx,
    input logic [   ConstW-1:0] const_wdata,

    // Micro-op stream
    output logic uop_valid,
    output uop_t uop,
    input  logic uop_ready
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = 2;

  // Sub-expanders
  logic                clear;
  logic                ks_start;
  logic                ks_valid;
  emit_t               ks_emit;
  logic                loop_start;
  logic                loop_done;
  logic                loop_valid;
  emit_t               loop_emit;
  logic                loop_dir_read;
  logic  [DirIdxW-1:0] loop_dir_idx;
  logic                stream_start;
  logic                stream_done;
  logic                stream_valid;
  emit_t               stream_emit;
  logic                stream_dir_read;
  logic  [DirIdxW-1:0] stream_dir_idx;
  logic                rs_start;
  logic                rs_valid;
  emit_t               rs_emit;
  logic                emit_ready;
  logic                add_start;
  logic                add_valid;
  emit_t               add_emit;
  logic                mul_start;
  logic                mul_valid;
  emit_t               mul_emit;

  assign clear = (state == ExStop);

  assign mul_start = plan_taken && mul_first;
  assign ks_start = (plan_taken && !mul_start) || ((state == ExMul) && mul_done && !stop_pending);
  assign loop_start = ks_start && !plan_stream;
  assign stream_start = ks_start && plan_stream;

  // The streamed placement has a limb loop of its own
  assign ks_done = run_cfg.stream ? stream_done : loop_done;
  assign ks_valid = run_cfg.stream ? stream_valid : loop_valid;
  assign ks_emit = run_cfg.stream ? stream_emit : loop_emit;
  assign dir_read = run_cfg.stream ? stream_dir_read : loop_dir_read;
  assign dir_index = run_cfg.stream ? stream_dir_idx : loop_dir_idx;
  assign rs_start = (state == ExKs) && ks_done && run_cfg.rescale && !stop_pending;
  assign add_start = (state == ExCall) && call_kind == CallAdd && !stop_pending;

  snk_ks u_ks (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .cfg       (run_cfg),
      .base_row  (base_row),
      .start     (loop_start),
      .done      (loop_done),
      .dir_read  (loop_dir_read),
      .dir_index (loop_dir_idx),
      .dir_entry (dir_entry),
      .emit_valid(loop_valid),
      .emit_ready(emit_ready && state == ExKs && !run_cfg.stream),
      .emit      (loop_emit)
  );

  snk_ks_stream u_ks_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .cfg       (run_cfg),
      .base_row  (base_row),
      .start     (stream_start),
      .done      (stream_done),
      .dir_read  (stream_dir_read),
      .dir_index (stream_dir_idx),
      .dir_entry (dir_entry),
      .emit_valid(stream_valid),
      .emit_ready(emit_ready && state == ExKs && run_cfg.stream),
      .emit      (stream_emit)
  );

  snk_rescale u_rescale (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .cfg     (run_cfg),
      .base_row(base_row),
      .start   (rs_start),
      .done    (rs_done),

      .emit_valid(rs_valid),
      .emit_ready(emit_ready && state == ExRescale),
      .emit      (rs_emit)
  );

  snk_seq_mul u_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .cfg       (run_cfg),
      .base_row  (base_row),
      .start     (mul_start),
      .done      (mul_done),
      .emit_valid(mul_valid),
      .emit_ready(emit_ready && state == ExMul),
      .emit      (mul_emit)
  );

  snk_seq_layer_add u_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .cfg       (run_cfg),
      .call      (call),
      .base_row  (base_row),
      .start     (add_start),
      .done      (add_done),
      .emit_valid(add_valid),
      .emit_ready(emit_ready && state == ExAdd),
      .emit      (add_emit)
  );

  // Emit pipeline with the constant lookup and a small FIFO
  logic                       in_valid;
  emit_t                      in_emit;
  logic                       in_fire;
  logic                       s1_valid;
  uop_t                       s1_emit_uop;
  logic       [ AxiAddrW-1:0] s1_mem_offset;
  const_sel_e                 s1_sel;
  logic       [   ConstW-1:0] const_rdata;
  logic       [PrimeIdxW-1:0] const_addr_mux;
  uop_t                       s1_uop;
  uop_t                       fifo_data      [FifoDepth];
  logic       [ FifoPtrW-1:0] fifo_rd_ptr;
  logic       [ FifoPtrW-1:0] fifo_wr_ptr;
  logic       [   FifoPtrW:0] fifo_count;
  logic                       fifo_push;
  logic                       fifo_pop;

  always_comb begin
    case (state)
      ExKs: begin
        in_valid = ks_valid;
        in_emit  = ks_emit;
      end
      ExMul: begin
        in_valid = mul_valid;
        in_emit  = mul_emit;
      end
      ExRescale: begin
        in_valid = rs_valid;
        in_emit  = rs_emit;
      end
      ExAdd: begin
        in_valid = add_valid;
        in_emit  = add_emit;
      end
      default: begin
        in_valid = 1'b0;
        in_emit  = ks_emit;
      end
    endcase
  end
  assign emit_ready = !stop_pending &&
      ((fifo_count + (FifoPtrW + 1)'(s1_valid)) < (FifoPtrW + 1)'(FifoDepth - 1));
  assign in_fire = in_valid && emit_ready;

  assign const_addr_mux = const_we ? const_idx : in_emit.idx;

  snk_ram_1rw #(
      .WIDTH(ConstW),
      .DEPTH(MaxPrimes)
  ) u_const (
      .clk  (clk),
      .rst_n(rst_n),
      .sleep(1'b0),
      // The constant table never sleeps
      /* verilator lint_off PINCONNECTEMPTY */
      .awake(),
      /* verilator lint_on PINCONNECTEMPTY */
      .en   (const_we || in_fire),
      .we   (const_we),
      .addr (const_addr_mux),
      .wdata(const_wdata),
      .rdata(const_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
      s1_emit_uop <= '0;
      s1_mem_offset <= '0;
      s1_sel <= ConstNone;
    end else begin
      s1_valid <= in_fire;
      if (in_fire) begin
        s1_emit_uop <= in_emit.uop;
        s1_mem_offset <= in_emit.mem_offset;
        s1_sel <= in_emit.sel;
      end
    end
  end

  always_comb begin
    s1_uop = s1_emit_uop;
    s1_uop.mem_addr = s1_emit_uop.mem_addr + s1_mem_offset;
    case (s1_sel)
      ConstHatInv: s1_uop.imm = const_rdata[0*CoeffW+:CoeffW];
      ConstPMod: s1_uop.imm = const_rdata[1*CoeffW+:CoeffW];
      ConstPInv: s1_uop.imm = const_rdata[2*CoeffW+:CoeffW];
      ConstQlInv: s1_uop.imm = const_rdata[3*CoeffW+:CoeffW];
      default: s1_uop.imm = s1_emit_uop.imm;
    endcase
  end

  assign fifo_push = s1_valid;
  assign fifo_pop = uop_valid && uop_ready;
  assign uop_valid = (fifo_count != '0) && !clear;
  assign uop = fifo_data[fifo_rd_ptr];
  assign emit_empty = (fifo_count == '0) && !s1_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fifo_rd_ptr <= '0;
      fifo_wr_ptr <= '0;
      fifo_count  <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      fifo_count <= fifo_count + (FifoPtrW + 1)'(fifo_push) - (FifoPtrW + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_data[fifo_wr_ptr] <= s1_uop;
    end
  end

endmodule
