// Proof harness for the mover's write engine at 2 writes outstanding and a
// cold reset of 4 cycles. The interconnect model below keeps its state through
// an engine reset and clears it only with a cold reset, as the SoC would.
module dma_wr_fv
  import snk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic drain,

    input logic       rec_valid,
    input logic [5:0] rec_line,

    input logic       store_burst_valid,
    input logic [5:0] store_burst_line,
    input logic [3:0] store_burst_len,
    input logic       store_burst_last,
    input logic       beat_valid,
    input logic       beat_clear,

    input logic       m_axi_awready,
    input logic       m_axi_wready,
    input logic       m_axi_bvalid,
    input logic [1:0] m_axi_bresp
);

  localparam int unsigned Writes = 2;
  localparam int unsigned ColdCycles = 4;
  localparam int unsigned CountW = $clog2(Writes + 1);
  localparam logic [1:0] KindRecord = 2'd1;
  localparam logic [1:0] KindStore = 2'd2;

  logic                rec_ready;
  logic                rec_rsp_valid;
  logic                rec_rsp_error;
  logic                store_burst_ready;
  logic                beat_ready;
  logic                store_rsp_valid;
  logic                store_rsp_error;
  logic                store_rsp_last;
  logic [CountW-1:0]   writes_out;
  logic                burst_open;
  logic                m_axi_awvalid;
  logic [AxiAddrW-1:0] m_axi_awaddr;
  logic [         7:0] m_axi_awlen;
  logic                m_axi_wvalid;
  logic [AxiDataW-1:0] m_axi_wdata;
  logic [AxiStrbW-1:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_bready;
  logic [AxiAddrW-1:0] rec_addr;
  logic [AxiAddrW-1:0] store_burst_addr;

  // The top address bits tell records from stores
  assign rec_addr = {KindRecord, (AxiAddrW - 14)'(0), rec_line, 6'b0};
  assign store_burst_addr = {KindStore, (AxiAddrW - 14)'(0), store_burst_line, 6'b0};

  snk_dma_wr #(
      .COLD_RESET_CYCLES(ColdCycles),
      .MAX_WRITES       (Writes)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .drain            (drain),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_addr         (rec_addr),
      .rec_data         ('0),
      .rec_strb         ('1),
      .rec_rsp_valid    (rec_rsp_valid),
      .rec_rsp_error    (rec_rsp_error),
      .store_burst_valid(store_burst_valid),
      .store_burst_ready(store_burst_ready),
      .store_burst_addr (store_burst_addr),
      .store_burst_len  (store_burst_len),
      .store_burst_last (store_burst_last),
      .beat_valid       (beat_valid),
      .beat_ready       (beat_ready),
      .beat_data        ('0),
      .beat_clear       (beat_clear),
      .store_rsp_valid  (store_rsp_valid),
      .store_rsp_error  (store_rsp_error),
      .store_rsp_last   (store_rsp_last),
      .writes_out       (writes_out),
      .burst_open       (burst_open),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bresp      (m_axi_bresp)
  );

  // Reset history: a cold reset resets the interconnect too
  logic [ColdCycles-2:0] low_history;
  logic                  cold;
  logic [ColdCycles:0]   start_count = '0;
  logic                  started;
  logic                  rst_n_q;

  assign cold = !rst_n && (low_history == '0);
  assign started = (32'(start_count) > ColdCycles);

  always_ff @(posedge clk) begin
    low_history <= {low_history[ColdCycles-3:0], rst_n};
    rst_n_q     <= rst_n;
    if (!started) begin
      start_count <= start_count + 1'b1;
    end
  end

  // Interconnect: the AW and W of the burst in progress, and the B responses
  // owed, oldest first. Those owed for bursts begun before the last engine
  // reset are stale and go to no client.
  logic                     aw_fire;
  logic                     w_fire;
  logic                     b_fire;
  logic                     aw_open;
  logic [3:0]               aw_len;
  logic                     w_early;
  logic [4:0]               w_early_beats;
  logic [4:0]               w_beats;
  logic                     orphan_burst;
  logic [2:0]               b_stale;
  logic [CountW-1:0]        b_live;
  logic [Writes-1:0][1:0]   b_kind;
  logic [1:0]               open_kind;
  logic                     bvalid_held;
  logic                     completes;
  logic [3:0]               cur_len;
  logic                     cur_len_known;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // Length of the W burst under way: from its AW if already seen or seen now
  assign cur_len_known = aw_open || aw_fire;
  assign cur_len = aw_open ? aw_len : m_axi_awlen[3:0];
  assign completes = (aw_fire && (w_early || (w_fire && m_axi_wlast))) ||
      (aw_open && w_fire && m_axi_wlast);

  always_ff @(posedge clk) begin
    if (cold) begin
      aw_open      <= 1'b0;
      w_early      <= 1'b0;
      w_beats      <= '0;
      orphan_burst <= 1'b0;
      b_stale      <= '0;
      b_live       <= '0;
    end else begin
      logic [CountW-1:0] live;
      logic [2:0] stale;
      live  = b_live;
      stale = b_stale;

      if (b_fire) begin
        if (stale != '0) begin
          stale = stale - 1'b1;
        end else begin
          live = live - 1'b1;
          for (int i = 0; i < Writes - 1; i++) begin
            b_kind[i] <= b_kind[i+1];
          end
        end
      end

      if (aw_fire) begin
        aw_open   <= 1'b1;
        aw_len    <= m_axi_awlen[3:0];
        open_kind <= m_axi_awaddr[AxiAddrW-1-:2];
      end
      if (w_fire) begin
        w_beats <= w_beats + 1'b1;
        if (m_axi_wlast) begin
          w_beats <= '0;
          if (!cur_len_known) begin
            w_early       <= 1'b1;
            w_early_beats <= w_beats + 1'b1;
          end
        end
      end
      if (completes) begin
        aw_open <= 1'b0;
        w_early <= 1'b0;
        if (orphan_burst) begin
          orphan_burst <= 1'b0;
          stale = stale + 1'b1;
        end else begin
          b_kind[live] <=
              aw_fire ? m_axi_awaddr[AxiAddrW-1-:2] : open_kind;
          live = live + 1'b1;
        end
      end

      // An engine reset makes every owed response and the open burst stale
      if (!rst_n) begin
        stale = stale + 3'(live);
        live  = '0;
        if (burst_open) begin
          orphan_burst <= 1'b1;
        end
      end
      b_live  <= live;
      b_stale <= stale;
    end
    bvalid_held <= m_axi_bvalid && !m_axi_bready && !cold;
  end

  // Environment
  logic store_wait_q;
  logic [5:0] store_line_q;
  logic [3:0] store_len_q;
  logic store_last_q;
  logic rec_wait_q;
  logic [5:0] rec_line_q;
  logic drain_q;

  always_ff @(posedge clk) begin
    store_wait_q <= rst_n && store_burst_valid && !store_burst_ready;
    store_line_q <= store_burst_line;
    store_len_q  <= store_burst_len;
    store_last_q <= store_burst_last;
    rec_wait_q   <= rst_n && rec_valid && !rec_ready;
    rec_line_q   <= rec_line;
    drain_q      <= drain;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (store_wait_q) begin
      assume (store_burst_valid && store_burst_line == store_line_q &&
              store_burst_len == store_len_q && store_burst_last == store_last_q);
    end
    assume (32'(store_burst_line) + 32'(store_burst_len) < 64);
    if (rec_wait_q) begin
      assume (rec_valid && rec_line == rec_line_q);
    end

    // B only when owed, held until taken
    assume (!m_axi_bvalid || (b_stale != '0) || (b_live != '0));
    assume (!bvalid_held || m_axi_bvalid);

    // The drain window starts with reset and outlasts the stale responses and
    // the orphan burst
    if (!rst_n || !rst_n_q || (b_stale != '0) || orphan_burst || (drain_q && burst_open)) begin
      assume (drain);
    end else if (!drain_q) begin
      assume (!drain);
    end
  end

  // W beats: WLAST exactly on the last beat of the burst's AW, one burst at a
  // time, and the beats owed after a reset carry no strobes
  always_comb begin
    if (started && rst_n) begin
      if (aw_fire) begin
        assert (!aw_open);
        assert (m_axi_awaddr[AxiAddrW-1-:2] == KindRecord ||
                m_axi_awaddr[AxiAddrW-1-:2] == KindStore);
        if (w_early) begin
          assert (w_early_beats == 5'(m_axi_awlen) + 5'd1);
        end else begin
          assert (w_beats <= 5'(m_axi_awlen));
        end
      end
      if (w_fire) begin
        assert (!w_early);
        if (cur_len_known) begin
          assert (w_beats <= 5'(cur_len));
          assert (m_axi_wlast == (w_beats == 5'(cur_len)));
        end
        if (orphan_burst) begin
          assert (m_axi_wstrb == '0);
        end
      end

      // Nothing owed once the mover calls the burst closed
      if (!burst_open) begin
        assert (!aw_open && !w_early && (w_beats == '0) && !orphan_burst);
      end

      // Each live response goes to its own client once, and stale ones to none
      if (b_fire && b_stale != '0) begin
        assert (!rec_rsp_valid && !store_rsp_valid);
      end
      if (b_fire && b_stale == '0) begin
        assert (rec_rsp_valid == (b_kind[0] == KindRecord));
        assert (store_rsp_valid == (b_kind[0] == KindStore));
      end
      if (!b_fire) begin
        assert (!rec_rsp_valid && !store_rsp_valid);
      end

      // Limit
      assert (32'(b_live) + 32'(burst_open && !orphan_burst) <= Writes);
      assert (writes_out == b_live + CountW'(burst_open && !orphan_burst));
    end
  end

  // Induction basis: the burst record, the orphan flag and the response FIFO
  // agree with the interconnect model
  logic [4:0] sent;

  assign sent = 5'(dut.burst_len) + 5'd1 - 5'(dut.burst_left);

  always_comb begin
    if (!started) begin
      for (int i = 0; i < ColdCycles - 1; i++) begin
        if (i < 32'(start_count)) begin
          assert (!low_history[i] && !dut.reset_history[i]);
        end
      end
    end else begin
      assert (dut.reset_history == low_history);
      assert (32'(dut.buf_count) <= 2 * MaxBurstBeats);
      assert (32'(b_live) <= Writes);
      assert (32'(b_stale) + 32'(orphan_burst) <= Writes + 1);
      assert (!bvalid_held || (b_stale != '0) || (b_live != '0));
      if ((b_stale != '0) || orphan_burst) begin
        assert (b_live == '0);
      end
      if (b_stale != '0) begin
        assert (!dut.burst_active || orphan_burst);
      end
      assert (writes_out == b_live + CountW'(dut.burst_active && !orphan_burst));
      for (int i = 0; i < Writes; i++) begin
        if (i < 32'(b_live)) begin
          assert (b_kind[i] == KindRecord || b_kind[i] == KindStore);
          assert (dut.rsp_store_mem[dut.rsp_pop_ptr[$clog2(Writes)-1:0] + i[$clog2(Writes)-1:0]] ==
                  (b_kind[i] == KindStore));
        end
      end
      if (dut.rec_full) begin
        assert (dut.rec_addr_q[AxiAddrW-1-:2] == KindRecord);
      end
      assert (!dut.burst_aw_pending || dut.burst_active);
      assert (dut.reset_history[0] || !dut.w_valid_q);
      if (dut.w_valid_q) begin
        assert (dut.burst_active && (dut.burst_left != '0));
        assert (dut.w_last_q == (dut.burst_left == 5'd1));
        if (dut.orphan) begin
          assert (dut.w_strb_q == '0);
        end
      end

      if (!dut.burst_active) begin
        assert (!aw_open && !w_early && (w_beats == '0) && !orphan_burst);
      end else begin
        assert (32'(dut.burst_left) <= 32'(dut.burst_len) + 1);
        assert (orphan_burst == dut.orphan);
        assert (dut.burst_addr[AxiAddrW-1-:2] == (dut.burst_store ? KindStore : KindRecord));
        if (!orphan_burst) begin
          assert (dut.rsp_store_mem[dut.rsp_pop_ptr[$clog2(Writes)-1:0] +
                                    b_live[$clog2(Writes)-1:0]] == dut.burst_store);
        end
        if (dut.burst_aw_pending) begin
          assert (!aw_open);
          if (dut.burst_left == '0) begin
            assert (w_early && (w_early_beats == sent) && (w_beats == '0));
          end else begin
            assert (!w_early && (w_beats == sent));
          end
        end else begin
          assert (aw_open && !w_early && (aw_len == dut.burst_len) && (w_beats == sent));
          assert (dut.burst_left != '0);
          assert (open_kind == (dut.burst_store ? KindStore : KindRecord));
        end
      end
    end
  end

endmodule
