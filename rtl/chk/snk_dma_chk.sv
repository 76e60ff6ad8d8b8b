// Memory mover assertions, bound into snk_dma
module snk_dma_chk
  import snk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [AxiAddrW-1:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic [AxiDataW-1:0] m_axi_wdata,
    input logic [AxiStrbW-1:0] m_axi_wstrb,
    input logic                m_axi_wlast,
    input logic                m_axi_bready,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [AxiAddrW-1:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic                m_axi_rready,
    input logic                m_axi_rvalid,
    input logic                m_axi_rlast,
    input logic                m_axi_bvalid,

    input logic                spad_wr_valid,
    input logic                spad_wr_ready,
    input logic [SpadRowW-1:0] spad_wr_row,
    input logic                spad_rd_valid,
    input logic                spad_rd_ready,
    input logic [SpadRowW-1:0] spad_rd_row,

    input logic                rd_ar_pending,
    input logic                rd_rready_q,
    input logic [         1:0] rd_beats_held,
    input logic                wr_aw_pending,
    input logic [AxiAddrW-1:0] wr_burst_addr,
    input logic                wr_valid_q,
    input logic [AxiDataW-1:0] wr_data_q,
    input logic [AxiStrbW-1:0] wr_strb_q,
    input logic                wr_last_q,

    input logic       rd_issue,
    input logic [1:0] rd_pick,
    input logic [1:0] ctrl_rsp_valid,
    input logic [1:0] ctrl_rsp_ready,
    input logic       load_beat_valid,
    input logic       load_beat_ready,
    input logic       wr_start_store,
    input logic       wr_start_rec,
    input logic       rec_rsp_valid,
    input logic       store_rsp_valid,

    input logic                                  drain,
    input logic                                  burst_open,
    input logic [ $clog2(MaxReadBursts + 1)-1:0] read_bursts,
    input logic [$clog2(MaxWriteBursts + 1)-1:0] write_bursts,

    input logic                             load_taken,
    input logic                             load_retire,
    input logic                             load_busy,
    input logic [$clog2(MaxBurstBeats)-1:0] load_burst_len,
    input logic                             unpack_empty,
    input logic                             store_taken,
    input logic                             store_retire,
    input logic                             store_busy,
    input logic                             spad_rd_rsp_valid,
    input logic                             pack_fill_empty,
    input logic                             pack_rows_empty,
    input logic                             pack_beat_valid,
    input logic                             store_beats_empty
);

  default clocking cb @(posedge clk);
  endclocking

  // Every output is a register. Valid and ready are gated by rst_n alone.
  a_outputs_registered :
  assert property (m_axi_awvalid === (rst_n && wr_aw_pending) && m_axi_awaddr === wr_burst_addr
                   && m_axi_wvalid === (rst_n && wr_valid_q) && m_axi_wdata === wr_data_q
                   && m_axi_wstrb === wr_strb_q && m_axi_wlast === wr_last_q
                   && m_axi_arvalid === (rst_n && rd_ar_pending) && m_axi_rready === (rst_n && rd_rready_q)
                   && m_axi_bready === rst_n);

  // Nothing valid or ready in reset
  a_quiet_in_reset :
  assert property (!rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
                   && !m_axi_rready && !m_axi_bready);

  // Valid held and payload stable until taken
  logic [AxiAddrW+8-1:0] aw_q;
  logic [AxiAddrW+8-1:0] ar_q;
  logic [AxiDataW+AxiStrbW:0] w_q;
  logic aw_wait_q;
  logic ar_wait_q;
  logic w_wait_q;

  always_ff @(posedge clk) begin
    aw_wait_q <= rst_n && m_axi_awvalid && !m_axi_awready;
    ar_wait_q <= rst_n && m_axi_arvalid && !m_axi_arready;
    w_wait_q  <= rst_n && m_axi_wvalid && !m_axi_wready;
    aw_q      <= {m_axi_awaddr, m_axi_awlen};
    ar_q      <= {m_axi_araddr, m_axi_arlen};
    w_q       <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  end

  a_aw_stable :
  assert property (disable iff (!rst_n) aw_wait_q |->
                   m_axi_awvalid && {m_axi_awaddr, m_axi_awlen} == aw_q);
  a_ar_stable :
  assert property (disable iff (!rst_n) ar_wait_q |->
                   m_axi_arvalid && {m_axi_araddr, m_axi_arlen} == ar_q);
  a_w_stable :
  assert property (disable iff (!rst_n) w_wait_q |->
                   m_axi_wvalid && {m_axi_wdata, m_axi_wstrb, m_axi_wlast} == w_q);

  // Bursts: 64-byte aligned, at most 16 beats, inside one 4 KiB page
  a_ar_page :
  assert property (disable iff (!rst_n) m_axi_arvalid |->
                   m_axi_araddr[5:0] == '0 && m_axi_arlen < 8'(MaxBurstBeats)
                   && 32'(m_axi_araddr[11:6]) + 32'(m_axi_arlen) < 64);
  a_aw_page :
  assert property (disable iff (!rst_n) m_axi_awvalid |->
                   m_axi_awaddr[5:0] == '0 && m_axi_awlen < 8'(MaxBurstBeats)
                   && 32'(m_axi_awaddr[11:6]) + 32'(m_axi_awlen) < 64);

  // Outstanding limits
  a_read_limit :
  assert property (disable iff (!rst_n) 32'(read_bursts) <= MaxReadBursts);
  a_write_limit :
  assert property (disable iff (!rst_n) 32'(write_bursts) <= MaxWriteBursts);

  // No new request while draining
  a_drain_ar :
  assert property (disable iff (!rst_n) drain |-> !m_axi_arvalid);

  // WLAST on the beat that ends the open burst; the count survives an
  // engine-only reset like the burst itself
  logic [7:0] w_index;

  always_ff @(posedge clk) begin
    if (!rst_n && !burst_open) begin
      w_index <= '0;
    end else if (rst_n && m_axi_wvalid && m_axi_wready) begin
      w_index <= m_axi_wlast ? '0 : w_index + 1'b1;
    end
  end

  a_wlast :
  assert property (disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == (w_index == m_axi_awlen));

  // A burst starts only with all its beats buffered, so it sends one a cycle
  a_w_full_rate :
  assert property (disable iff (!rst_n) m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid);

  a_w_in_burst :
  assert property (disable iff (!rst_n) m_axi_wvalid || m_axi_awvalid |-> burst_open);

  // Scratchpad requests held until taken
  logic [SpadRowW-1:0] spad_wr_row_q;
  logic [SpadRowW-1:0] spad_rd_row_q;
  logic spad_wr_wait_q;
  logic spad_rd_wait_q;

  always_ff @(posedge clk) begin
    spad_wr_wait_q <= rst_n && spad_wr_valid && !spad_wr_ready;
    spad_rd_wait_q <= rst_n && spad_rd_valid && !spad_rd_ready;
    spad_wr_row_q  <= spad_wr_row;
    spad_rd_row_q  <= spad_rd_row;
  end

  a_spad_wr_stable :
  assert property (disable iff (!rst_n) spad_wr_wait_q |-> spad_wr_valid && spad_wr_row == spad_wr_row_q);
  a_spad_rd_stable :
  assert property (disable iff (!rst_n) spad_rd_wait_q |-> spad_rd_valid && spad_rd_row == spad_rd_row_q);

  // Read beats: each goes to the client whose burst it is, and beats owed
  // from before a reset go to none. Clients are 0 ring, 1 context, 2 load.
  localparam int unsigned ReadPtrW = $clog2(MaxReadBursts);

  logic [MaxReadBursts-1:0][1:0] read_owner;
  logic [ReadPtrW:0] read_wr;
  logic [ReadPtrW:0] read_rd;
  logic [1:0] read_head;
  logic read_known;
  logic [2:0] client_valid;
  logic [2:0] client_ready;

  logic [ReadPtrW:0] read_count;

  assign read_count = read_wr - read_rd;
  assign read_head = read_owner[read_rd[ReadPtrW-1:0]];
  assign read_known = read_wr != read_rd;
  assign client_valid = {load_beat_valid, ctrl_rsp_valid};
  assign client_ready = {load_beat_ready, ctrl_rsp_ready};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_wr <= '0;
      read_rd <= '0;
    end else begin
      if (rd_issue) begin
        read_owner[read_wr[ReadPtrW-1:0]] <= rd_pick;
        read_wr <= read_wr + 1'b1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && read_known) begin
        read_rd <= read_rd + 1'b1;
      end
    end
  end

  a_read_count :
  assert property (disable iff (!rst_n) 32'(read_bursts) == 32'(read_count));

  // Beats taken on R wait in the mover for their client, in order
  localparam int unsigned HeldBeats = 4;

  logic [HeldBeats-1:0][1:0] held_owner;
  logic [$clog2(HeldBeats):0] held_wr;
  logic [$clog2(HeldBeats):0] held_rd;
  logic [$clog2(HeldBeats):0] held_count;

  assign held_count = held_wr - held_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_wr <= '0;
      held_rd <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && read_known) begin
        held_owner[held_wr[$clog2(HeldBeats)-1:0]] <= read_head;
        held_wr <= held_wr + 1'b1;
      end
      if ((client_valid & client_ready) != '0) begin
        held_rd <= held_rd + 1'b1;
      end
    end
  end

  a_beat_to_owner :
  assert property (disable iff (!rst_n) client_valid != '0 |->
                   held_count != '0 && client_valid == (3'b001 << held_owner[held_rd[$clog2(
      HeldBeats
  )-1:0]]));

  a_beats_held :
  assert property (disable iff (!rst_n) 32'(rd_beats_held) == 32'(held_count));

  a_beat_offered :
  assert property (disable iff (!rst_n) held_count != '0 |-> client_valid != '0);

  a_stale_beat_dropped :
  assert property (disable iff (!rst_n) rst_n && m_axi_rvalid && !read_known |-> m_axi_rready);

  // Write responses: each to the client whose burst it is, once
  logic [MaxWriteBursts-1:0] write_store;
  logic [$clog2(MaxWriteBursts):0] write_wr;
  logic [$clog2(MaxWriteBursts):0] write_rd;
  logic [$clog2(MaxWriteBursts):0] write_count;

  assign write_count = write_wr - write_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_wr <= '0;
      write_rd <= '0;
    end else begin
      if (wr_start_store || wr_start_rec) begin
        write_store[write_wr[$clog2(MaxWriteBursts)-1:0]] <= wr_start_store;
        write_wr <= write_wr + 1'b1;
      end
      if (m_axi_bvalid && m_axi_bready && write_wr != write_rd) begin
        write_rd <= write_rd + 1'b1;
      end
    end
  end

  a_write_count :
  assert property (disable iff (!rst_n) 32'(write_bursts) == 32'(write_count));

  a_response_to_owner :
  assert property (disable iff (!rst_n) m_axi_bvalid && m_axi_bready && write_wr != write_rd |->
                   store_rsp_valid == write_store[write_rd[$clog2(
      MaxWriteBursts
  )-1:0]] && rec_rsp_valid == !write_store[write_rd[$clog2(
      MaxWriteBursts
  )-1:0]]);

  a_stale_response_dropped :
  assert property (disable iff (!rst_n) !(m_axi_bvalid && m_axi_bready && write_wr != write_rd) |->
                   !store_rsp_valid && !rec_rsp_valid);

  // No AW left owing W beats once the burst is closed, across an engine reset.
  // W may run ahead of its AW, so we note whichever half came first.
  logic aw_waiting;
  logic w_ended_early;
  logic orphan_beats;
  logic aw_fire;
  logic w_last_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_last_fire = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  always_ff @(posedge clk) begin
    if (!rst_n && !burst_open) begin
      aw_waiting    <= 1'b0;
      w_ended_early <= 1'b0;
    end else if (rst_n) begin
      if (aw_fire && (w_ended_early || w_last_fire)) begin
        w_ended_early <= 1'b0;
      end else if (aw_fire) begin
        aw_waiting <= 1'b1;
      end else if (w_last_fire && aw_waiting) begin
        aw_waiting <= 1'b0;
      end else if (w_last_fire) begin
        w_ended_early <= 1'b1;
      end
    end
    if (!burst_open) begin
      orphan_beats <= 1'b0;
    end else if (!rst_n) begin
      orphan_beats <= 1'b1;
    end
  end

  a_closed_owes_nothing :
  assert property (disable iff (!rst_n) !burst_open |-> !aw_waiting && !w_ended_early && w_index == '0);

  a_orphan_beats_empty :
  assert property (disable iff (!rst_n) orphan_beats && m_axi_wvalid |-> m_axi_wstrb == '0);

  // Load pipeline contents. Beats owed count every beat of an issued load
  // burst until the load side pops it, discarded ones included.
  logic [ 3:0] loads_held;
  logic [15:0] load_beats_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads_held      <= '0;
      load_beats_owed <= '0;
    end else begin
      loads_held <= loads_held + 4'(load_taken) - 4'(load_retire);
      load_beats_owed <= load_beats_owed
          + ((rd_issue && rd_pick == 2'd2) ? 16'(load_burst_len) + 16'd1 : 16'd0)
          - 16'(load_beat_valid && load_beat_ready);
    end
  end

  a_load_beat_owed :
  assert property (disable iff (!rst_n) load_beat_valid |-> load_beats_owed != '0);

  // Once the load side may stop its clock, or holds no micro-op, nothing of
  // an earlier load may be left to surface in a later one
  a_load_idle_empty :
  assert property (disable iff (!rst_n) !load_busy || loads_held == '0 |->
                   load_beats_owed == '0 && unpack_empty && !spad_wr_valid);

  // Store pipeline contents: scratchpad reads not yet answered, rows and bits
  // in the pack gearbox, and packed beats waiting for their burst
  logic [3:0] stores_held;
  logic [7:0] spad_reads_owed;
  logic       pack_empty;

  assign pack_empty = pack_fill_empty && pack_rows_empty && !pack_beat_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stores_held     <= '0;
      spad_reads_owed <= '0;
    end else begin
      stores_held <= stores_held + 4'(store_taken) - 4'(store_retire);
      spad_reads_owed <= spad_reads_owed + 8'(spad_rd_valid && spad_rd_ready)
          - 8'(spad_rd_rsp_valid);
    end
  end

  a_spad_rsp_owed :
  assert property (disable iff (!rst_n) spad_rd_rsp_valid |-> spad_reads_owed != '0);

  a_store_burst_held :
  assert property (disable iff (!rst_n) wr_start_store |-> stores_held != '0);

  a_store_idle_empty :
  assert property (disable iff (!rst_n) !store_busy |->
                   spad_reads_owed == '0 && !spad_rd_valid && pack_empty);

  // The flush drops the beat buffer in the cycle the store side goes quiet,
  // so the buffer is checked once the last retire has been seen
  a_store_none_held_empty :
  assert property (disable iff (!rst_n) stores_held == '0 |->
                   spad_reads_owed == '0 && !spad_rd_valid && pack_empty && store_beats_empty);

  // Cover points of the test plan
  c_reads_all_outstanding :
  cover property (disable iff (!rst_n) 32'(read_bursts) == MaxReadBursts);

  c_writes_all_outstanding :
  cover property (disable iff (!rst_n) 32'(write_bursts) == MaxWriteBursts);

  c_abort_reads_outstanding :
  cover property (disable iff (!rst_n) snk_dma.load_uop.flush && read_bursts != '0);

  c_dr11_response_drained :
  cover property (disable iff (!rst_n) drain && snk_dma.response_seen);

  c_dr13_reset_in_write_burst :
  cover property (!rst_n && burst_open);

endmodule

bind snk_dma snk_dma_chk u_dma_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_bready     (m_axi_bready),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_bvalid     (m_axi_bvalid),
    .rd_ar_pending    (u_rd.ar_pending),
    .rd_rready_q      (u_rd.rready_q),
    .rd_beats_held    (u_rd.beat_count),
    .wr_aw_pending    (u_wr.burst_aw_pending),
    .wr_burst_addr    (u_wr.burst_addr),
    .wr_valid_q       (u_wr.w_valid_q),
    .wr_data_q        (u_wr.w_data_q),
    .wr_strb_q        (u_wr.w_strb_q),
    .wr_last_q        (u_wr.w_last_q),
    .rd_issue         (u_rd.issue),
    .rd_pick          (u_rd.pick),
    .ctrl_rsp_valid   (ctrl_rsp_valid),
    .ctrl_rsp_ready   (ctrl_rsp_ready),
    .load_beat_valid  (load_beat_valid),
    .load_beat_ready  (load_beat_ready),
    .wr_start_store   (u_wr.start_store),
    .wr_start_rec     (u_wr.start_rec),
    .rec_rsp_valid    (rec_wr.rsp_valid),
    .store_rsp_valid  (store_rsp_valid),
    .spad_wr_valid    (spad_wr.req_valid),
    .spad_wr_ready    (spad_wr.req_ready),
    .spad_wr_row      (spad_wr.req_row),
    .spad_rd_valid    (spad_rd.req_valid),
    .spad_rd_ready    (spad_rd.req_ready),
    .spad_rd_row      (spad_rd.req_row),
    .drain            (drain),
    .burst_open       (burst_open),
    .read_bursts      (read_bursts),
    .write_bursts     (write_bursts),
    .load_taken       (load_uop.valid && load_uop.ready),
    .load_retire      (load_uop.retire_valid),
    .load_busy        (load_uop.busy),
    .load_burst_len   (load_burst_len),
    .unpack_empty     (u_unpack.fill == '0),
    .store_taken      (store_uop.valid && store_uop.ready),
    .store_retire     (store_uop.retire_valid),
    .store_busy       (store_uop.busy),
    .spad_rd_rsp_valid(spad_rd.rsp_valid),
    .pack_fill_empty  (u_pack.fill == '0),
    .pack_rows_empty  (u_pack.row_empty),
    .pack_beat_valid  (u_pack.beat_valid),
    .store_beats_empty(u_wr.buf_count == '0)
);
