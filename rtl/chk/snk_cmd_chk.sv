// Assertions on the command unit, bound into every instance
module snk_cmd_chk
  import snk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic                 awvalid,
    input logic                 awready,
    input logic                 wvalid,
    input logic                 wready,
    input logic                 bvalid,
    input logic                 bready,
    input logic [          1:0] bresp,
    input logic                 arvalid,
    input logic                 arready,
    input logic                 rvalid,
    input logic                 rready,
    input logic [AxilDataW-1:0] rdata,
    input logic [          1:0] rresp,
    input logic                 quiescent,

    // Ring fetch and records
    input logic                ring_req_valid,
    input logic                ring_req_ready,
    input logic [AxiAddrW-1:0] ring_req_addr,
    input logic [        11:0] ring_req_beats,
    input logic                ring_rsp_valid,
    input logic                ring_rsp_ready,
    input logic                ring_rsp_last,
    input logic                rec_req_valid,
    input logic                rec_req_ready,
    input logic [AxiAddrW-1:0] rec_req_addr,
    input logic [AxiDataW-1:0] rec_req_data,
    input logic                rec_rsp_valid,
    input logic                rec_header,

    // Job hand-over
    input logic              job_valid,
    input logic              job_ready,
    input logic [ DescW-1:0] job_desc,
    input logic [JobIdW-1:0] job_id,
    input logic              job_done_valid,
    input logic [JobIdW-1:0] job_done_id,
    input err_e              job_done_err,
    input logic              job_abort,

    // Queue
    input logic [4:0] queue_level,
    input logic       queue_push,
    input logic       queue_pop,

    // Descriptors taken into the queue, and the unit's idle and post states
    input logic                take,
    input logic [        14:0] take_index,
    input logic [AxiAddrW-1:6] cpl_base,
    input logic                status_busy,
    input logic                post_now,

    // Interrupt status
    input logic       done_event,
    input logic       error_event,
    input logic [1:0] irq_status
);

  // Register port: nothing taken in reset or while quiescent
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready);

  a_no_ready_quiescent :
  assert property (@(posedge clk) disable iff (!rst_n) quiescent |-> !awready && !wready &&
      !arready);

  a_wdata_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready |-> awvalid || !awready);

  a_bvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));

  a_rvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  // Register port across an engine reset. What the port has taken and owes is
  // tracked from its pins and, like the port's own record, cleared only by a
  // cold reset, so the checks below hold across every shorter reset.
  logic [ColdResetCycles-2:0] reset_history;
  logic                       cold;

  always_ff @(posedge clk) begin
    reset_history <= {reset_history[ColdResetCycles-3:0], rst_n};
  end

  assign cold = !rst_n && reset_history == '0;

  logic                 write_open;
  logic                 data_owed;
  logic                 read_open;
  logic                 b_owed;
  logic [          1:0] b_owed_resp;
  logic                 r_owed;
  logic [AxilDataW-1:0] r_owed_data;
  logic [          1:0] r_owed_resp;

  always_ff @(posedge clk) begin
    if (cold) begin
      write_open <= 1'b0;
      data_owed  <= 1'b0;
      read_open  <= 1'b0;
      b_owed     <= 1'b0;
      r_owed     <= 1'b0;
    end else if (rst_n) begin
      if (awvalid && awready) begin
        write_open <= 1'b1;
      end else if (bvalid && bready) begin
        write_open <= 1'b0;
      end
      data_owed <= (awvalid && awready) || (data_owed && !(wvalid && wready));
      if (arvalid && arready) begin
        read_open <= 1'b1;
      end else if (rvalid && rready) begin
        read_open <= 1'b0;
      end
      b_owed <= bvalid && !bready;
      r_owed <= rvalid && !rready;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && bvalid) begin
      b_owed_resp <= bresp;
    end
    if (rst_n && rvalid) begin
      r_owed_data <= rdata;
      r_owed_resp <= rresp;
    end
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !bvalid && !rvalid);

  a_bresp_kept :
  assert property (@(posedge clk) rst_n && b_owed |-> bvalid && bresp == b_owed_resp);

  a_rresp_kept :
  assert property (@(posedge clk) rst_n && r_owed |-> rvalid && rdata == r_owed_data &&
      rresp == r_owed_resp);

  // Write data only from the cycle after its address, one write and one read
  // at a time, and a response only for an access that was taken
  a_wready_after_address :
  assert property (@(posedge clk) wready |-> data_owed);

  a_one_write :
  assert property (@(posedge clk) awready |-> !write_open);

  a_one_read :
  assert property (@(posedge clk) arready |-> !read_open);

  a_bvalid_answers_write :
  assert property (@(posedge clk) bvalid |-> write_open && !data_owed);

  a_rvalid_answers_read :
  assert property (@(posedge clk) rvalid |-> read_open);

  c_bresp_over_reset :
  cover property (@(posedge clk) rst_n && !reset_history[0] && b_owed);

  c_rresp_over_reset :
  cover property (@(posedge clk) rst_n && !reset_history[0] && r_owed);

  c_write_over_reset :
  cover property (@(posedge clk) rst_n && !reset_history[0] && write_open && !b_owed);

  c_read_over_reset :
  cover property (@(posedge clk) rst_n && !reset_history[0] && read_open && !r_owed);

  // Ring fetch request held until taken, 1 to 16 aligned beats
  a_ring_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ring_req_valid && !ring_req_ready |=>
      ring_req_valid && $stable(
      ring_req_addr
  ) && $stable(
      ring_req_beats
  ));

  a_ring_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n) ring_req_valid |->
      ring_req_beats >= 12'd1 && ring_req_beats <= 12'(MaxBurstBeats) &&
      ring_req_addr[5:0] == '0);

  // One burst in flight, and its last beat closes it
  logic [4:0] beats_owed;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_owed <= '0;
    end else if (ring_req_valid && ring_req_ready) begin
      beats_owed <= 5'(ring_req_beats);
    end else if (ring_rsp_valid && ring_rsp_ready) begin
      beats_owed <= beats_owed - 1'b1;
    end
  end

  a_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n) ring_req_valid |-> beats_owed == '0);

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rsp_valid |-> beats_owed != '0);

  a_rsp_last :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rsp_valid && ring_rsp_ready |->
      ring_rsp_last == (beats_owed == 5'd1));

  // Header and record writes held until taken. Headers may overlap, and a
  // record goes out alone once every earlier write has its response.
  localparam int unsigned MaxHeaders = 64;

  logic [7:0] writes_owed;
  logic       record_owed;
  logic       job_succeeded;
  logic [7:0] headers_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_owed <= '0;
    end else begin
      writes_owed <= writes_owed + 8'(rec_req_valid && rec_req_ready) - 8'(rec_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_owed <= 1'b0;
    end else if (rec_req_valid && rec_req_ready && !rec_header) begin
      record_owed <= 1'b1;
    end else if (rec_rsp_valid) begin
      record_owed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_succeeded <= 1'b0;
      headers_sent  <= '0;
    end else if (job_done_valid) begin
      job_succeeded <= (job_done_err == ERR_NONE);
      headers_sent  <= '0;
    end else if (rec_req_valid && rec_req_ready) begin
      if (rec_header) begin
        headers_sent <= headers_sent + 1'b1;
      end else begin
        job_succeeded <= 1'b0;
      end
    end
  end

  a_rec_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rec_req_valid && !rec_req_ready |=>
      rec_req_valid && $stable(
      rec_req_addr
  ) && $stable(
      rec_req_data
  ));

  a_rec_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rec_req_valid |-> rec_req_addr[5:0] == '0);

  a_rec_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rec_rsp_valid |-> writes_owed != '0);

  a_rec_nothing_behind_record :
  assert property (@(posedge clk) disable iff (!rst_n) rec_req_valid |-> !record_owed);

  a_record_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rec_req_valid && !rec_header |->
      writes_owed == '0);

  // Headers only for a job that succeeded, at most one per output
  a_header_after_success :
  assert property (@(posedge clk) disable iff (!rst_n) rec_req_valid && rec_header |->
      job_succeeded);

  a_header_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rec_req_valid && rec_header |->
      headers_sent < 8'(MaxHeaders));

  // Queue never overflows or underflows
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 5'(JobQueueDepth));

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_level != '0);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push && !queue_pop |->
      queue_level < 5'(JobQueueDepth));

  // Hand-over held until taken; exactly one completion per started job
  logic job_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
    end else if (job_valid && job_ready) begin
      job_open <= 1'b1;
    end else if (job_done_valid) begin
      job_open <= 1'b0;
    end
  end

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=>
      job_valid && $stable(
      job_desc
  ) && $stable(
      job_id
  ));

  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !job_open);

  a_done_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) job_done_valid |-> job_open &&
      job_done_id == job_id);

  a_abort_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort |-> job_open);

  // A completed job gets its record before the next starts
  logic record_due;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_due <= 1'b0;
    end else if (job_done_valid) begin
      record_due <= 1'b1;
    end else if (rec_rsp_valid && record_owed) begin
      record_due <= 1'b0;
    end
  end

  a_record_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !record_due);

  // An interrupt event is never lost to a clear in the same cycle
  a_done_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) done_event |=> irq_status[0]);

  a_error_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) error_event |=> irq_status[1]);

  // One completion record for every descriptor taken into the queue, in ring
  // order, and none owed once the unit is idle or posts its error
  localparam int unsigned Tracked = 2 * JobQueueDepth;
  localparam int unsigned TrackW = $clog2(Tracked);

  logic [Tracked-1:0][14:0] taken_index;
  logic [TrackW:0] taken_wr;
  logic [TrackW:0] taken_rd;
  logic [14:0] oldest_index;
  logic taken_any;
  logic record_fire;
  logic [14:0] record_index;

  assign taken_any = taken_wr != taken_rd;
  assign oldest_index = taken_index[taken_rd[TrackW-1:0]];
  assign record_fire = rec_req_valid && rec_req_ready && !rec_header;
  assign record_index = rec_req_data[RecIndex+:15];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_wr <= '0;
      taken_rd <= '0;
    end else begin
      if (take) begin
        taken_index[taken_wr[TrackW-1:0]] <= take_index;
        taken_wr <= taken_wr + 1'b1;
      end
      if (record_fire && taken_any) begin
        taken_rd <= taken_rd + 1'b1;
      end
    end
  end

  a_record_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) record_fire |-> rec_req_data[RecValid+:8] == 8'd1);

  a_record_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) record_fire |->
                   taken_any && record_index == oldest_index &&
                   rec_req_addr == {cpl_base + (AxiAddrW - 6)'(record_index), 6'b0});

  a_record_none_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !status_busy || post_now |-> !taken_any);

  a_record_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) (TrackW + 1)'(taken_wr - taken_rd) <= JobQueueDepth + 1);

  // Cover points of the test plan
  logic       record_taken;
  logic [7:0] record_code;
  logic [7:0] last_stop_code;

  assign record_taken = rec_req_valid && rec_req_ready && !rec_header;
  assign record_code  = rec_req_data[32+:8];

  // Code of the last record that was not a cancellation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_stop_code <= 8'(ERR_NONE);
    end else if (record_taken && record_code != 8'(ERR_CANCELLED)) begin
      last_stop_code <= record_code;
    end
  end

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_level == 5'(JobQueueDepth));

  c_err_none_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken && record_code == 8'(ERR_NONE));

  c_err_desc_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken && record_code == 8'(ERR_DESC));

  c_err_align_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken && record_code == 8'(ERR_ALIGN));

  c_err_capacity_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken &&
      record_code == 8'(ERR_CAPACITY));

  c_err_level_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken && record_code == 8'(ERR_LEVEL));

  c_err_keydir_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken &&
      record_code == 8'(ERR_KEYDIR));

  c_err_axi_rd_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken &&
      record_code == 8'(ERR_AXI_RD));

  c_err_axi_wr_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken &&
      record_code == 8'(ERR_AXI_WR));

  c_err_abort_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken && record_code == 8'(ERR_ABORT));

  c_err_cancelled_record :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken &&
      record_code == 8'(ERR_CANCELLED));

  // A failed ring fetch posts AXI_RD without a record of its own
  c_err_axi_rd_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) error_event &&
      snk_cmd.error_code == ERR_AXI_RD && last_stop_code != 8'(ERR_AXI_RD));

  c_dr15_cancelled_behind_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) record_taken &&
      record_code == 8'(ERR_CANCELLED) && last_stop_code == 8'(ERR_AXI_RD));

endmodule

bind snk_cmd snk_cmd_chk u_cmd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .awvalid       (s_axil_awvalid),
    .awready       (s_axil_awready),
    .wvalid        (s_axil_wvalid),
    .wready        (s_axil_wready),
    .bvalid        (s_axil_bvalid),
    .bready        (s_axil_bready),
    .bresp         (s_axil_bresp),
    .arvalid       (s_axil_arvalid),
    .arready       (s_axil_arready),
    .rvalid        (s_axil_rvalid),
    .rready        (s_axil_rready),
    .rdata         (s_axil_rdata),
    .rresp         (s_axil_rresp),
    .quiescent     (pwr.quiescent),
    .ring_req_valid(ring_rd.req_valid),
    .ring_req_ready(ring_rd.req_ready),
    .ring_req_addr (ring_rd.req_addr),
    .ring_req_beats(ring_rd.req_beats),
    .ring_rsp_valid(ring_rd.rsp_valid),
    .ring_rsp_ready(ring_rd.rsp_ready),
    .ring_rsp_last (ring_rd.rsp_last),
    .rec_req_valid (rec_wr.req_valid),
    .rec_req_ready (rec_wr.req_ready),
    .rec_req_addr  (rec_wr.req_addr),
    .rec_req_data  (rec_wr.req_data),
    .rec_rsp_valid (rec_wr.rsp_valid),
    .rec_header    (state == CtlHeader),
    .job_valid     (job.valid),
    .job_ready     (job.ready),
    .job_desc      (job.desc),
    .job_id        (job.id),
    .job_done_valid(job.done_valid),
    .job_done_id   (job.done_id),
    .job_done_err  (job.done_err),
    .job_abort     (job.abort),
    .queue_level   (queue_level),
    .queue_push    (u_fetch.checked_valid),
    .queue_pop     (pop),
    .take          (u_fetch.beat_keep),
    .take_index    (u_fetch.head_q),
    .cpl_base      (cpl_base),
    .status_busy   (status_busy),
    .post_now      (post_now),
    .done_event    (done_event),
    .error_event   (error_event),
    .irq_status    (u_regs.irq_status_q)
);
