// Command unit: registers, ring fetch, the 16-entry job queue, job hand-over
// and completion records. Jobs run one at a time. A successful job gets the
// header beat of each output ciphertext written before its record, and the
// next job starts only after the record is in memory. Any failure, a failed
// fetch, header or record write, or an abort makes the unit stop: it lets the
// running job end, cancels every queued job with its own record, and then
// posts the first cause as the error until software clears it.
module snk_cmd
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned MAX_LIMBS = DefaultMaxLimbs,
    parameter int unsigned JOB_QUEUE_DEPTH = JobQueueDepth
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite register port
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // Descriptor fetch and completion records through the mover
    snk_mem_rd_if.client ring_rd,
    snk_mem_wr_if.client rec_wr,

    // Sequencer and power controller
    snk_job_if.cmd job,
    snk_pwr_if.cmd pwr,

    input  perf_t perf,
    output logic  irq
);

  localparam int unsigned RingIdxW = 15;

  // Protection types are not used, and the completion names the job only
  // for the checker
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, job.done_id};
  localparam int unsigned CounterW = 64;
  localparam int unsigned NumCounters = 8;
  localparam int unsigned CycleW = 32;

  localparam int unsigned HeaderCountW = 7;

  typedef enum logic [2:0] {
    CtlIdle,
    CtlRead,
    CtlOffer,
    CtlRun,
    CtlHeader,
    CtlRecord,
    CtlWait
  } ctl_state_e;

  // Register file
  logic                                 enable;
  logic                                 abort_req;
  logic                                 clear_error_req;
  logic                                 perf_clear;
  logic                                 ring_reset;
  logic [   AxiAddrW-1:6]               ring_base;
  logic [   RingIdxW-1:0]               ring_mask;
  logic [   RingIdxW-1:0]               ring_tail;
  logic [   AxiAddrW-1:6]               cpl_base;
  logic [   RingIdxW-1:0]               ring_head;
  logic [   RingIdxW-1:0]               cpl_index;
  logic                                 status_busy;
  logic                                 status_running;
  logic                                 halted;
  err_e                                 error_code;
  logic                                 done_event;
  logic                                 error_event;
  logic                                 irq_pending;
  logic                                 port_busy;
  logic [            4:0]               queue_level;

  logic [NumCounters-1:0][CounterW-1:0] counters;
  logic [NumCounters-1:0]               counter_carry;

  snk_cmd_regs #(
      .LANES       (LANES),
      .BANKS       (BANKS),
      .BANK_ROWS   (BANK_ROWS),
      .MAX_LOG_N   (MAX_LOG_N),
      .MAX_LIMBS   (MAX_LIMBS),
      .RING_IDX_W  (RingIdxW),
      .COUNTER_W   (CounterW),
      .NUM_COUNTERS(NumCounters)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .quiescent         (pwr.quiescent),
      .port_busy         (port_busy),
      .enable            (enable),
      .abort_req         (abort_req),
      .clear_error_req   (clear_error_req),
      .perf_clear        (perf_clear),
      .ring_reset        (ring_reset),
      .ring_base         (ring_base),
      .ring_mask         (ring_mask),
      .ring_tail         (ring_tail),
      .cpl_base          (cpl_base),
      .status_busy       (status_busy),
      .status_running    (status_running),
      .status_halted     (halted),
      .status_queue_level(queue_level),
      .status_error      (error_code),
      .ring_head         (ring_head),
      .cpl_index         (cpl_index),
      .done_event        (done_event),
      .error_event       (error_event),
      .irq_pending       (irq_pending),
      .irq               (irq),
      .counters          (counters),
      .counter_carry     (counter_carry)
  );

  // Ring fetch and queue
  ctl_state_e                state;
  logic                      stopping;
  err_e                      stop_code;
  logic                      fetch_enable;
  logic                      fetch_busy;
  logic                      fetch_error;
  err_e                      head_code;
  logic       [        31:0] head_tag;
  logic                      head_irq;
  logic       [RingIdxW-1:0] head_index;
  logic                      pop;
  logic                      read_desc;
  logic       [   DescW-1:0] queue_desc;

  assign fetch_enable = enable && !halted && !pwr.quiescent;

  snk_cmd_fetch #(
      .MAX_LOG_N (MAX_LOG_N),
      .RING_IDX_W(RingIdxW),
      .DEPTH     (JOB_QUEUE_DEPTH)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .fetch_enable(fetch_enable),
      .discard     (stopping),
      .ring_reset  (ring_reset),
      .ring_base   (ring_base),
      .ring_mask   (ring_mask),
      .ring_tail   (ring_tail),
      .ring_head   (ring_head),
      .ring_rd     (ring_rd),
      .level       (queue_level),
      .head_code   (head_code),
      .head_tag    (head_tag),
      .head_irq    (head_irq),
      .head_index  (head_index),
      .pop         (pop),
      .read_desc   (read_desc),
      .hold_ram    (read_desc || (state == CtlRead)),
      .desc        (queue_desc),
      .busy        (fetch_busy),
      .fetch_error (fetch_error)
  );

  // The job in hand: running, or only waiting for its record
  logic [        31:0] job_tag;
  logic                job_irq;
  logic [RingIdxW-1:0] job_index;
  err_e                job_code;
  logic [         7:0] job_level;
  logic [        47:0] job_scale;
  logic [   LogNW-1:0] job_log_n;
  logic [  CycleW-1:0] job_cycles;
  logic [   DescW-1:0] job_desc;
  logic                abort_pending;

  logic                queue_ready;
  logic                start_now;
  logic                cancel_now;
  logic                reject_now;
  logic                post_now;
  logic                offer_fire;
  logic                record_fire;
  logic                header_done;
  logic                header_failed;

  assign queue_ready = (queue_level != '0);
  assign cancel_now = (state == CtlIdle) && stopping && queue_ready;
  assign reject_now = (state == CtlIdle) && !stopping && enable && !halted && !pwr.quiescent &&
      queue_ready && (head_code != ERR_NONE);
  assign start_now = (state == CtlIdle) && !stopping && enable && !halted && !pwr.quiescent &&
      queue_ready && (head_code == ERR_NONE);
  assign post_now = (state == CtlIdle) && stopping && !queue_ready && !fetch_busy;
  assign offer_fire = job.valid && job.ready;
  assign record_fire = rec_wr.req_valid && rec_wr.req_ready;

  assign pop = cancel_now || reject_now || start_now;
  assign read_desc = start_now;

  // Job control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CtlIdle;
    end else begin
      case (state)
        CtlIdle: begin
          if (start_now) begin
            state <= CtlRead;
          end else if (cancel_now || reject_now) begin
            state <= CtlRecord;
          end
        end
        CtlRead: state <= stopping ? CtlRecord : CtlOffer;
        CtlOffer: begin
          if (offer_fire) begin
            state <= CtlRun;
          end
        end
        CtlRun: begin
          if (job.done_valid) begin
            state <= (job.done_err == ERR_NONE) ? CtlHeader : CtlRecord;
          end
        end
        CtlHeader: begin
          if (header_done) begin
            state <= CtlRecord;
          end
        end
        CtlRecord: begin
          if (record_fire) begin
            state <= CtlWait;
          end
        end
        CtlWait: begin
          if (rec_wr.rsp_valid) begin
            state <= CtlIdle;
          end
        end
        default: state <= CtlIdle;
      endcase
    end
  end

  // Details of the job in hand
  always_ff @(posedge clk) begin
    if (pop) begin
      job_tag   <= head_tag;
      job_irq   <= head_irq;
      job_index <= head_index;
    end
    if (state == CtlRead) begin
      job_desc <= queue_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_code   <= ERR_NONE;
      job_level  <= '0;
      job_scale  <= '0;
      job_log_n  <= '0;
      job_cycles <= '0;
    end else begin
      if (cancel_now || (state == CtlRead && stopping)) begin
        job_code   <= ERR_CANCELLED;
        job_level  <= '0;
        job_scale  <= '0;
        job_log_n  <= '0;
        job_cycles <= '0;
      end else if (reject_now) begin
        job_code   <= head_code;
        job_level  <= '0;
        job_scale  <= '0;
        job_log_n  <= '0;
        job_cycles <= '0;
      end else if (offer_fire) begin
        job_cycles <= '0;
      end else if (header_done && header_failed) begin
        job_code  <= ERR_AXI_WR;
        job_level <= '0;
        job_scale <= '0;
        job_log_n <= '0;
      end else if (state == CtlRun) begin
        if (job.done_valid) begin
          job_code <= job.done_err;
          if (job.done_err == ERR_NONE) begin
            job_level <= job.done_level;
            job_scale <= job.done_log_scale;
            job_log_n <= job.done_log_n;
          end else begin
            job_level <= '0;
            job_scale <= '0;
            job_log_n <= '0;
          end
        end
        if (job_cycles != '1) begin
          job_cycles <= job_cycles + 1'b1;
        end
      end
    end
  end

  // Hand-over and abort; an abort that meets the hand-over waits for it
  logic abort_hit;
  logic job_in_hand;

  assign abort_hit   = abort_req && !halted;
  assign job_in_hand = (state == CtlRead) || (state == CtlOffer) || (state == CtlRun);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_pending <= 1'b0;
      job.abort     <= 1'b0;
    end else begin
      job.abort <= 1'b0;
      if (state == CtlRun && !job.done_valid && (abort_pending || abort_hit) && !job.abort) begin
        job.abort     <= 1'b1;
        abort_pending <= 1'b0;
      end else if (abort_hit && job_in_hand) begin
        abort_pending <= 1'b1;
      end else if (!job_in_hand) begin
        abort_pending <= 1'b0;
      end
    end
  end

  assign job.valid = (state == CtlOffer);
  assign job.desc = job_desc;
  assign job.id = JobIdW'(job_index);

  // Stop and post; the first cause is kept unless a record is lost
  logic job_failed;
  logic stop_event;
  err_e stop_cause;

  assign job_failed = state == CtlRun && job.done_valid && job.done_err != ERR_NONE;

  always_comb begin
    stop_event = 1'b1;
    stop_cause = ERR_NONE;
    if (job_failed) begin
      stop_cause = job.done_err;
    end else if (reject_now) begin
      stop_cause = head_code;
    end else if ((state == CtlHeader || state == CtlWait) && rec_wr.rsp_valid &&
                 rec_wr.rsp_error) begin
      stop_cause = ERR_AXI_WR;
    end else if (fetch_error) begin
      stop_cause = ERR_AXI_RD;
    end else if (abort_req && !halted) begin
      stop_cause = ERR_ABORT;
    end else begin
      stop_event = 1'b0;
    end
  end

  // The sequencer returns a code of the job's own only when the job failed
  // before the abort reached it, and that code is posted in place of ABORT
  logic failed_before_abort;

  assign failed_before_abort = stopping && stop_code == ERR_ABORT && job_failed &&
      job.done_err != ERR_ABORT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopping    <= 1'b0;
      stop_code   <= ERR_NONE;
      halted      <= 1'b0;
      error_code  <= ERR_NONE;
      error_event <= 1'b0;
    end else begin
      error_event <= post_now;
      if (post_now) begin
        stopping   <= 1'b0;
        halted     <= 1'b1;
        error_code <= stop_code;
      end else if (stop_event && (!stopping || stop_cause == ERR_AXI_WR || failed_before_abort)) begin
        // A lost record overrides the first cause, because software never sees that record
        stopping  <= 1'b1;
        stop_code <= stop_cause;
      end
      if (clear_error_req && halted && !post_now) begin
        halted     <= 1'b0;
        error_code <= ERR_NONE;
      end
    end
  end

  // Output headers, one beat each at ct_out + o*out_stride. They may be
  // outstanding together because the mover keeps write responses in order.
  // After a failed header no further one is offered, but an offer already
  // made is held until taken.
  logic [HeaderCountW-1:0] header_count;
  logic [HeaderCountW-1:0] header_left;
  logic [HeaderCountW-1:0] header_owed;
  logic [    AxiAddrW-1:0] header_addr;
  logic                    header_held;
  logic                    header_valid;
  logic                    header_fire;
  logic                    header_rsp;
  logic                    job_success;
  logic [    AxiDataW-1:0] header;

  assign header_count = (job_desc[DescOpcode+:8] == DescOpRotSum) ?
      job_desc[DescOutputs+:HeaderCountW] : HeaderCountW'(1);
  assign job_success = (state == CtlRun) && job.done_valid && (job.done_err == ERR_NONE);
  assign header_valid = (state == CtlHeader) && (header_left != '0) &&
      (!header_failed || header_held);
  assign header_fire = header_valid && rec_wr.req_ready;
  assign header_rsp = (state == CtlHeader) && rec_wr.rsp_valid;
  assign header_done = (state == CtlHeader) && !header_valid && (header_owed == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_left   <= '0;
      header_owed   <= '0;
      header_failed <= 1'b0;
      header_held   <= 1'b0;
    end else begin
      header_held <= header_valid && !rec_wr.req_ready;
      if (job_success) begin
        header_left   <= header_count;
        header_owed   <= '0;
        header_failed <= 1'b0;
      end else begin
        if (header_fire) begin
          header_left <= header_left - 1'b1;
        end
        if (header_fire && !header_rsp) begin
          header_owed <= header_owed + 1'b1;
        end else if (header_rsp && !header_fire) begin
          header_owed <= header_owed - 1'b1;
        end
        if (header_rsp && rec_wr.rsp_error) begin
          header_failed <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_success) begin
      header_addr <= job_desc[DescCtOut+:AxiAddrW];
    end else if (header_fire) begin
      header_addr <= header_addr + AxiAddrW'(job_desc[DescOutStride+:32]);
    end
  end

  always_comb begin
    header = '0;
    header[CtLogN+:LogNW] = job_log_n;
    header[CtLevel+:8] = job_level;
    header[CtScale+:48] = job_scale;
  end

  // Completion record
  logic [AxiDataW-1:0] record;

  always_comb begin
    record = '0;
    record[RecTag+:32] = job_tag;
    record[RecStatus+:8] = 8'(job_code);
    record[RecLevel+:8] = job_level;
    record[RecValid+:8] = 8'd1;
    record[RecScale+:48] = job_scale;
    record[RecCycles+:CycleW] = job_cycles;
    record[RecIndex+:16] = 16'(job_index);
  end

  assign rec_wr.req_valid = (state == CtlRecord) || header_valid;
  assign rec_wr.req_addr = (state == CtlHeader) ? header_addr :
      {cpl_base + (AxiAddrW - 6)'(job_index), 6'b0};
  assign rec_wr.req_data = (state == CtlHeader) ? header : record;
  assign rec_wr.req_strb = '1;

  always_ff @(posedge clk) begin
    if (!rst_n || ring_reset) begin
      cpl_index  <= '0;
      done_event <= 1'b0;
    end else begin
      done_event <= 1'b0;
      if (state == CtlWait && rec_wr.rsp_valid) begin
        cpl_index  <= (job_index + 1'b1) & ring_mask;
        done_event <= job_irq;
      end
    end
  end

  // Performance counters
  snk_cmd_perf #(
      .COUNTER_W   (CounterW),
      .NUM_COUNTERS(NumCounters)
  ) u_perf (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (perf_clear),
      .running      (state == CtlRun),
      .perf         (perf),
      .counters     (counters),
      .counter_carry(counter_carry)
  );

  // Status and activity for the Q-channel
  assign status_running = (state == CtlRun);
  assign status_busy = (state != CtlIdle) || queue_ready || fetch_busy || stopping;
  assign pwr.cmd_active = status_busy || port_busy || irq_pending || job.running ||
      (enable && !halted && (ring_head != ring_tail));

endmodule
