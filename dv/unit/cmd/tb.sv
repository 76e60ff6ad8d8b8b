// Unit test of the command unit with a memory model and a stand-in sequencer
module tb;
  import snk_pkg::*;

  localparam int unsigned RingIdxW = 15;
  localparam int unsigned Timeout = 200000;
  localparam longint unsigned WatchdogCycles = 3_000_000;

  // Register offsets and fields of the external interface
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegBuild0 = 12'h008;
  localparam logic [11:0] RegBuild1 = 12'h00C;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegRingBaseLo = 12'h020;
  localparam logic [11:0] RegRingBaseHi = 12'h024;
  localparam logic [11:0] RegRingSize = 12'h028;
  localparam logic [11:0] RegRingHead = 12'h02C;
  localparam logic [11:0] RegRingTail = 12'h030;
  localparam logic [11:0] RegCplIndex = 12'h034;
  localparam logic [11:0] RegCplBaseLo = 12'h038;
  localparam logic [11:0] RegCplBaseHi = 12'h03C;
  localparam logic [11:0] RegIrqEnable = 12'h040;
  localparam logic [11:0] RegIrqStatus = 12'h044;
  localparam logic [11:0] RegPerfCycles = 12'h100;
  localparam logic [11:0] RegPerfRdBeats = 12'h108;
  localparam logic [11:0] RegPerfNttOff = 12'h110;
  localparam logic [11:0] RegPerfDeadBanks = 12'h130;
  localparam logic [11:0] RegPerfAwakeBanks = 12'h138;

  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] CtrlClearError = 32'h4;
  localparam logic [31:0] CtrlPerfClear = 32'h8;
  localparam logic [31:0] StatusBusy = 32'h1;
  localparam logic [31:0] StatusRunning = 32'h2;
  localparam logic [31:0] StatusHalted = 32'h4;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  localparam logic [39:0] RingBase = 40'h12_3400_0000;
  localparam logic [39:0] CplBase = 40'h12_8800_0000;

  logic         clk;
  logic         rst_n;

  // Register port
  logic         awvalid;
  logic         awready;
  logic  [11:0] awaddr;
  logic         wvalid;
  logic         wready;
  logic  [31:0] wdata;
  logic  [ 3:0] wstrb;
  logic         bvalid;
  logic         bready;
  logic  [ 1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic  [11:0] araddr;
  logic         rvalid;
  logic         rready;
  logic  [31:0] rdata;
  logic  [ 1:0] rresp;
  logic         irq;
  perf_t        perf;

  snk_mem_rd_if ring_rd ();
  snk_mem_wr_if rec_wr ();
  snk_job_if job ();
  snk_pwr_if pwr ();

  snk_cmd dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .ring_rd       (ring_rd),
      .rec_wr        (rec_wr),
      .job           (job),
      .pwr           (pwr),
      .perf          (perf),
      .irq           (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // Device memory, one 64-byte beat per entry
  logic [511:0] memory[longint unsigned];
  bit read_fail[longint unsigned];
  bit write_fail[longint unsigned];

  function automatic logic [511:0] mem_read(input logic [39:0] addr);
    longint unsigned key = longint'(addr) >> 6;
    return memory.exists(key) ? memory[key] : '0;
  endfunction

  // Knobs
  int unsigned ready_percent = 70;
  int unsigned max_latency = 12;
  bit seq_hold = 1'b0;
  bit hold_records = 1'b0;
  bit hold_headers = 1'b0;
  int unsigned ring_size;

  // Ring read responder: latency, gaps, one error per failing beat
  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    longint unsigned due;
  } read_req_t;
  read_req_t read_queue[$];
  int unsigned read_beat;
  int unsigned fetch_bursts;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      read_beat = 0;
      ring_rd.req_ready <= 1'b0;
      ring_rd.rsp_valid <= 1'b0;
      ring_rd.rsp_last  <= 1'b0;
      ring_rd.rsp_error <= 1'b0;
      ring_rd.rsp_data  <= '0;
    end else begin
      read_req_t request;
      if (ring_rd.req_valid && ring_rd.req_ready) begin
        request.addr  = ring_rd.req_addr;
        request.beats = ring_rd.req_beats;
        request.due   = cycle + 1 + ($urandom % max_latency);
        read_queue.push_back(request);
        fetch_bursts++;
      end
      if (ring_rd.rsp_valid && ring_rd.rsp_ready) begin
        read_beat++;
        if (read_beat == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end
      end
      ring_rd.req_ready <= ($urandom % 100) < ready_percent;
      if (ring_rd.rsp_valid && !ring_rd.rsp_ready) begin
        ring_rd.rsp_valid <= 1'b1;
      end else if (read_queue.size() != 0 && read_queue[0].due <= cycle &&
                   ($urandom % 100) < 80) begin
        logic [39:0] addr;
        addr = read_queue[0].addr + 40'(64 * read_beat);
        ring_rd.rsp_valid <= 1'b1;
        ring_rd.rsp_data  <= mem_read(addr);
        ring_rd.rsp_last  <= (read_beat + 1 == read_queue[0].beats);
        ring_rd.rsp_error <= read_fail.exists(longint'(addr) >> 6);
      end else begin
        ring_rd.rsp_valid <= 1'b0;
      end
    end
  end

  // Output headers that a successful job must write before its record, in
  // output order, built from the descriptor and the sequencer's result
  typedef struct {
    logic [39:0]  addr;
    logic [511:0] data;
    int unsigned  tag;
  } header_t;
  header_t header_expect[$];
  int unsigned headers_seen[int unsigned];
  bit header_lost[int unsigned];

  function automatic int unsigned output_count(input logic [511:0] desc);
    return (desc[7:0] == 8'h02) ? int'(desc[95:80]) : 1;
  endfunction

  task automatic expect_headers(input logic [511:0] desc, input int unsigned tag,
                                input logic [4:0] log_n, input logic [7:0] level,
                                input logic [47:0] scale);
    logic [39:0] base;
    logic [39:0] stride;
    base   = desc[344+:40];
    stride = (desc[7:0] == 8'h02) ? 40'(desc[127:96]) : 40'h0;
    for (int unsigned index = 0; index < output_count(desc); index++) begin
      header_t header;
      logic [511:0] data;
      data = '0;
      put_field(data, 0, 1, log_n);
      put_field(data, 1, 1, level);
      put_field(data, 2, 2, 0);
      put_field(data, 8, 8, scale);
      header.addr = base + 40'(index) * stride;
      header.data = data;
      header.tag  = tag;
      header_expect.push_back(header);
    end
  endtask

  // Header and record write responder, responses in request order
  typedef struct {
    logic [39:0] addr;
    bit is_header;
    longint unsigned due;
  } write_req_t;
  write_req_t write_queue[$];
  int unsigned records_written;
  int unsigned headers_written;
  int unsigned headers_in_flight;
  int unsigned most_headers_in_flight;
  bit rsp_is_header;

  // Headers that may still be taken after a failed one: the offer pending
  // when the failure arrived, or none. Negative while no header has failed.
  int header_allowance;
  int unsigned failures_with_offer;

  function automatic bit is_record_addr(input logic [39:0] addr);
    return addr >= CplBase && addr < CplBase + 40'(64 * ring_size);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_queue.delete();
      header_expect.delete();
      headers_in_flight = 0;
      header_allowance = -1;
      rsp_is_header = 1'b0;
      rec_wr.req_ready <= 1'b0;
      rec_wr.rsp_valid <= 1'b0;
      rec_wr.rsp_error <= 1'b0;
    end else begin
      write_req_t request;
      if (rec_wr.req_valid && rec_wr.req_ready) begin
        check(rec_wr.req_strb == '1, "write is a full beat");
        request.addr = rec_wr.req_addr;
        request.is_header = !is_record_addr(rec_wr.req_addr);
        request.due = cycle + 1 + ($urandom % max_latency);
        if (request.is_header) begin
          check(header_expect.size() != 0, $sformatf(
                "header write at %h with none expected", rec_wr.req_addr));
          if (header_expect.size() != 0) begin
            header_t header;
            header = header_expect.pop_front();
            check(rec_wr.req_addr == header.addr, $sformatf(
                  "job %0d header at %h, expected %h", header.tag, rec_wr.req_addr, header.addr));
            check(rec_wr.req_data == header.data, $sformatf(
                  "job %0d header at %h bytes", header.tag, rec_wr.req_addr));
            headers_seen[header.tag] = headers_seen.exists(header.tag) ?
                headers_seen[header.tag] + 1 : 1;
            if (write_fail.exists(longint'(rec_wr.req_addr) >> 6)) header_lost[header.tag] = 1'b1;
          end
          check(header_allowance != 0, "no header offered after a failed header");
          if (header_allowance > 0) header_allowance--;
          headers_written++;
          headers_in_flight++;
          if (headers_in_flight > most_headers_in_flight) begin
            most_headers_in_flight = headers_in_flight;
          end
        end else begin
          int unsigned tag;
          tag = rec_wr.req_data[31:0];
          check(headers_in_flight == 0, "record written while a header has no response");
          if (header_lost.exists(tag)) begin
            while (header_expect.size() != 0 && header_expect[0].tag == tag) begin
              void'(header_expect.pop_front());
            end
          end
          check(header_expect.size() == 0, $sformatf(
                "job %0d record written before all of its headers", tag));
          records_written++;
          header_allowance = -1;
        end
        if (!write_fail.exists(longint'(rec_wr.req_addr) >> 6)) begin
          memory[longint'(rec_wr.req_addr)>>6] = rec_wr.req_data;
        end
        write_queue.push_back(request);
      end
      if (rec_wr.rsp_valid && rec_wr.rsp_error && rsp_is_header && header_allowance < 0) begin
        header_allowance = (rec_wr.req_valid && !rec_wr.req_ready) ? 1 : 0;
        failures_with_offer += header_allowance;
      end
      rec_wr.req_ready <= ($urandom % 100) < ready_percent;
      if (write_queue.size() != 0 && write_queue[0].due <= cycle &&
          !(write_queue[0].is_header ? hold_headers : hold_records)) begin
        rec_wr.rsp_valid <= 1'b1;
        rec_wr.rsp_error <= write_fail.exists(longint'(write_queue[0].addr) >> 6);
        if (write_queue[0].is_header) headers_in_flight--;
        rsp_is_header <= write_queue[0].is_header;
        void'(write_queue.pop_front());
      end else begin
        rec_wr.rsp_valid <= 1'b0;
      end
    end
  end

  // Stand-in sequencer: a job takes a time and ends with a code set per tag
  int unsigned seq_delay[int unsigned];
  err_e seq_code[int unsigned];
  bit started[int unsigned];
  err_e seq_emitted[int unsigned];
  bit seq_busy;
  int unsigned seq_tag;
  logic [511:0] seq_desc;
  longint unsigned seq_left;
  int unsigned seq_runs_measured[int unsigned];
  longint unsigned seq_count;
  bit seq_aborted;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_busy = 1'b0;
      job.ready <= 1'b0;
      job.done_valid <= 1'b0;
      job.running <= 1'b0;
      job.done_err <= ERR_NONE;
      job.done_id <= '0;
      job.done_level <= '0;
      job.done_log_scale <= '0;
      job.done_log_n <= '0;
    end else begin
      job.done_valid <= 1'b0;
      if (seq_busy) begin
        seq_count++;
        if (job.done_valid) begin
          seq_runs_measured[seq_tag] = int'(seq_count);
          seq_busy = 1'b0;
        end
      end
      if (job.valid && job.ready) begin
        check(!seq_busy, "no job starts while one runs");
        seq_busy = 1'b1;
        seq_tag = job.desc[63:32];
        seq_desc = job.desc;
        seq_count = 0;
        seq_aborted = 1'b0;
        seq_left = seq_delay.exists(seq_tag) ? seq_delay[seq_tag] : 4 + ($urandom % 40);
        started[seq_tag] = 1'b1;
        job.done_id <= job.id;
        check(job.desc == mem_read(RingBase + 40'(64 * int'(job.id))),
              "job descriptor equals its ring entry");
      end
      if (job.abort) begin
        check(seq_busy, "abort only while a job runs");
        if (!seq_aborted && seq_left > 3) seq_left = 3;
        seq_aborted = 1'b1;
      end
      if (seq_busy && !job.done_valid) begin
        if (seq_left == 0) begin
          job.done_valid <= 1'b1;
          seq_emitted[seq_tag] = seq_aborted ?
              ERR_ABORT : (seq_code.exists(seq_tag) ? seq_code[seq_tag] : ERR_NONE);
          job.done_err <= seq_emitted[seq_tag];
          job.done_level <= 8'(seq_tag);
          job.done_log_scale <= {16'h0024, 32'(seq_tag * 7)};
          job.done_log_n <= '0;
          if (seq_emitted[seq_tag] == ERR_NONE) begin
            job.done_log_n <= 5'(12 + seq_tag % 5);
            expect_headers(seq_desc, seq_tag, 5'(12 + seq_tag % 5), 8'(seq_tag), {
                           16'h0024, 32'(seq_tag * 7)});
          end
        end else begin
          seq_left--;
        end
      end
      job.ready   <= !seq_busy && !seq_hold && (($urandom % 100) < ready_percent);
      job.running <= seq_busy;
    end
  end

  // Performance events, and what the counters should hold
  longint unsigned expect_cycles;
  longint unsigned expect_rd_beats;
  longint unsigned expect_ntt_off;
  longint unsigned expect_dead;
  longint unsigned expect_awake;
  bit perf_running;

  always @(posedge clk) begin
    if (!rst_n) begin
      perf <= '0;
      perf_running = 1'b0;
    end else begin
      if (perf_running) begin
        expect_cycles++;
        expect_rd_beats += perf.rd_beat;
        expect_ntt_off += !perf.clk_en[GATE_NTT];
        expect_dead += perf.dead_banks;
        expect_awake += perf.awake_banks;
      end
      if (job.valid && job.ready) perf_running = 1'b1;
      if (job.done_valid) perf_running = 1'b0;
      perf.rd_beat <= $urandom % 2;
      perf.clk_en <= 4'($urandom);
      perf.awake_banks <= 7'($urandom % 65);
      perf.dead_banks <= 7'($urandom % 9);
    end
  end

  task automatic clear_expected_perf();
    expect_cycles   = 0;
    expect_rd_beats = 0;
    expect_ntt_off  = 0;
    expect_dead     = 0;
    expect_awake    = 0;
  endtask







  // Host view of the ring and the records it expects
  int unsigned sw_tail;
  int unsigned next_tag = 1;
  int unsigned entry_tag[int unsigned];
  err_e entry_check[int unsigned];
  bit entry_irq[int unsigned];
  int unsigned entry_outputs[int unsigned];

  // Register port master. The accesses and the record check run in methods of this
  // class, because Verilator copies a module task into every caller, and these few
  // tasks made most of the C++ of this testbench.
  class register_port;
    task reg_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                   output logic [1:0] resp);
      int unsigned order;
      order = $urandom % 3;
      if (order == 1) begin
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        repeat ($urandom % 4) @(posedge clk);
      end
      awvalid <= 1'b1;
      awaddr  <= addr;
      if (order != 2) begin
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
      end
      fork
        begin
          do @(posedge clk); while (!awready);
          awvalid <= 1'b0;
        end
        begin
          if (order == 2) begin
            repeat (1 + $urandom % 3) @(posedge clk);
            wvalid <= 1'b1;
            wdata  <= data;
            wstrb  <= strb;
          end
          do @(posedge clk); while (!wready);
          wvalid <= 1'b0;
        end
      join
      bready <= 1'b1;
      do @(posedge clk); while (!bvalid);
      resp = bresp;
      bready <= 1'b0;
    endtask

    task reg_read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
      arvalid <= 1'b1;
      araddr  <= addr;
      do @(posedge clk); while (!arready);
      arvalid <= 1'b0;
      rready  <= ($urandom % 2) == 0;
      do begin
        @(posedge clk);
        if (!rready) rready <= 1'b1;
      end while (!(rvalid && rready));
      data = rdata;
      resp = rresp;
      rready <= 1'b0;
    endtask

    task write_ok(input logic [11:0] addr, input logic [31:0] data);
      logic [1:0] resp;
      reg_write(addr, data, 4'hF, resp);
      check(resp == Okay, $sformatf("write 0x%03h answered OKAY", addr));
    endtask

    task write_refused(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
      logic [1:0] resp;
      reg_write(addr, data, strb, resp);
      check(resp == Slverr, $sformatf("write 0x%03h of 0x%08h answered SLVERR", addr, data));
    endtask

    task read_expect(input logic [11:0] addr, input logic [31:0] expected,
                     input logic [31:0] mask = '1);
      logic [31:0] data;
      logic [ 1:0] resp;
      reg_read(addr, data, resp);
      check(resp == Okay && (data & mask) == (expected & mask), $sformatf(
            "read 0x%03h = 0x%08h, expected 0x%08h", addr, data, expected));
    endtask

    task read_reg(input logic [11:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      reg_read(addr, data, resp);
      check(resp == Okay, $sformatf("read 0x%03h answered OKAY", addr));
    endtask

    task wait_status(input logic [31:0] mask, input logic [31:0] value);
      logic [31:0] status;
      int unsigned polls = 0;
      do begin
        read_reg(RegStatus, status);
        polls++;
      end while ((status & mask) != value && polls < Timeout / 20);
      check((status & mask) == value, $sformatf(
            "status 0x%08h reached 0x%08h under mask 0x%08h", status, value, mask));
    endtask

    // Check the records of ring entries first..head-1 against the rules of the
    // external interface. A started job carries the sequencer's result, a job
    // that failed its checks carries that code, and every job after the first
    // failure is cancelled. With allow_cancel, a stop with no record of its own
    // (a fetch error) may cancel jobs too. Returns the first code other than 0.
    task check_records(input int unsigned first, input int unsigned head, input bit allow_cancel,
                       output err_e first_failure);
      bit failed = 1'b0;
      first_failure = ERR_NONE;
      for (int unsigned index = first; index != head; index = (index + 1) % ring_size) begin
        logic [511:0] record;
        err_e expected;
        int unsigned tag;
        bit ran;
        tag = entry_tag[index];
        record = mem_read(CplBase + 40'(64 * index));
        ran = started.exists(tag);
        if (ran) begin
          check(!failed, $sformatf("entry %0d started after a failure", index));
          expected = seq_emitted.exists(tag) ? seq_emitted[tag] : ERR_NONE;
          if (header_lost.exists(tag)) expected = ERR_AXI_WR;
        end else if (failed || (allow_cancel && entry_check[index] == ERR_NONE)) begin
          expected = ERR_CANCELLED;
        end else begin
          expected = entry_check[index];
        end
        check(record[31:0] == tag, $sformatf("entry %0d record tag", index));
        check(record[55:48] == 8'd1, $sformatf("entry %0d record valid byte", index));
        check(record[175:160] == 16'(index), $sformatf("entry %0d record index", index));
        check(record[511:176] == '0 && record[63:56] == '0, $sformatf(
              "entry %0d record reserved bytes", index));
        check(record[39:32] == 8'(expected), $sformatf(
              "entry %0d record status %0d, expected %0d", index, record[39:32], expected));
        if (record[39:32] == 8'(ERR_NONE)) begin
          check(record[47:40] == 8'(tag) && record[127:64] == {16'h0, 16'h0024, 32'(tag * 7)},
                $sformatf("entry %0d record level and scale", index));
        end else begin
          check(record[47:40] == 0 && record[127:64] == 0, $sformatf(
                "entry %0d failed record has no level or scale", index));
        end
        if (record[39:32] == 8'(ERR_NONE)) begin
          check(headers_seen.exists(tag) && headers_seen[tag] == entry_outputs[index], $sformatf(
                "entry %0d wrote %0d headers, expected %0d",
                index,
                headers_seen.exists(
                    tag
                ) ? headers_seen[tag] : 0,
                entry_outputs[index]
                ));
        end else if (header_lost.exists(tag)) begin
          check(headers_seen[tag] <= entry_outputs[index], $sformatf(
                "entry %0d wrote at most its %0d headers", index, entry_outputs[index]));
        end else begin
          check(!headers_seen.exists(tag), $sformatf("entry %0d failed and wrote no header", index
                ));
        end
        if (ran) begin
          check(seq_runs_measured.exists(tag) && record[159:128] == 32'(seq_runs_measured[tag]),
                $sformatf("entry %0d record cycles %0d", index, record[159:128]));
        end else begin
          check(record[159:128] == 0, $sformatf("entry %0d never started, zero cycles", index));
        end
        if (!failed && record[39:32] != 8'(ERR_NONE)) begin
          failed = 1'b1;
          first_failure = err_e'(record[39:32]);
        end
      end
    endtask
  endclass

  register_port port = new();

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    port.reg_write(addr, data, strb, resp);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    port.reg_read(addr, data, resp);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    port.write_ok(addr, data);
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strb = 4'hF);
    port.write_refused(addr, data, strb);
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = '1);
    port.read_expect(addr, expected, mask);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    port.read_reg(addr, data);
  endtask

  task automatic wait_status(input logic [31:0] mask, input logic [31:0] value);
    port.wait_status(mask, value);
  endtask

  task automatic check_records(input int unsigned first, input int unsigned head,
                               input bit allow_cancel, output err_e first_failure);
    port.check_records(first, head, allow_cancel, first_failure);
  endtask

  task automatic read_counter(input logic [11:0] addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(addr, low);
    read_reg(addr + 12'h4, high);
    value = {high, low};
  endtask

  // Descriptors
  function automatic void put_field(ref logic [511:0] desc, input int byte_offset, input int bytes,
                                    input longint unsigned value);
    for (int index = 0; index < bytes; index++) begin
      desc[(byte_offset+index)*8+:8] = 8'(value >> (8 * index));
    end
  endfunction

  function automatic logic [511:0] make_conv(input int unsigned tag, input bit irq_flag);
    logic [511:0] desc = '0;
    put_field(desc, 0, 1, 8'h01);
    put_field(desc, 1, 1, irq_flag ? 1 : 0);
    put_field(desc, 4, 4, tag);
    put_field(desc, 8, 2, 8);
    put_field(desc, 10, 2, 8);
    put_field(desc, 12, 2, 16);
    put_field(desc, 14, 2, 32);
    put_field(desc, 16, 2, 1);
    put_field(desc, 18, 1, 3);
    put_field(desc, 19, 1, 2);
    put_field(desc, 24, 4, 32'h0010_0000);
    put_field(desc, 28, 5, 40'h01_0000_0000);
    put_field(desc, 33, 5, 40'h01_0001_0000);
    put_field(desc, 38, 5, 40'h02_0000_0000);
    put_field(desc, 43, 5, 40'h03_0000_0000);
    put_field(desc, 48, 5, 40'h04_0000_0000);
    put_field(desc, 53, 5, 40'h05_0000_0040);
    put_field(desc, 58, 5, 40'h06_0000_0000);
    return desc;
  endfunction

  function automatic logic [511:0] make_rotsum(input int unsigned tag, input bit irq_flag,
                                               input int unsigned outputs = 2,
                                               input logic [31:0] out_stride = 32'h0004_0000);
    logic [511:0] desc = '0;
    put_field(desc, 0, 1, 8'h02);
    put_field(desc, 1, 1, irq_flag ? 5 : 4);
    put_field(desc, 4, 4, tag);
    put_field(desc, 8, 2, 8);
    put_field(desc, 10, 2, outputs);
    put_field(desc, 12, 4, out_stride);
    put_field(desc, 16, 4, 32'h0002_0000);
    put_field(desc, 24, 4, 0);
    put_field(desc, 28, 5, 40'h01_0000_0000);
    put_field(desc, 33, 5, 40'h01_0001_0000);
    put_field(desc, 38, 5, 40'h02_0000_0000);
    put_field(desc, 43, 5, 40'h03_0000_0000);
    put_field(desc, 48, 5, 40'h04_0000_0000);
    put_field(desc, 53, 5, 40'h05_0000_0000);
    return desc;
  endfunction

  function automatic logic [511:0] make_mul(input int unsigned tag, input bit irq_flag,
                                            input bit rescale_flag = 1'b1);
    logic [511:0] desc = '0;
    put_field(desc, 0, 1, 8'h03);
    put_field(desc, 1, 1, (irq_flag ? 1 : 0) + (rescale_flag ? 4 : 0));
    put_field(desc, 4, 4, tag);
    put_field(desc, 24, 4, 32'h0040_0000);
    put_field(desc, 28, 5, 40'h01_0000_0000);
    put_field(desc, 33, 5, 40'h01_0001_0000);
    put_field(desc, 38, 5, 40'h02_0000_0000);
    put_field(desc, 43, 5, 40'h03_0000_0000);
    put_field(desc, 48, 5, 40'h04_0000_0000);
    put_field(desc, 53, 5, 40'h05_0000_0000);
    return desc;
  endfunction

  task automatic setup_ring(input int unsigned size);
    write_ok(RegCtrl, 0);
    write_ok(RegRingBaseLo, RingBase[31:0]);
    write_ok(RegRingBaseHi, 32'(RingBase[39:32]));
    write_ok(RegCplBaseLo, CplBase[31:0]);
    write_ok(RegCplBaseHi, 32'(CplBase[39:32]));
    write_ok(RegRingSize, size);
    ring_size = size;
    sw_tail   = 0;
    for (int index = 0; index < int'(size); index++) begin
      memory[(longint'(CplBase)>>6)+index] = '0;
    end
  endtask

  task automatic put_entry(input logic [511:0] desc, input err_e expected_check);
    memory[(longint'(RingBase)>>6)+sw_tail] = desc;
    entry_tag[sw_tail] = desc[63:32];
    entry_check[sw_tail] = expected_check;
    entry_irq[sw_tail] = desc[8];
    entry_outputs[sw_tail] = output_count(desc);
    for (int index = 0; index < int'(ring_size); index++) begin
      if (index == int'(sw_tail)) memory[(longint'(CplBase)>>6)+index] = '0;
    end
    sw_tail = (sw_tail + 1) % ring_size;
  endtask

  task automatic doorbell();
    write_ok(RegRingTail, sw_tail);
  endtask

  task automatic submit(input int unsigned count, input bit rotsum_mix = 1'b0);
    for (int index = 0; index < int'(count); index++) begin
      logic [511:0] desc;
      desc = (rotsum_mix && index % 2 == 1) ? make_rotsum(
          next_tag, index % 3 == 0, 1 + $urandom % 3) : make_conv(next_tag, index % 3 == 0);
      put_entry(desc, ERR_NONE);
      next_tag++;
    end
    doorbell();
  endtask


  task automatic wait_idle();
    wait_status(StatusBusy, 0);
  endtask


  // Reset values of the register map
  task automatic test_reset_values();
    logic [31:0] data;
    logic [ 1:0] resp;
    read_expect(RegId, 32'h534E_4B46);
    read_expect(RegVersion, 32'h0001_0000);
    read_expect(RegBuild0, {
                8'(DefaultMaxLimbs), 8'(DefaultMaxLogN), 8'(DefaultBanks), 8'(DefaultLanes)});
    read_expect(RegBuild1, {8'h0, 8'(JobQueueDepth), 16'(DefaultBankRows)});
    read_expect(RegCtrl, 0);
    read_expect(RegStatus, 0);
    read_expect(RegRingBaseLo, 0);
    read_expect(RegRingBaseHi, 0);
    read_expect(RegRingSize, 16);
    read_expect(RegRingHead, 0);
    read_expect(RegRingTail, 0);
    read_expect(RegCplIndex, 0);
    read_expect(RegCplBaseLo, 0);
    read_expect(RegCplBaseHi, 0);
    read_expect(RegIrqEnable, 0);
    read_expect(RegIrqStatus, 0);
    for (int index = 0; index < 16; index++) begin
      read_expect(RegPerfCycles + 12'(4 * index), 0);
    end
    reg_read(12'h018, data, resp);
    check(resp == Slverr && data == 0, "unmapped read gives SLVERR and zero");
    reg_read(12'h140, data, resp);
    check(resp == Slverr && data == 0, "read past the counters gives SLVERR");
  endtask

  // Write rules and locks
  task automatic test_register_rules();
    write_refused(RegId, 32'h1);
    write_refused(RegStatus, 32'h1);
    write_refused(RegRingHead, 32'h1);
    write_refused(12'h0F0, 32'h1);
    write_refused(RegIrqEnable, 32'h3, 4'h1);
    read_expect(RegIrqEnable, 0);
    write_ok(RegRingBaseLo, 32'hFFFF_FFFF);
    read_expect(RegRingBaseLo, 32'hFFFF_FFC0);
    write_ok(RegRingBaseHi, 32'hFFFF_FFFF);
    read_expect(RegRingBaseHi, 32'h0000_00FF);
    write_refused(RegRingSize, 0);
    write_refused(RegRingSize, 1);
    write_refused(RegRingSize, 12);
    write_refused(RegRingSize, 65536);
    read_expect(RegRingSize, 16);
    write_ok(RegRingSize, 32768);
    read_expect(RegRingSize, 32768);
    write_ok(RegRingTail, 32767);
    write_refused(RegRingTail, 32768);
    write_ok(RegRingSize, 2);
    read_expect(RegRingTail, 0);
    write_refused(RegRingTail, 2);
    write_ok(RegRingSize, 16);

    // Locked while enabled
    write_ok(RegCtrl, CtrlEnable);
    read_expect(RegCtrl, CtrlEnable);
    write_refused(RegRingBaseLo, 32'h40);
    write_refused(RegRingBaseHi, 32'h1);
    write_refused(RegRingSize, 8);
    write_refused(RegCplBaseLo, 32'h40);
    write_refused(RegCplBaseHi, 32'h1);
    read_expect(RegRingBaseLo, 32'hFFFF_FFC0);
    write_ok(RegCtrl, 0);
    write_ok(RegRingBaseLo, 0);
    write_ok(RegRingBaseHi, 0);
  endtask

  // Plain jobs, interrupts, records and counters
  task automatic test_jobs(input int unsigned count, input int unsigned size);
    err_e failure;
    int unsigned first;
    longint unsigned value;
    setup_ring(size);
    write_ok(RegIrqEnable, 32'h1);
    write_ok(RegCtrl, CtrlEnable | CtrlPerfClear);
    clear_expected_perf();
    first = sw_tail;
    for (int round = 0; round < int'(count); round += 5) begin
      submit((size > 5) ? 5 : size - 1, 1'b1);
      wait_idle();
    end
    check_records(first, sw_tail, 1'b0, failure);
    check(failure == ERR_NONE, "no failures in plain jobs");
    read_expect(RegRingHead, sw_tail);
    read_expect(RegCplIndex, sw_tail);
    read_expect(RegIrqStatus, 32'h1);
    check(irq == 1'b1, "done interrupt raised");
    write_ok(RegIrqStatus, 32'h1);
    read_expect(RegIrqStatus, 0);
    repeat (2) @(posedge clk);
    check(irq == 1'b0, "interrupt line falls after clear");
    read_counter(RegPerfCycles, value);
    check(value == expect_cycles, $sformatf("cycle counter %0d, expected %0d", value, expect_cycles
          ));
    read_counter(RegPerfRdBeats, value);
    check(value == expect_rd_beats, "read beat counter");
    read_counter(RegPerfNttOff, value);
    check(value == expect_ntt_off, "NTT gated counter");
    read_counter(RegPerfDeadBanks, value);
    check(value == expect_dead, "dead bank counter");
    read_counter(RegPerfAwakeBanks, value);
    check(value == expect_awake, "awake bank counter");
    @(posedge clk);
    check(!pwr.cmd_active, "command unit inactive once idle with no interrupt pending");
    write_ok(RegCtrl, CtrlEnable | CtrlPerfClear);
    read_counter(RegPerfCycles, value);
    check(value == 0, "counters cleared");
  endtask

  // A full queue while the sequencer takes nothing
  task automatic test_full_queue();
    err_e failure;
    int unsigned first;
    setup_ring(64);
    seq_hold = 1'b1;
    write_ok(RegCtrl, CtrlEnable);
    first = sw_tail;
    submit(40);
    repeat (400) @(posedge clk);
    read_expect(RegStatus, 32'(JobQueueDepth) << 8, 32'h1F00);
    read_expect(RegRingHead, JobQueueDepth + 1);
    seq_hold = 1'b0;
    wait_idle();
    check_records(first, sw_tail, 1'b0, failure);
    check(failure == ERR_NONE, "no failures after a full queue");
    read_expect(RegRingHead, sw_tail);
  endtask

  // Failures: checks, sequencer codes, fetch and record errors, abort
  task automatic run_failure(input logic [511:0] bad, input err_e check_code,
                             input err_e seq_result, input bit drop_rest);
    err_e failure;
    int unsigned first;
    logic [31:0] head;
    logic [511:0] desc;
    int unsigned bad_tag;
    first = sw_tail;
    desc = make_conv(next_tag, 1'b0);
    seq_delay[next_tag] = 60;
    put_entry(desc, ERR_NONE);
    next_tag++;
    bad[63:32] = next_tag;
    bad_tag = next_tag;
    if (seq_result != ERR_NONE) seq_code[next_tag] = seq_result;
    put_entry(bad, check_code);
    next_tag++;
    for (int index = 0; index < 4; index++) begin
      put_entry(make_conv(next_tag, 1'b0), ERR_NONE);
      next_tag++;
    end
    doorbell();
    wait_status(StatusHalted | StatusBusy, StatusHalted);
    read_reg(RegRingHead, head);
    check_records(first, head, 1'b0, failure);
    check(failure == ((check_code != ERR_NONE) ? check_code : seq_result), $sformatf(
          "first failure %0d", failure));
    read_expect(RegStatus, {12'h0, 4'(failure), 16'h0004}, 32'h000F_0007);
    read_expect(RegCplIndex, head);
    read_expect(RegIrqStatus, 32'h2, 32'h2);
    check(irq == 1'b1, "error interrupt raised");
    write_ok(RegIrqStatus, 32'h2);
    if (drop_rest) begin
      write_ok(RegRingTail, head);
      sw_tail = head;
    end
    write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    read_expect(RegStatus, 0, 32'h000F_0004);
    wait_idle();
    check_records(head, sw_tail, 1'b0, failure);
    check(failure == ERR_NONE, "jobs after the clear run");
    read_expect(RegRingHead, sw_tail);
  endtask

  task automatic test_failures();
    logic [511:0] bad;
    setup_ring(32);
    write_ok(RegIrqEnable, 32'h3);
    write_ok(RegCtrl, CtrlEnable);

    bad = make_conv(0, 0);
    bad[7:0] = 8'h03;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_conv(0, 0);
    bad[15:8] = 8'h04;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b1);
    bad = make_conv(0, 0);
    bad[23:16] = 8'h01;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_conv(0, 0);
    bad[79:64] = 16'd12;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_conv(0, 0);
    bad[151:144] = 8'd4;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b1);
    bad = make_conv(0, 0);
    bad[159:152] = 8'd3;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_conv(0, 0);
    bad[79:64] = 16'(1 << (DefaultMaxLogN - 1));
    bad[95:80] = 16'd2;
    bad[111:96] = 16'd1;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_conv(0, 0);
    bad[15:8] = 8'h02;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_conv(0, 0);
    bad[143:128] = 16'd8;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_conv(0, 0);
    bad[79:64] = 16'd1;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_conv(0, 0);
    bad[311:304] = 8'h20;
    run_failure(bad, ERR_ALIGN, ERR_NONE, 1'b0);
    bad = make_conv(0, 0);
    bad[199:192] = 8'h64;
    run_failure(bad, ERR_ALIGN, ERR_NONE, 1'b1);
    bad = make_conv(0, 0);
    bad[311:304] = 8'h20;
    bad[7:0] = 8'h7F;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_rotsum(0, 0);
    bad[79:64] = 16'd0;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_rotsum(0, 0);
    bad[79:64] = 16'd65;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_rotsum(0, 0);
    bad[471:464] = 8'h40;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);
    bad = make_rotsum(0, 0);
    bad[135:128] = 8'h44;
    run_failure(bad, ERR_ALIGN, ERR_NONE, 1'b0);
    bad = make_rotsum(0, 0);
    bad[511:504] = 8'h01;
    run_failure(bad, ERR_DESC, ERR_NONE, 1'b0);

    // Legal corners that must pass
    bad = make_conv(0, 0);
    bad[15:8] = 8'h02;
    bad[127:112] = 16'd16;
    run_failure(bad, ERR_NONE, ERR_KEYDIR, 1'b0);
    bad = make_conv(0, 0);
    bad[143:128] = 16'd4;
    run_failure(bad, ERR_NONE, ERR_LEVEL, 1'b1);
    bad = make_rotsum(0, 0);
    bad[95:80] = 16'd64;
    bad[79:64] = 16'd64;
    run_failure(bad, ERR_NONE, ERR_CAPACITY, 1'b0);
    bad = make_conv(0, 0);
    run_failure(bad, ERR_NONE, ERR_AXI_RD, 1'b0);
  endtask

  // MUL descriptors: only IRQ and RESCALE, every geometry byte reserved, no mask
  task automatic test_mul();
    err_e failure;
    int unsigned first;
    int unsigned taken;
    logic [511:0] desc;
    setup_ring(32);
    write_ok(RegIrqEnable, 32'h3);
    write_ok(RegCtrl, CtrlEnable);

    // Legal ones, each with one header at ct_out: both flags, neither, a square, output over A
    first = sw_tail;
    taken = headers_written;
    put_entry(make_mul(next_tag, 1'b1), ERR_NONE);
    next_tag++;
    put_entry(make_mul(next_tag, 1'b0, 1'b0), ERR_NONE);
    next_tag++;
    desc = make_mul(next_tag, 1'b0);
    put_field(desc, 48, 5, 40'h02_0000_0000);
    put_entry(desc, ERR_NONE);
    next_tag++;
    desc = make_mul(next_tag, 1'b1);
    put_field(desc, 43, 5, 40'h02_0000_0000);
    put_entry(desc, ERR_NONE);
    next_tag++;
    doorbell();
    wait_idle();
    check_records(first, sw_tail, 1'b0, failure);
    check(failure == ERR_NONE, "legal MUL jobs succeed");
    check(headers_written - taken == 4, $sformatf(
          "four MUL jobs wrote %0d headers", headers_written - taken));

    // Flags of other opcodes and unknown flag bits
    desc = make_mul(0, 1'b1);
    desc[15:8] = 8'h07;
    run_failure(desc, ERR_DESC, ERR_NONE, 1'b0);
    desc = make_mul(0, 1'b0);
    desc[15:8] = 8'h08;
    run_failure(desc, ERR_DESC, ERR_NONE, 1'b0);
    desc = make_mul(0, 1'b0);
    desc[15:8] = 8'h84;
    run_failure(desc, ERR_DESC, ERR_NONE, 1'b1);

    // Each geometry byte alone, with a value that a ROTSUM or CONV would take
    for (int index = 8; index < 24; index++) begin
      desc = make_mul(0, 1'b0);
      put_field(desc, index, 1, (index % 2 == 0) ? 8'h01 : 8'h40);
      run_failure(desc, ERR_DESC, ERR_NONE, index % 5 == 0);
    end

    // Mask, reserved bytes, and DESC ahead of ALIGN
    desc = make_mul(0, 1'b0);
    put_field(desc, 58, 5, 40'h06_0000_0000);
    run_failure(desc, ERR_DESC, ERR_NONE, 1'b0);
    desc = make_mul(0, 1'b0);
    put_field(desc, 62, 1, 8'h80);
    run_failure(desc, ERR_DESC, ERR_NONE, 1'b0);
    desc = make_mul(0, 1'b0);
    put_field(desc, 3, 1, 8'h01);
    run_failure(desc, ERR_DESC, ERR_NONE, 1'b0);
    desc = make_mul(0, 1'b0);
    put_field(desc, 63, 1, 8'h01);
    run_failure(desc, ERR_DESC, ERR_NONE, 1'b0);
    desc = make_mul(0, 1'b0);
    put_field(desc, 12, 1, 8'h04);
    put_field(desc, 48, 1, 8'h04);
    run_failure(desc, ERR_DESC, ERR_NONE, 1'b0);

    // Every address field and ws_size is judged by ALIGN, ct_b included
    desc = make_mul(0, 1'b0);
    put_field(desc, 48, 1, 8'h08);
    run_failure(desc, ERR_ALIGN, ERR_NONE, 1'b0);
    desc = make_mul(0, 1'b1);
    put_field(desc, 38, 1, 8'h01);
    run_failure(desc, ERR_ALIGN, ERR_NONE, 1'b1);
    desc = make_mul(0, 1'b0);
    put_field(desc, 24, 1, 8'h20);
    run_failure(desc, ERR_ALIGN, ERR_NONE, 1'b0);

    // Codes of the sequencer pass through
    run_failure(make_mul(0, 1'b0), ERR_NONE, ERR_LEVEL, 1'b0);
    run_failure(make_mul(0, 1'b0, 1'b0), ERR_NONE, ERR_KEYDIR, 1'b0);
    run_failure(make_mul(0, 1'b1), ERR_NONE, ERR_CAPACITY, 1'b1);
  endtask

  // Abort of a running job with a queue behind it, and abort while idle
  task automatic test_abort();
    err_e failure;
    int unsigned first;
    logic [31:0] head;
    setup_ring(16);
    write_ok(RegIrqEnable, 32'h2);
    write_ok(RegCtrl, CtrlEnable);
    first = sw_tail;
    seq_delay[next_tag] = 3000;
    submit(8);
    wait_status(StatusRunning, StatusRunning);
    repeat (100) @(posedge clk);
    write_ok(RegCtrl, CtrlEnable | CtrlAbort);
    wait_status(StatusHalted | StatusBusy, StatusHalted);
    read_reg(RegRingHead, head);
    check_records(first, head, 1'b0, failure);
    check(failure == ERR_ABORT, "running job aborted");
    read_expect(RegStatus, {12'h0, 4'(ERR_ABORT), 16'h0004}, 32'h000F_0007);
    write_ok(RegIrqStatus, 32'h2);
    write_ok(RegRingTail, head);
    sw_tail = head;
    write_ok(RegCtrl, CtrlEnable | CtrlAbort);
    read_expect(RegStatus, {12'h0, 4'(ERR_ABORT), 16'h0004}, 32'h000F_0007);
    write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    read_expect(RegStatus, 0, 32'h000F_0004);

    // Abort with nothing running still posts ABORT
    write_ok(RegCtrl, CtrlEnable | CtrlAbort);
    wait_status(StatusHalted | StatusBusy, StatusHalted);
    read_expect(RegStatus, {12'h0, 4'(ERR_ABORT), 16'h0004}, 32'h000F_0007);
    read_expect(RegCplIndex, head);
    write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    write_ok(RegIrqStatus, 32'h2);

    // Abort while the sequencer has not yet taken the job: it starts, then stops
    write_ok(RegIrqStatus, 32'h2);
    first = sw_tail;
    seq_hold = 1'b1;
    submit(3);
    repeat (60) @(posedge clk);
    check(job.valid, "job offered to a stalled sequencer");
    write_ok(RegCtrl, CtrlEnable | CtrlAbort);
    repeat (20) @(posedge clk);
    seq_hold = 1'b0;
    wait_status(StatusHalted | StatusBusy, StatusHalted);
    read_reg(RegRingHead, head);
    check_records(first, head, 1'b0, failure);
    check(failure == ERR_ABORT, "offered job aborted once taken");
    write_ok(RegIrqStatus, 32'h2);
    write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    wait_idle();

    // A clear with no error posted does nothing
    write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    read_expect(RegStatus, 0);
  endtask

  // Fetch and record write errors
  task automatic test_bus_errors();
    err_e failure;
    int unsigned first;
    logic [31:0] head;
    setup_ring(16);
    write_ok(RegIrqEnable, 32'h2);
    write_ok(RegCtrl, CtrlEnable);

    // Entry 3 of six fails to read
    first = sw_tail;
    read_fail[(longint'(RingBase)>>6)+3] = 1'b1;
    seq_delay[next_tag] = 40;
    submit(6);
    wait_status(StatusHalted | StatusBusy, StatusHalted);
    read_reg(RegRingHead, head);
    check(head <= 3, "ring head stops at or before the failed entry");
    check_records(first, head, 1'b1, failure);
    read_expect(RegStatus, {12'h0, 4'(ERR_AXI_RD), 16'h0004}, 32'h000F_0007);
    read_fail.delete();
    write_ok(RegIrqStatus, 32'h2);
    write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    wait_idle();
    check_records(head, sw_tail, 1'b0, failure);
    check(failure == ERR_NONE, "entries fetched again after the clear");

    // The record of entry 8 is lost
    first = sw_tail;
    write_fail[(longint'(CplBase)>>6)+8] = 1'b1;
    seq_delay[next_tag] = 40;
    submit(5);
    wait_status(StatusHalted | StatusBusy, StatusHalted);
    read_expect(RegStatus, {12'h0, 4'(ERR_AXI_WR), 16'h0004}, 32'h000F_0007);
    read_reg(RegRingHead, head);
    check(mem_read(CplBase + 40'(64 * 8)) == '0, "failed record not in memory");
    check_records(9, head, 1'b1, failure);
    check(failure == ERR_CANCELLED || head == 9, "jobs behind a lost record are cancelled");
    write_fail.delete();
    write_ok(RegIrqStatus, 32'h2);
    write_ok(RegRingTail, head);
    sw_tail = head;
    write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    wait_idle();
  endtask

  // A record write that fails still completes the job for IRQ_STATUS.DONE,
  // which follows the IRQ flag of the job alone
  task automatic test_lost_record_irq();
    int unsigned entry;
    setup_ring(4);
    write_ok(RegIrqEnable, 32'h3);
    write_ok(RegIrqStatus, 32'h3);
    write_ok(RegCtrl, CtrlEnable);

    for (int flag = 1; flag >= 0; flag--) begin
      entry = sw_tail;
      write_fail[(longint'(CplBase)>>6)+entry] = 1'b1;
      put_entry(make_conv(next_tag, flag == 1), ERR_NONE);
      next_tag++;
      doorbell();
      wait_status(StatusHalted | StatusBusy, StatusHalted);
      read_expect(RegStatus, {12'h0, 4'(ERR_AXI_WR), 16'h0004}, 32'h000F_0007);
      read_expect(RegIrqStatus, (flag == 1) ? 32'h3 : 32'h2);
      check(irq == 1'b1, "interrupt raised for a lost record");
      write_fail.delete();
      write_ok(RegIrqStatus, 32'h3);
      write_ok(RegCtrl, CtrlEnable | CtrlClearError);
      wait_idle();
      read_expect(RegIrqStatus, 0);
    end
  endtask

  // Output headers: ROTSUM with one, three and 64 outputs, CONV, none for a
  // failed job, a header write that fails, and an abort between the headers
  task automatic test_headers();
    err_e failure;
    int unsigned first;
    int unsigned taken;
    logic [31:0] head;
    logic [511:0] desc;
    setup_ring(16);
    write_ok(RegIrqEnable, 32'h2);
    write_ok(RegCtrl, CtrlEnable);

    // Slow responses and a ready port, so headers overlap
    ready_percent = 100;
    max_latency = 30;
    most_headers_in_flight = 0;
    first = sw_tail;
    put_entry(make_rotsum(next_tag, 1'b0, 1), ERR_NONE);
    next_tag++;
    put_entry(make_rotsum(next_tag, 1'b0, 3), ERR_NONE);
    next_tag++;
    put_entry(make_rotsum(next_tag, 1'b0, 3, 32'h0000_0040), ERR_NONE);
    next_tag++;
    put_entry(make_rotsum(next_tag, 1'b0, 3, 32'hFFFF_FFC0), ERR_NONE);
    next_tag++;
    put_entry(make_conv(next_tag, 1'b0), ERR_NONE);
    next_tag++;
    put_entry(make_rotsum(next_tag, 1'b0, 64, 32'h0000_0080), ERR_NONE);
    next_tag++;
    doorbell();
    wait_idle();
    check_records(first, sw_tail, 1'b0, failure);
    check(failure == ERR_NONE, "jobs with headers succeed");
    check(most_headers_in_flight > 1, $sformatf(
          "header writes overlap (%0d at most)", most_headers_in_flight));
    ready_percent = 70;
    max_latency = 12;

    // A failed ROTSUM writes no header
    desc = make_rotsum(0, 1'b0, 3);
    run_failure(desc, ERR_NONE, ERR_KEYDIR, 1'b0);

    // The second of three headers fails
    first = sw_tail;
    desc  = make_rotsum(next_tag, 1'b0, 3, 32'h0000_0100);
    put_field(desc, 43, 5, 40'h08_0000_0000);
    write_fail[longint'(40'h08_0000_0100)>>6] = 1'b1;
    put_entry(desc, ERR_NONE);
    next_tag++;
    submit(3);
    wait_status(StatusHalted | StatusBusy, StatusHalted);
    read_reg(RegRingHead, head);
    check_records(first, head, 1'b0, failure);
    check(failure == ERR_AXI_WR, "a failed header write ends the job with AXI_WR");
    read_expect(RegStatus, {12'h0, 4'(ERR_AXI_WR), 16'h0004}, 32'h000F_0007);
    read_expect(RegCplIndex, head);
    write_fail.delete();
    write_ok(RegIrqStatus, 32'h2);
    write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    wait_idle();
    check_records(head, sw_tail, 1'b0, failure);
    check(failure == ERR_NONE, "jobs after a failed header run");

    // The first of 64 headers fails while later ones are in flight. The case
    // is repeated until an offer has been waiting when the failure arrived.
    ready_percent = 30;
    max_latency = 30;
    failures_with_offer = 0;
    for (int round = 0; round < 8 && failures_with_offer == 0; round++) begin
      first = sw_tail;
      taken = headers_written;
      desc  = make_rotsum(next_tag, 1'b0, 64, 32'h0000_0100);
      put_field(desc, 43, 5, 40'h09_0000_0000);
      write_fail[longint'(40'h09_0000_0000)>>6] = 1'b1;
      put_entry(desc, ERR_NONE);
      next_tag++;
      doorbell();
      wait_status(StatusHalted | StatusBusy, StatusHalted);
      read_reg(RegRingHead, head);
      check_records(first, head, 1'b0, failure);
      check(failure == ERR_AXI_WR, "a failed first header ends the job with AXI_WR");
      check(headers_written - taken < 64, "headers stop after a failed one");
      write_fail.delete();
      write_ok(RegIrqStatus, 32'h2);
      write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    end
    check(failures_with_offer > 0, "a header failed while the next one was offered");
    ready_percent = 70;
    max_latency = 12;

    // An abort between the headers leaves the job its own result
    hold_headers = 1'b1;
    first = sw_tail;
    taken = headers_written;
    put_entry(make_rotsum(next_tag, 1'b0, 3), ERR_NONE);
    next_tag++;
    submit(2);
    while (headers_written == taken) @(posedge clk);
    write_ok(RegCtrl, CtrlEnable | CtrlAbort);
    hold_headers = 1'b0;
    wait_status(StatusHalted | StatusBusy, StatusHalted);
    read_reg(RegRingHead, head);
    check_records(first, head, 1'b1, failure);
    desc = mem_read(CplBase + 40'(64 * first));
    check(desc[39:32] == 8'(ERR_NONE), "a job aborted between its headers keeps its success");
    read_expect(RegStatus, {12'h0, 4'(ERR_ABORT), 16'h0004}, 32'h000F_0007);
    write_ok(RegIrqStatus, 32'h2);
    write_ok(RegRingTail, head);
    sw_tail = head;
    write_ok(RegCtrl, CtrlEnable | CtrlClearError);
    wait_idle();
  endtask

  // Ring wrap with small rings and bursts that must stop at the wrap
  logic [39:0] ring_end;
  always @(posedge clk) begin
    if (rst_n && ring_rd.req_valid && ring_rd.req_ready) begin
      check(ring_rd.req_beats >= 1 && ring_rd.req_beats <= 16, "burst length 1 to 16");
      check(ring_rd.req_addr[5:0] == 0, "fetch address aligned");
      check(
          ring_rd.req_addr >= RingBase &&
            ring_rd.req_addr + 40'(64 * ring_rd.req_beats) <= RingBase + 40'(64 * ring_size),
          "burst stays inside the ring");
    end
  end

  task automatic test_wrap();
    err_e failure;
    int unsigned first;
    foreach (seq_delay[tag]) seq_delay.delete(tag);
    for (int size = 2; size <= 8; size *= 2) begin
      setup_ring(size);
      write_ok(RegCtrl, CtrlEnable);
      for (int round = 0; round < 6; round++) begin
        first = sw_tail;
        submit(1 + $urandom % (size - 1));
        wait_idle();
        check_records(first, sw_tail, 1'b0, failure);
        check(failure == ERR_NONE, "no failures in the wrap test");
      end
      read_expect(RegRingHead, sw_tail);
    end
  endtask

  // A clear of IRQ_STATUS.DONE swept across the completion that sets it. The
  // register write takes a random number of cycles, so the sweep repeats, up
  // to four times, until a clear has met a completion.
  int unsigned clear_meets_done = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_regs.done_event && dut.u_regs.irq_clear[0]) clear_meets_done++;
  end

  task automatic test_irq_meet();
    int unsigned taken;
    setup_ring(16);
    write_ok(RegIrqEnable, 32'h1);
    write_ok(RegCtrl, CtrlEnable);
    for (int delay = 0; delay < 96 && (delay < 24 || clear_meets_done == 0); delay++) begin
      hold_records = 1'b1;
      taken = records_written;
      put_entry(make_conv(next_tag, 1'b1), ERR_NONE);
      next_tag++;
      doorbell();
      while (records_written == taken) @(posedge clk);
      repeat (max_latency + 2) @(posedge clk);
      fork
        write_ok(RegIrqStatus, 32'h1);
        begin
          repeat ((delay % 24) / 4) @(posedge clk);
          hold_records = 1'b0;
        end
      join
      wait_idle();
      write_ok(RegIrqStatus, 32'h1);
    end
    check(clear_meets_done > 0, $sformatf("a clear met a completion (%0d times)", clear_meets_done
          ));
  endtask

  // Quiescent: the register port and job start wait
  task automatic test_quiescent();
    logic [31:0] data;
    logic [ 1:0] resp;
    setup_ring(8);
    write_ok(RegCtrl, CtrlEnable);
    @(posedge clk);
    pwr.quiescent <= 1'b1;
    @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= RegId;
    repeat (20) begin
      @(posedge clk);
      check(!arready && !awready, "register port holds while quiescent");
    end
    pwr.quiescent <= 1'b0;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    check(rdata == 32'h534E_4B46, "held read completes after quiescence");
    rready <= 1'b0;
    submit(2);
    wait_idle();
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_in_traffic();
    setup_ring(16);
    write_ok(RegCtrl, CtrlEnable);
    seq_delay[next_tag] = 200;
    submit(10);
    repeat (150) @(posedge clk);
    rst_n   <= 1'b0;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    arvalid <= 1'b1;
    awaddr  <= RegCtrl;
    araddr  <= RegId;
    wdata   <= 0;
    wstrb   <= 4'hF;
    repeat (8) begin
      @(posedge clk);
      check(!awready && !wready && !arready, "no transfer accepted in reset");
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    rst_n   <= 1'b1;
    @(posedge clk);
    check(arready, "read accepted in the first cycle after reset");
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    check(rdata == 32'h534E_4B46, "first read after reset returns the ID");
    rready <= 1'b0;
    test_reset_values();
    started.delete();
  endtask

  // Engine reset from the current clock edge. Quiescent follows the power
  // controller through Q_EXIT, high from the first reset cycle to the second
  // cycle after the release.
  task automatic engine_reset(input int unsigned length);
    rst_n <= 1'b0;
    pwr.quiescent <= 1'b1;
    repeat (length) begin
      @(negedge clk);
      check(!bvalid && !rvalid, "no response offered in reset");
      check(!awready && !wready && !arready, "no transfer accepted in reset");
      @(posedge clk);
    end
    rst_n <= 1'b1;
    fork
      begin
        repeat (2) @(posedge clk);
        pwr.quiescent <= 1'b0;
      end
    join_none
  endtask

  task automatic expect_one_bresp(input logic [1:0] expected, input string what);
    int unsigned waited = 0;
    bready <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!bvalid && waited < 2000);
    check(bvalid && bresp == expected, $sformatf(
          "%s answered with %0d (BVALID %0b, BRESP %0d)", what, expected, bvalid, bresp));
    bready <= 1'b0;
    repeat (16) begin
      @(posedge clk);
      check(!bvalid, $sformatf("%s answered once", what));
    end
  endtask

  task automatic expect_one_rresp(input logic [31:0] expected, input string what);
    int unsigned waited = 0;
    rready <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!rvalid && waited < 2000);
    check(rvalid && rresp == Okay && rdata == expected, $sformatf(
          "%s returned 0x%08h, expected 0x%08h (RVALID %0b)", what, rdata, expected, rvalid));
    rready <= 1'b0;
    repeat (16) begin
      @(posedge clk);
      check(!rvalid, $sformatf("%s answered once", what));
    end
  endtask

  // WREADY depends on no input. With the clock held between two edges we
  // toggle AWVALID alone, first with no address held and then with one held.
  task automatic test_wready_path();
    logic wready_seen;
    @(negedge clk);
    awaddr = RegIrqEnable;
    wvalid = 1'b1;
    wdata = 32'h1;
    wstrb = 4'hF;
    wready_seen = wready;
    check(!wready_seen, "no write data taken without a held address");
    for (int step = 0; step < 4; step++) begin
      awvalid = !awvalid;
      #1;
      check(wready === wready_seen, "WREADY does not follow AWVALID with no address held");
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;

    @(posedge clk);
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    @(negedge clk);
    wready_seen = wready;
    check(wready_seen, "write data taken in the cycle after its address");
    for (int step = 0; step < 4; step++) begin
      awvalid = !awvalid;
      #1;
      check(wready === wready_seen, "WREADY does not follow AWVALID with an address held");
    end
    awvalid = 1'b0;
    wvalid  = 1'b1;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
    expect_one_bresp(Okay, "write with its data after the address");
    read_expect(RegIrqEnable, 32'h1);
  endtask

  // Write address taken, data not yet offered, then an engine reset. The
  // data is taken after Q_EXIT, and the write is refused and changes nothing.
  task automatic test_reset_write_address();
    int unsigned waited = 0;
    write_ok(RegIrqEnable, 32'h0);
    awvalid <= 1'b1;
    awaddr  <= RegIrqEnable;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    engine_reset(8 + $urandom % 24);
    wvalid <= 1'b1;
    wdata  <= 32'h3;
    wstrb  <= 4'hF;
    bready <= 1'b1;
    do begin
      @(posedge clk);
      check(!(wready && pwr.quiescent), "write data waits until the engine leaves Q_EXIT");
      waited++;
    end while (!wready && waited < 2000);
    check(wready, "write data taken after the reset");
    wvalid <= 1'b0;
    expect_one_bresp(Slverr, "write whose address was taken before the reset");
    read_expect(RegIrqEnable, 32'h0);
  endtask

  // Address and data both taken, then an engine reset before the write, which
  // is refused and changes nothing
  task automatic test_reset_write_data();
    write_ok(RegIrqEnable, 32'h0);
    awvalid <= 1'b1;
    awaddr  <= RegIrqEnable;
    wvalid  <= 1'b1;
    wdata   <= 32'h2;
    wstrb   <= 4'hF;
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    engine_reset(8 + $urandom % 24);
    expect_one_bresp(Slverr, "write whose data was taken before the reset");
    read_expect(RegIrqEnable, 32'h0);
  endtask

  // A write response owed at the reset is offered again from the first cycle
  // after it with its code. The write itself was undone by the reset.
  task automatic test_reset_write_response(input logic [3:0] strobe, input logic [1:0] expected);
    awvalid <= 1'b1;
    awaddr  <= RegIrqEnable;
    wvalid  <= 1'b1;
    wdata   <= 32'h3;
    wstrb   <= strobe;
    bready  <= 1'b0;
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!bvalid);
    engine_reset(8 + $urandom % 24);
    @(negedge clk);
    check(bvalid && bresp == expected,
          "owed write response offered in the first cycle after reset");
    expect_one_bresp(expected, "write response owed at the reset");
    read_expect(RegIrqEnable, 32'h0);
  endtask

  // A read response owed at the reset is offered again, data unchanged
  task automatic test_reset_read_response();
    arvalid <= 1'b1;
    araddr  <= RegId;
    rready  <= 1'b0;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    do @(posedge clk); while (!rvalid);
    engine_reset(8 + $urandom % 24);
    @(negedge clk);
    check(rvalid && rresp == Okay && rdata == 32'h534E_4B46,
          "owed read response offered in the first cycle after reset");
    expect_one_rresp(32'h534E_4B46, "read of ID owed at the reset");
  endtask

  // A read address held at the reset is read in the first cycle after it, on
  // the reset registers, and answered in the second
  task automatic test_reset_read_address();
    write_ok(RegIrqEnable, 32'h3);
    arvalid <= 1'b1;
    araddr  <= RegIrqEnable;
    rready  <= 1'b0;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    engine_reset(8 + $urandom % 24);
    @(negedge clk);
    check(!rvalid, "held read not yet answered in the first cycle after reset");
    @(negedge clk);
    check(rvalid && rdata == 32'h0,
          "held read answered from the reset registers in the second cycle");
    expect_one_rresp(32'h0, "read of IRQ_ENABLE held at the reset");
  endtask

  task automatic test_port_reset();
    test_reset_write_address();
    test_reset_write_data();
    test_reset_write_response(4'hF, Okay);
    test_reset_write_response(4'h3, Slverr);
    test_reset_read_response();
    test_reset_read_address();
    test_reset_values();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    pwr.quiescent = 1'b0;

    // Power-on reset must be a cold one, or the register port keeps the
    // unknown record it started with
    repeat (ColdResetCycles + 8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_reset_values();
    test_register_rules();
    test_jobs(20, 16);
    test_wrap();
    test_full_queue();
    test_failures();
    test_abort();
    test_bus_errors();
    test_lost_record_irq();
    test_headers();
    test_quiescent();
    test_irq_meet();
    ready_percent = 30;
    max_latency   = 40;
    test_jobs(15, 8);
    ready_percent = 100;
    max_latency   = 2;
    test_jobs(15, 4);
    ready_percent = 70;
    max_latency   = 12;
    test_reset_in_traffic();
    test_wready_path();
    test_port_reset();
    test_mul();

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d of %0d checks)", errors, checks);
      $fatal(1, "unit test of the command unit failed");
    end
    $finish;
  end

  // Simulated-time watchdog
  initial begin
    #(64'd10 * WatchdogCycles);
    $display("TEST FAILED: simulated-time watchdog expired after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
