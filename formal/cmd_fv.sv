// Proof harness for the command unit with a job queue of 2. Software writes
// CTRL, RING_TAIL and RING_SIZE through the register port, and the mover and
// the sequencer answer as their interfaces allow. We keep the ring index of
// every descriptor taken into the queue and match each completion record
// against the oldest of them. Beside that we follow the register port through
// engine resets of any length and timing.
module cmd_fv
  import snk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       s_axil_awvalid,
    input logic [1:0] write_select,
    input logic       s_axil_wvalid,
    input logic [7:0] write_value,
    input logic       s_axil_bready,
    input logic       s_axil_arvalid,
    input logic [1:0] read_select,
    input logic       s_axil_rready,
    input logic       quiescent,

    input logic                ring_req_ready,
    input logic                ring_rsp_valid,
    input logic [DescW-1:0]    ring_rsp_data,
    input logic                ring_rsp_error,
    input logic                rec_req_ready,
    input logic                rec_rsp_valid,
    input logic                rec_rsp_error,
    input logic                job_ready,
    input logic                job_done_valid,
    input logic [        3:0]  job_done_err,
    input logic [        7:0]  job_done_level
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned Tracked = 8;
  localparam int unsigned TrackW = $clog2(Tracked);
  localparam int unsigned RecValid = 48;
  localparam int unsigned RecIndex = 160;

  logic                 s_axil_awready;
  logic                 s_axil_wready;
  logic                 s_axil_bvalid;
  logic [          1:0] s_axil_bresp;
  logic                 s_axil_arready;
  logic                 s_axil_rvalid;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [          1:0] s_axil_rresp;
  logic [AxilAddrW-1:0] s_axil_awaddr;
  logic [AxilAddrW-1:0] s_axil_araddr;
  logic [AxilDataW-1:0] s_axil_wdata;
  logic                 irq;
  perf_t                perf;

  snk_mem_rd_if ring_rd ();
  snk_mem_wr_if rec_wr ();
  snk_job_if job ();
  snk_pwr_if pwr ();

  // Writes go to CTRL, RING_TAIL, RING_SIZE or IRQ_ENABLE
  always_comb begin
    case (write_select)
      2'd0: s_axil_awaddr = 12'h010;
      2'd1: s_axil_awaddr = 12'h030;
      2'd2: s_axil_awaddr = 12'h028;
      default: s_axil_awaddr = 12'h040;
    endcase
  end

  // Reads of ID, IRQ_ENABLE, STATUS or CTRL
  always_comb begin
    case (read_select)
      2'd0: s_axil_araddr = 12'h000;
      2'd1: s_axil_araddr = 12'h040;
      2'd2: s_axil_araddr = 12'h014;
      default: s_axil_araddr = 12'h010;
    endcase
  end

  assign s_axil_wdata = AxilDataW'(write_value);
  assign perf = '0;

  assign ring_rd.req_ready = ring_req_ready;
  assign ring_rd.rsp_valid = ring_rsp_valid;
  assign ring_rd.rsp_data = ring_rsp_data;
  assign ring_rd.rsp_last = 1'b0;
  assign ring_rd.rsp_error = ring_rsp_error;
  assign rec_wr.req_ready = rec_req_ready;
  assign rec_wr.rsp_valid = rec_rsp_valid;
  assign rec_wr.rsp_error = rec_rsp_error;
  assign job.ready = job_ready;
  assign job.done_valid = job_done_valid;
  assign job.done_id = '0;
  assign job.done_err = err_e'(job_done_err);
  assign job.done_level = job_done_level;
  assign job.done_log_scale = '0;
  assign job.done_log_n = '0;
  assign pwr.quiescent = quiescent;

  snk_cmd #(
      .JOB_QUEUE_DEPTH(QueueDepth)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .ring_rd       (ring_rd),
      .rec_wr        (rec_wr),
      .job           (job),
      .pwr           (pwr),
      .perf          (perf),
      .irq           (irq)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Register port: addresses and data held until taken
  logic aw_wait_q;
  logic w_wait_q;
  logic ar_wait_q;
  logic [1:0] select_q;
  logic [7:0] value_q;
  logic [1:0] read_select_q;

  always_ff @(posedge clk) begin
    aw_wait_q     <= rst_n && s_axil_awvalid && !s_axil_awready;
    w_wait_q      <= rst_n && s_axil_wvalid && !s_axil_wready;
    ar_wait_q     <= rst_n && s_axil_arvalid && !s_axil_arready;
    select_q      <= write_select;
    value_q       <= write_value;
    read_select_q <= read_select;
  end

  // Quiescent as the power controller leaves a reset: high in it if at all,
  // then through Q_EXIT or Q_STOPPED, and low from its first fall until the
  // next reset. Quiescence on request needs an idle unit and is left out.
  logic exit_open = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exit_open <= 1'b1;
    end else if (!quiescent) begin
      exit_open <= 1'b0;
    end
  end

  // Mover: descriptor beats only for accepted reads, one record or header
  // response for each accepted write; the sequencer finishes only a job it took
  logic [11:0] ring_owed;
  logic [ 3:0] rec_owed;
  logic        job_running;
  logic        ring_fire;
  logic        rec_fire;

  assign ring_fire = ring_rd.req_valid && ring_rd.req_ready;
  assign rec_fire  = rec_wr.req_valid && rec_wr.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_owed   <= '0;
      rec_owed    <= '0;
      job_running <= 1'b0;
    end else begin
      ring_owed <= ring_owed + (ring_fire ? ring_rd.req_beats : '0) -
          12'(ring_rsp_valid && ring_rd.rsp_ready);
      rec_owed <= rec_owed + 4'(rec_fire) - 4'(rec_rsp_valid);
      if (job.valid && job.ready) begin
        job_running <= 1'b1;
      end else if (job_done_valid) begin
        job_running <= 1'b0;
      end
    end
  end

  assign job.running = job_running;

  always_comb begin
    // The port's record is cleared only by a cold reset of 32 cycles, longer
    // than this proof, so we assume that it starts empty as after one
    if (!started) begin
      assume (!rst_n);
      assume (!dut.u_regs.aw_held && !dut.u_regs.w_held && !dut.u_regs.ar_held &&
              !dut.u_regs.bvalid_q && !dut.u_regs.rvalid_q);
    end
    if (aw_wait_q) begin
      assume (s_axil_awvalid && write_select == select_q);
    end
    if (w_wait_q) begin
      assume (s_axil_wvalid && write_value == value_q);
    end
    if (ar_wait_q) begin
      assume (s_axil_arvalid && read_select == read_select_q);
    end
    assume (!quiescent || !rst_n || exit_open);
    assume (!ring_rsp_valid || ring_owed != '0);
    assume (!rec_rsp_valid || rec_owed != '0);
    assume (!job_done_valid || job_running);
    assume (!job_ready || job.valid);
    assume (job_done_err <= 4'd9);
  end

  // Ring indices of the descriptors taken into the queue, oldest first
  logic [Tracked-1:0][14:0] taken_index;
  logic [TrackW:0]          taken_count;
  logic                     take;
  logic                     record;
  logic [14:0]              record_index;

  assign take = dut.u_fetch.beat_keep;
  assign record = rec_fire && (rec_wr.req_data[RecValid+:8] == 8'd1);
  assign record_index = rec_wr.req_data[RecIndex+:15];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count <= '0;
    end else begin
      logic [TrackW:0] count;
      count = taken_count;
      if (record && count != '0) begin
        for (int i = 0; i < Tracked - 1; i++) begin
          taken_index[i] <= taken_index[i+1];
        end
        count = count - 1'b1;
      end
      if (take) begin
        taken_index[count] <= dut.u_fetch.head_q;
        count = count + 1'b1;
      end
      taken_count <= count;
    end
  end

  // One record per descriptor taken, in ring order, at its own slot of the
  // completion ring, and none owed once the unit is idle or posts its error
  always_comb begin
    if (started && rst_n) begin
      assert (32'(taken_count) < Tracked);
      if (record) begin
        assert (taken_count != '0);
        assert (record_index == taken_index[0]);
        assert (rec_wr.req_addr == {dut.cpl_base + (AxiAddrW - 6)'(record_index), 6'b0});
      end
      if (!dut.status_busy || dut.post_now) begin
        assert (taken_count == '0);
      end
    end
  end

  // Register port: what it has taken and owes, cleared with its record by a
  // cold reset and held through every shorter one
  logic                 write_open = 1'b0;
  logic                 data_owed = 1'b0;
  logic                 read_open = 1'b0;
  logic                 b_owed = 1'b0;
  logic                 r_owed = 1'b0;
  logic [          1:0] b_owed_resp;
  logic [AxilDataW-1:0] r_owed_data;
  logic [          1:0] r_owed_resp;
  logic [          1:0] b_wait = '0;
  logic [          1:0] r_wait = '0;

  always_ff @(posedge clk) begin
    if (dut.u_regs.cold) begin
      write_open <= 1'b0;
      data_owed  <= 1'b0;
      read_open  <= 1'b0;
      b_owed     <= 1'b0;
      r_owed     <= 1'b0;
      b_wait     <= '0;
      r_wait     <= '0;
    end else if (rst_n) begin
      if (s_axil_awvalid && s_axil_awready) begin
        write_open <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        write_open <= 1'b0;
      end
      data_owed <= (s_axil_awvalid && s_axil_awready) ||
          (data_owed && !(s_axil_wvalid && s_axil_wready));
      if (s_axil_arvalid && s_axil_arready) begin
        read_open <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        read_open <= 1'b0;
      end
      b_owed <= s_axil_bvalid && !s_axil_bready;
      r_owed <= s_axil_rvalid && !s_axil_rready;
      b_wait <= (write_open && !data_owed && !s_axil_bvalid) ? b_wait + 1'b1 : '0;
      r_wait <= (read_open && !s_axil_rvalid) ? r_wait + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && s_axil_bvalid) begin
      b_owed_resp <= s_axil_bresp;
    end
    if (rst_n && s_axil_rvalid) begin
      r_owed_data <= s_axil_rdata;
      r_owed_resp <= s_axil_rresp;
    end
  end

  // Nothing offered or taken in reset, an owed response offered again with
  // what it had, write data only after its address, one write and one read
  // at a time, and every access answered after at most one cycle out of
  // reset once its address and data are held
  always_comb begin
    if (started) begin
      if (!rst_n) begin
        assert (!s_axil_bvalid && !s_axil_rvalid);
        assert (!s_axil_awready && !s_axil_wready && !s_axil_arready);
      end
      if (rst_n && b_owed) begin
        assert (s_axil_bvalid && s_axil_bresp == b_owed_resp);
      end
      if (rst_n && r_owed) begin
        assert (s_axil_rvalid && s_axil_rdata == r_owed_data && s_axil_rresp == r_owed_resp);
      end
      if (s_axil_wready) begin
        assert (data_owed);
      end
      if (s_axil_awready) begin
        assert (!write_open);
      end
      if (s_axil_arready) begin
        assert (!read_open);
      end
      if (s_axil_bvalid) begin
        assert (write_open && !data_owed);
      end
      if (s_axil_rvalid) begin
        assert (read_open);
      end
      assert (b_wait < 2'd2 && r_wait < 2'd2);
    end
  end

  // Reachability of a full queue, an abort and a cancelled record
  logic queue_was_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_was_full <= 1'b0;
    end else if (32'(dut.queue_level) == QueueDepth) begin
      queue_was_full <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (record && queue_was_full && rec_wr.req_data[32+:8] == 8'(ERR_CANCELLED));
      cover (record && rec_wr.req_data[32+:8] == 8'(ERR_ABORT));
    end
    if (started) begin
      cover (rst_n && b_owed && dut.u_regs.reset_history[0] == 1'b0);
      cover (rst_n && r_owed && dut.u_regs.reset_history[0] == 1'b0);
    end
  end

endmodule
