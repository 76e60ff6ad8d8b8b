// Proof harness for the mover's read engine. We note which client's burst
// handshake fed each AR (0 ring, 1 context, 2 load) and keep a shadow of the
// accepted ARs, so we know whose beat is on R.
module dma_rd_fv
  import snk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic drain,

    input logic [1:0]               req_valid,
    input logic [1:0][         9:0] req_line,
    input logic [1:0][         5:0] req_count,
    input logic [1:0]               rsp_ready,

    input logic                load_burst_valid,
    input logic [         5:0] load_burst_line,
    input logic [         3:0] load_burst_len,
    input logic                load_beat_ready,

    input logic       m_axi_arready,
    input logic       m_axi_rvalid,
    input logic [1:0] m_axi_rresp
);

  localparam int unsigned Bursts = 4;
  localparam int unsigned CountW = $clog2(Bursts + 1);
  localparam int unsigned PtrW = $clog2(Bursts);
  localparam int unsigned OwnerLoad = 2;
  localparam int unsigned MaxRequestBeats = 40;

  logic [1:0][AxiAddrW-1:0] req_addr;
  logic [1:0][        11:0] req_beats;
  logic [AxiAddrW-1:0]      load_burst_addr;
  logic [1:0]                req_ready;
  logic [1:0]                rsp_valid;
  logic [AxiDataW-1:0]       rsp_data;
  logic                      rsp_last;
  logic                      rsp_error;
  logic                      load_burst_ready;
  logic                      load_beat_valid;
  logic [AxiDataW-1:0]       load_beat_data;
  logic                      load_beat_error;
  logic [CountW-1:0]         bursts_out;
  logic [CountW-1:0]         load_bursts_out;
  logic                      m_axi_arvalid;
  logic [AxiAddrW-1:0]       m_axi_araddr;
  logic [         7:0]       m_axi_arlen;
  logic                      m_axi_rready;
  logic                      m_axi_rlast;

  // Addresses below 64 KiB
  for (genvar c = 0; c < 2; c++) begin : g_client
    assign req_addr[c]  = {(AxiAddrW - 16)'(0), req_line[c], 6'b0};
    assign req_beats[c] = 12'(req_count[c]);
  end

  assign load_burst_addr = {(AxiAddrW - 12)'(0), load_burst_line, 6'b0};

  snk_dma_rd #(
      .MAX_BURSTS(Bursts)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .drain           (drain),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req_addr        (req_addr),
      .req_beats       (req_beats),
      .rsp_valid       (rsp_valid),
      .rsp_ready       (rsp_ready),
      .rsp_data        (rsp_data),
      .rsp_last        (rsp_last),
      .rsp_error       (rsp_error),
      .load_burst_valid(load_burst_valid),
      .load_burst_ready(load_burst_ready),
      .load_burst_addr (load_burst_addr),
      .load_burst_len  (load_burst_len),
      .load_beat_valid (load_beat_valid),
      .load_beat_ready (load_beat_ready),
      .load_beat_data  (load_beat_data),
      .load_beat_error (load_beat_error),
      .bursts_out      (bursts_out),
      .load_bursts_out (load_bursts_out),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rdata     ('0),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast)
  );

  // Accepted ARs in order; the oldest ones may predate the last reset
  logic [Bursts-1:0][1:0] shadow_owner;
  logic [Bursts-1:0][3:0] shadow_len;
  logic [PtrW:0]                 shadow_wr;
  logic [PtrW:0]                 shadow_rd;
  logic [CountW-1:0]             shadow_count;
  logic [CountW-1:0]             shadow_live;
  logic [3:0]                    beat_index;
  logic [1:0]                    head_owner;
  logic                          head_stale;
  logic                          ar_fire;
  logic                          r_fire;

  assign shadow_count = CountW'(shadow_wr - shadow_rd);
  assign head_owner = shadow_owner[shadow_rd[PtrW-1:0]];
  assign head_stale = shadow_count > shadow_live;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign m_axi_rlast = (beat_index == shadow_len[shadow_rd[PtrW-1:0]]);

  // Owner of the burst on AR, from the burst handshake that fed it
  logic [2:0] burst_taken;
  logic [1:0] taken_owner;
  logic       ar_owned;
  logic [1:0] ar_owner;

  assign burst_taken = {load_burst_valid && load_burst_ready, dut.src_valid[1:0] & dut.src_ready[1:0]};
  assign taken_owner = burst_taken[2] ? 2'(OwnerLoad) : burst_taken[1] ? 2'd1 : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_owned <= 1'b0;
    end else if (burst_taken != '0) begin
      ar_owned <= 1'b1;
      ar_owner <= taken_owner;
    end else if (ar_fire) begin
      ar_owned <= 1'b0;
    end
  end

  // Start in reset
  logic started = 1'b0;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_n_q <= rst_n;
  end

  // Interconnect: R beats only for accepted ARs, held until taken. The shadow
  // is the interconnect's own state, so an engine reset does not clear it.
  logic rvalid_held;

  always_ff @(posedge clk) begin
    if (!started) begin
      shadow_wr   <= '0;
      shadow_rd   <= '0;
      shadow_live <= '0;
      beat_index  <= '0;
    end else begin
      if (ar_fire) begin
        shadow_owner[shadow_wr[PtrW-1:0]] <= ar_owner;
        shadow_len[shadow_wr[PtrW-1:0]]   <= m_axi_arlen[3:0];
        shadow_wr                         <= shadow_wr + 1'b1;
      end
      if (r_fire) begin
        beat_index <= m_axi_rlast ? '0 : beat_index + 1'b1;
        if (m_axi_rlast) begin
          shadow_rd <= shadow_rd + 1'b1;
        end
      end
      if (!rst_n) begin
        shadow_live <= '0;
      end else begin
        shadow_live <= shadow_live + CountW'(ar_fire) - CountW'(r_fire && m_axi_rlast && !head_stale);
      end
    end
    rvalid_held <= started && m_axi_rvalid && !m_axi_rready;
  end

  // The drain window outlasts every response owed from before a reset
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (!m_axi_rvalid || (shadow_count != '0));
      assume (!rvalid_held || m_axi_rvalid);
      if (!rst_n_q || head_stale) begin
        assume (drain);
      end
    end
  end

  // Clients: requests held until taken, each in its own address space
  logic [1:0] req_wait_q;
  logic [1:0][9:0] req_line_q;
  logic [1:0][5:0] req_count_q;
  logic load_wait_q;
  logic [5:0] load_line_q;
  logic [3:0] load_len_q;

  always_ff @(posedge clk) begin
    req_wait_q  <= req_valid & ~req_ready & {2{rst_n}};
    req_line_q  <= req_line;
    req_count_q <= req_count;
    load_wait_q <= rst_n && load_burst_valid && !load_burst_ready;
    load_line_q <= load_burst_line;
    load_len_q  <= load_burst_len;
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      assume (32'(req_count[c]) <= MaxRequestBeats);
      if (req_wait_q[c]) begin
        assume (req_valid[c] && req_line[c] == req_line_q[c] && req_count[c] == req_count_q[c]);
      end
    end
    assume (32'(load_burst_line) + 32'(load_burst_len) < 64);
    if (load_wait_q) begin
      assume (load_burst_valid && load_burst_line == load_line_q && load_burst_len == load_len_q);
    end
  end

  // Beats taken on R for a live burst, oldest first, until a client takes them
  logic [1:0][1:0] held_owner;
  logic [1:0]      held_count;
  logic            client_take;

  assign client_take = (load_beat_valid && load_beat_ready) || ((rsp_valid & rsp_ready) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      logic [1:0][1:0] owners;
      logic [1:0] count;
      owners = held_owner;
      count  = held_count;
      if (client_take) begin
        owners[0] = owners[1];
        count     = count - 1'b1;
      end
      if (r_fire && !head_stale) begin
        owners[count[0]] = head_owner;
        count            = count + 1'b1;
      end
      held_owner <= owners;
      held_count <= count;
    end
  end

  // Each beat goes to the client that asked for its burst, and to no other
  always_comb begin
    if (started && rst_n) begin
      if (held_count == '0) begin
        assert (rsp_valid == '0);
        assert (!load_beat_valid);
      end else begin
        assert (load_beat_valid == (held_owner[0] == 2'(OwnerLoad)));
        for (int c = 0; c < 2; c++) begin
          assert (rsp_valid[c] == (held_owner[0] == 2'(c)));
        end
      end
      if (m_axi_rvalid && head_stale) begin
        assert (m_axi_rready);
      end

      // One burst at a time, and the limit holds
      assert ($countones(burst_taken) <= 1);
      assert (m_axi_arvalid == ar_owned);
      assert (32'(shadow_live) + 32'(m_axi_arvalid) <= Bursts);
      assert (bursts_out == shadow_live + CountW'(m_axi_arvalid));
    end
  end

  // Induction basis: the owner FIFO agrees with the shadow of the interconnect
  always_comb begin
    if (started) begin
      logic [CountW-1:0] stale;
      logic [1:0] pending_owner;
      stale = shadow_count - shadow_live;
      pending_owner = ar_owner;

      assert (32'(shadow_count) <= Bursts);
      assert (held_count <= 2'd2);
      assert (dut.beat_count == held_count);
      assert (dut.rready_q == (held_count < 2'd2));
      assert (dut.beat_wr_ptr == (dut.beat_rd_ptr ^ held_count[0]));
      assert (stale == '0 || held_count == '0);
      for (int i = 0; i < 2; i++) begin
        if (i < 32'(held_count)) begin
          assert (held_owner[i] != 2'd3);
          assert (dut.beat_mem[dut.beat_rd_ptr ^ i[0]].owner == held_owner[i]);
        end
      end
      assert (shadow_live <= shadow_count);
      assert (CountW'(dut.push_ptr - dut.pop_ptr) == shadow_live + CountW'(dut.ar_pending));
      assert (stale == '0 || (shadow_live == '0 && !dut.ar_pending));
      assert (shadow_count != '0 || beat_index == '0);
      assert (beat_index <= shadow_len[shadow_rd[PtrW-1:0]]);
      assert (dut.ar_pending == ar_owned);
      assert (dut.last_grant != 2'd3);
      if (dut.ar_pending) begin
        assert (pending_owner != 2'd3);
        assert (dut.owner_mem[(dut.pop_ptr[PtrW-1:0] + shadow_live[PtrW-1:0])] == pending_owner);
      end

      for (int i = 0; i < Bursts; i++) begin
        if (i < 32'(shadow_live)) begin
          logic [PtrW-1:0] mine;
          logic [PtrW-1:0] theirs;
          logic [1:0] owner;
          mine   = dut.pop_ptr[PtrW-1:0] + PtrW'(i);
          theirs = shadow_rd[PtrW-1:0] + stale[PtrW-1:0] + PtrW'(i);
          owner  = shadow_owner[theirs];
          assert (owner != 2'd3);
          assert (dut.owner_mem[mine] == owner);
        end
      end
    end
  end

endmodule
