// Write engine of the mover. Store bursts and one-beat completion records share
// AW and W; a burst starts only once all of its beats are buffered, and the
// next burst starts only after the last W beat of the one before, so at most
// one burst is ever part-way through the write channels. Every AXI output
// leaves from a register, and the W beat is loaded into its output register
// as the one before is taken, so a burst still moves a beat a cycle.
//
// An engine-only reset can cut that burst after its AW or some of its W beats
// were accepted, and the interconnect then still waits for the rest. We keep the
// burst record (AW pending, beats left, address and length) in registers that
// rst_n does not clear, and after reset finish the burst with WSTRB zero and
// the correct WLAST before anything else. Those registers are cleared only by a
// cold reset, which is rst_n held low for COLD_RESET_CYCLES cycles or more; an
// engine-only reset must be shorter than that.
module snk_dma_wr
  import snk_pkg::*;
#(
    parameter int unsigned COLD_RESET_CYCLES = ColdResetCycles,
    parameter int unsigned MAX_WRITES = MaxWriteBursts,
    localparam int unsigned LenW = $clog2(MaxBurstBeats),
    localparam int unsigned CountW = $clog2(MAX_WRITES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic drain,

    // Completion records
    input  logic                rec_valid,
    output logic                rec_ready,
    input  logic [AxiAddrW-1:0] rec_addr,
    input  logic [AxiDataW-1:0] rec_data,
    input  logic [AxiStrbW-1:0] rec_strb,
    output logic                rec_rsp_valid,
    output logic                rec_rsp_error,

    // Store bursts, their packed beats and their responses
    input  logic                store_burst_valid,
    output logic                store_burst_ready,
    input  logic [AxiAddrW-1:0] store_burst_addr,
    input  logic [    LenW-1:0] store_burst_len,
    input  logic                store_burst_last,
    input  logic                beat_valid,
    output logic                beat_ready,
    input  logic [AxiDataW-1:0] beat_data,
    input  logic                beat_clear,
    output logic                store_rsp_valid,
    output logic                store_rsp_error,
    output logic                store_rsp_last,

    output logic [CountW-1:0] writes_out,
    output logic              burst_open,

    // AXI write channels
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    // Bit 0 only tells EXOKAY from OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] m_axi_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BufBeats = 2 * MaxBurstBeats;
  localparam int unsigned BufPtrW = $clog2(BufBeats);
  localparam int unsigned RspPtrW = $clog2(MAX_WRITES);

  // The response table's pointers wrap, so its depth must be a power of two
  if (MAX_WRITES != (1 << RspPtrW)) begin : g_writes_check
    $error("snk_dma_wr: MAX_WRITES %0d is not a power of two", MAX_WRITES);
  end

  // Cold reset: rst_n low now and for the whole history window before, whatever
  // the start state. The current cycle counts, so the burst record is cleared
  // at the last edge of the reset and no stale AWVALID follows it.
  logic [COLD_RESET_CYCLES-2:0] reset_history;
  logic                         cold;

  always_ff @(posedge clk) begin
    reset_history <= {reset_history[COLD_RESET_CYCLES-3:0], rst_n};
  end

  assign cold = !rst_n && reset_history == '0;

  // Record buffer
  logic                rec_full;
  logic [AxiAddrW-1:0] rec_addr_q;
  logic [AxiDataW-1:0] rec_data_q;
  logic [AxiStrbW-1:0] rec_strb_q;

  assign rec_ready = !rec_full && rst_n;

  // Beat buffer
  logic [BufBeats-1:0][AxiDataW-1:0] buf_mem;
  logic [   BufPtrW:0]               buf_wr_ptr;
  logic [   BufPtrW:0]               buf_rd_ptr;
  logic [   BufPtrW:0]               buf_count;

  assign buf_count  = buf_wr_ptr - buf_rd_ptr;
  assign beat_ready = rst_n && 32'(buf_count) < BufBeats;

  // Open burst, kept through an engine-only reset
  logic                burst_active;
  logic                burst_aw_pending;
  logic [AxiAddrW-1:0] burst_addr;
  logic [    LenW-1:0] burst_len;
  logic [      LenW:0] burst_left;
  logic                burst_store;
  logic                orphan;

  logic                aw_done;
  logic                w_done;
  logic                w_last;
  logic                closing;

  // W output register. burst_left counts the beats not yet taken on W, so a
  // beat that sits in the register when the engine is reset is sent again
  // as an empty one.
  logic                w_valid_q;
  logic [AxiDataW-1:0] w_data_q;
  logic [AxiStrbW-1:0] w_strb_q;
  logic                w_last_q;

  // The rst_n gate is the one piece of logic on a valid or ready output. It
  // keeps the first cycle of a reset quiet, which a synchronous clear of the
  // register cannot do.
  assign m_axi_awvalid = rst_n && burst_aw_pending;
  assign m_axi_awaddr = burst_addr;
  assign m_axi_awlen = 8'(burst_len);
  assign m_axi_wvalid = rst_n && w_valid_q;
  assign m_axi_wlast = w_last_q;
  assign m_axi_wdata = w_data_q;
  assign m_axi_wstrb = w_strb_q;

  assign aw_done = m_axi_awvalid && m_axi_awready;
  assign w_done = m_axi_wvalid && m_axi_wready;
  assign w_last = w_done && m_axi_wlast;
  assign closing = burst_active && (!burst_aw_pending || aw_done) && (burst_left == '0 || w_last);
  assign burst_open = burst_active;

  // Response FIFO: one entry a burst
  logic [MAX_WRITES-1:0] rsp_store_mem;
  logic [MAX_WRITES-1:0] rsp_last_mem;
  logic [     RspPtrW:0] rsp_push_ptr;
  logic [     RspPtrW:0] rsp_pop_ptr;
  logic                  rsp_empty;
  logic                  b_done;

  assign writes_out      = CountW'(rsp_push_ptr - rsp_pop_ptr);
  assign rsp_empty       = rsp_push_ptr == rsp_pop_ptr;
  assign m_axi_bready    = rst_n;
  assign b_done          = m_axi_bvalid && m_axi_bready && !rsp_empty;

  assign rec_rsp_valid   = b_done && !rsp_store_mem[rsp_pop_ptr[RspPtrW-1:0]];
  assign rec_rsp_error   = m_axi_bresp[1];
  assign store_rsp_valid = b_done && rsp_store_mem[rsp_pop_ptr[RspPtrW-1:0]];
  assign store_rsp_error = m_axi_bresp[1];
  assign store_rsp_last  = rsp_last_mem[rsp_pop_ptr[RspPtrW-1:0]];

  // Next burst: records and stores take turns. Every beat of the open burst
  // is in the W register by the time it closes, so the buffer holds exactly
  // the beats of later bursts.
  logic store_ok;
  logic store_pick;
  logic can_start;
  logic start_store;
  logic start_rec;
  logic prefer_store;

  assign store_ok = store_burst_valid && 32'(buf_count) >= 32'(store_burst_len) + 1;
  assign store_pick = store_ok && (prefer_store || !rec_full);
  assign can_start = rst_n && !drain && (!burst_active || closing) && 32'(writes_out) < MAX_WRITES;
  assign start_store = can_start && store_pick;
  assign start_rec = can_start && rec_full && !store_pick;
  assign store_burst_ready = start_store;

  // Next W beat: the open burst's own while it has beats left to load, else
  // the first beat of the burst that starts. The source is picked from
  // registers alone, and only the load enable waits for WREADY.
  logic [LenW:0] unloaded;
  logic          load_open;
  logic          load_zero;
  logic          load_store;
  logic          w_load;

  assign unloaded = burst_left - (LenW + 1)'(w_valid_q);
  assign load_open = burst_active && unloaded != '0 && (orphan || !burst_store || buf_count != '0);
  assign load_zero = load_open && orphan;
  assign load_store = load_open ? burst_store : store_pick;
  assign w_load = rst_n && !cold && (!w_valid_q || w_done) && (load_open || start_store || start_rec);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
    end else if (w_done) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q <= load_zero ? '0 : load_store ? buf_mem[buf_rd_ptr[BufPtrW-1:0]] : rec_data_q;
      w_strb_q <= load_zero ? '0 : load_store ? '1 : rec_strb_q;
      w_last_q <= load_open ? unloaded == (LenW + 1)'(1) : !store_pick || store_burst_len == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (cold) begin
      burst_active     <= 1'b0;
      burst_aw_pending <= 1'b0;
      burst_left       <= '0;
      burst_addr       <= '0;
      burst_len        <= '0;
      burst_store      <= 1'b0;
    end else if (rst_n) begin
      if (aw_done) begin
        burst_aw_pending <= 1'b0;
      end
      if (w_done) begin
        burst_left <= burst_left - 1'b1;
      end
      if (closing) begin
        burst_active <= 1'b0;
      end
      if (start_store || start_rec) begin
        burst_active     <= 1'b1;
        burst_aw_pending <= 1'b1;
        burst_addr       <= start_store ? store_burst_addr : rec_addr_q;
        burst_len        <= start_store ? store_burst_len : '0;
        burst_left       <= start_store ? (LenW + 1)'(store_burst_len) + 1'b1 : (LenW + 1)'(1);
        burst_store      <= start_store;
      end
    end
  end

  // A reset leaves the open burst without its data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphan <= 1'b1;
    end else if (start_store || start_rec) begin
      orphan <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_full     <= 1'b0;
      prefer_store <= 1'b0;
      buf_wr_ptr   <= '0;
      buf_rd_ptr   <= '0;
      rsp_push_ptr <= '0;
      rsp_pop_ptr  <= '0;
    end else begin
      if (rec_valid && rec_ready) begin
        rec_full <= 1'b1;
      end
      if (start_rec) begin
        rec_full <= 1'b0;
      end
      if (start_store) begin
        prefer_store <= 1'b0;
      end else if (start_rec) begin
        prefer_store <= 1'b1;
      end
      if (beat_clear) begin
        buf_wr_ptr <= '0;
        buf_rd_ptr <= '0;
      end else begin
        if (beat_valid && beat_ready) begin
          buf_wr_ptr <= buf_wr_ptr + 1'b1;
        end
        if (w_load && load_store && !load_zero) begin
          buf_rd_ptr <= buf_rd_ptr + 1'b1;
        end
      end
      if (start_store || start_rec) begin
        rsp_push_ptr <= rsp_push_ptr + 1'b1;
      end
      if (b_done) begin
        rsp_pop_ptr <= rsp_pop_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid && rec_ready) begin
      rec_addr_q <= rec_addr;
      rec_data_q <= rec_data;
      rec_strb_q <= rec_strb;
    end
    if (beat_valid && beat_ready) begin
      buf_mem[buf_wr_ptr[BufPtrW-1:0]] <= beat_data;
    end
    if (start_store || start_rec) begin
      rsp_store_mem[rsp_push_ptr[RspPtrW-1:0]] <= start_store;
      rsp_last_mem[rsp_push_ptr[RspPtrW-1:0]]  <= store_burst_last;
    end
  end

endmodule
