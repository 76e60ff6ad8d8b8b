// Unit test of the command unit's register file, with counters and status driven from here
module tb_regs;
  import snk_pkg::*;

  localparam int unsigned RingIdxW = 15;
  localparam int unsigned NumCounters = 8;
  localparam int unsigned CounterW = 64;
  localparam int unsigned RandomReads = 3000;
  localparam longint unsigned WatchdogCycles = 200_000;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegBuild0 = 12'h008;
  localparam logic [11:0] RegBuild1 = 12'h00C;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegRingBaseLo = 12'h020;
  localparam logic [11:0] RegRingBaseHi = 12'h024;
  localparam logic [11:0] RegRingHead = 12'h02C;
  localparam logic [11:0] RegCplIndex = 12'h034;
  localparam logic [11:0] RegIrqStatus = 12'h044;
  localparam logic [11:0] RegPerfBase = 12'h100;
  localparam logic [11:0] RegPerfEnd = 12'h140;

  localparam logic [31:0] IdValue = 32'h534E_4B46;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] Build0Value = {
    8'(DefaultMaxLimbs), 8'(DefaultMaxLogN), 8'(DefaultBanks), 8'(DefaultLanes)
  };
  localparam logic [31:0] Build1Value = {8'h00, 8'(JobQueueDepth), 16'(DefaultBankRows)};
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  // Addresses that no register holds
  localparam int unsigned NumUnmapped = 5;
  localparam logic [11:0] Unmapped[NumUnmapped] = '{12'h018, 12'h048, 12'h0FC, 12'h140, 12'hFFC};

  logic clk;
  logic rst_n;

  // Register port
  logic awvalid;
  logic awready;
  logic [11:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [11:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  // Unit side
  logic quiescent;
  logic port_busy;
  logic enable;
  logic abort_req;
  logic clear_error_req;
  logic perf_clear;
  logic ring_reset;
  logic [AxiAddrW-1:6] ring_base;
  logic [RingIdxW-1:0] ring_mask;
  logic [RingIdxW-1:0] ring_tail;
  logic [AxiAddrW-1:6] cpl_base;
  logic status_busy;
  logic status_running;
  logic status_halted;
  logic [4:0] status_queue_level;
  err_e status_error;
  logic [RingIdxW-1:0] ring_head;
  logic [RingIdxW-1:0] cpl_index;
  logic done_event;
  logic error_event;
  logic irq_pending;
  logic irq;
  logic [NumCounters-1:0][CounterW-1:0] counters;
  logic [NumCounters-1:0] counter_carry;

  snk_cmd_regs #(
      .LANES(DefaultLanes),
      .BANKS(DefaultBanks),
      .BANK_ROWS(DefaultBankRows),
      .MAX_LOG_N(DefaultMaxLogN),
      .MAX_LIMBS(DefaultMaxLimbs),
      .RING_IDX_W(RingIdxW),
      .COUNTER_W(CounterW),
      .NUM_COUNTERS(NumCounters)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_awaddr     (awaddr),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_bresp      (bresp),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_araddr     (araddr),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .quiescent         (quiescent),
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
      .status_halted     (status_halted),
      .status_queue_level(status_queue_level),
      .status_error      (status_error),
      .ring_head         (ring_head),
      .cpl_index         (cpl_index),
      .done_event        (done_event),
      .error_event       (error_event),
      .irq_pending       (irq_pending),
      .irq               (irq),
      .counters          (counters),
      .counter_carry     (counter_carry)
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
      if (errors < 30) $display("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // Counter and status stimulus
  bit random_inputs = 1'b0;

  function automatic logic [CounterW-1:0] random_counter();
    logic [31:0] high;
    case ($urandom % 8)
      0: high = '1;
      1: high = 32'h0000_0001;
      default: high = $urandom;
    endcase
    return {high, 32'($urandom)};
  endfunction

  // Runs until random_inputs is cleared. It is started from the test process, so
  // that the inputs keep one driving process, which Verilator wants.
  task automatic drive_random_inputs();
    while (random_inputs) begin
      @(posedge clk);
      for (int i = 0; i < NumCounters; i++) begin
        if ($urandom % 4 == 0) begin
          counters[i] <= random_counter();
          counter_carry[i] <= $urandom % 3 == 0;
        end
      end
      if ($urandom % 8 == 0) begin
        logic halted;
        halted = 1'($urandom % 2);
        status_busy <= 1'($urandom % 2);
        status_running <= 1'($urandom % 2);
        status_halted <= halted;
        status_queue_level <= 5'($urandom % (JobQueueDepth + 1));
        status_error <= halted ? err_e'(1 + $urandom % 10) : ERR_NONE;
        ring_head <= RingIdxW'($urandom);
        cpl_index <= RingIdxW'($urandom);
      end
    end
  endtask

  // Read model. The port reads a register in the cycle after it takes the read
  // address and offers the response in the cycle after that. A low-word read loads
  // the shared holding register with the high word plus its owed carry in that cycle.
  typedef struct packed {
    logic        checked;
    logic [11:0] address;
    logic [31:0] data;
    logic [1:0]  resp;
  } response_t;

  response_t expected_reads[$];
  logic [31:0] holding_model;
  int unsigned last_low_counter;
  bit read_taken;
  logic [11:0] read_address;
  longint unsigned read_offer_cycle;
  int unsigned low_reads;
  int unsigned high_reads;
  int unsigned moved_high_reads;
  int unsigned reads_checked;

  function automatic logic [31:0] live_high(input int unsigned index);
    return counters[index][CounterW-1:32] + 32'(counter_carry[index]);
  endfunction

  function automatic logic [31:0] status_word();
    logic [3:0] error_code;
    error_code = status_halted ? 4'(status_error) : 4'h0;
    return {
      12'h000,
      error_code,
      3'h0,
      status_queue_level,
      4'h0,
      quiescent,
      status_halted,
      status_running,
      status_busy
    };
  endfunction

  // The writable registers are left to the directed tests, which check them on their own
  function automatic bit mapped(input logic [11:0] word);
    return word <= RegStatus || (word >= RegRingBaseLo && word <= RegIrqStatus) ||
        (word >= RegPerfBase && word < RegPerfEnd);
  endfunction

  function automatic response_t expected_read(input logic [11:0] address);
    response_t response;
    logic [11:0] word;
    word = {address[11:2], 2'b00};
    response.checked = 1'b1;
    response.address = word;
    response.resp = Okay;
    response.data = '0;
    if (word >= RegPerfBase && word < RegPerfEnd) begin
      int unsigned index;
      index = int'(word[5:3]);
      if (!word[2]) begin
        response.data = counters[index][31:0];
        holding_model = live_high(index);
        last_low_counter = index;
        low_reads++;
      end else begin
        response.data = holding_model;
        if (holding_model != live_high(last_low_counter)) moved_high_reads++;
        high_reads++;
      end
    end else begin
      case (word)
        RegId: response.data = IdValue;
        RegVersion: response.data = VersionValue;
        RegBuild0: response.data = Build0Value;
        RegBuild1: response.data = Build1Value;
        RegStatus: response.data = status_word();
        RegRingHead: response.data = 32'(ring_head);
        RegCplIndex: response.data = 32'(cpl_index);
        default: begin
          if (mapped(word)) begin
            response.checked = 1'b0;
          end else begin
            response.resp = Slverr;
          end
        end
      endcase
    end
    return response;
  endfunction

  // Write data rule: each data beat needs an address taken at an earlier edge
  int unsigned addresses_waiting;
  longint unsigned write_address_cycle;
  longint unsigned write_data_cycle;
  longint unsigned write_offer_cycle;
  bit write_offer_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      holding_model = '0;
      read_taken = 1'b0;
      read_offer_cycle = 0;
      write_offer_due = 1'b0;
    end else begin
      if (read_taken) begin
        expected_reads.push_back(expected_read(read_address));
        read_taken = 1'b0;
      end
      if (read_offer_cycle == cycle) begin
        check(rvalid, $sformatf(
              "response of read 0x%03h offered two cycles after its address", read_address));
      end
      if (arvalid && arready) begin
        read_taken = 1'b1;
        read_address = araddr;
        read_offer_cycle = cycle + 2;
      end
      if (rvalid && rready) begin
        if (expected_reads.size() == 0) begin
          check(1'b0, "read response with no read address taken");
        end else begin
          response_t expected;
          expected = expected_reads.pop_front();
          if (expected.checked) begin
            reads_checked++;
            check(rdata == expected.data && rresp == expected.resp, $sformatf(
                  "read 0x%03h returned 0x%08h resp %0d, expected 0x%08h resp %0d",
                  expected.address,
                  rdata,
                  rresp,
                  expected.data,
                  expected.resp
                  ));
          end
        end
      end

      if (write_offer_due && write_offer_cycle == cycle) begin
        check(bvalid, "write response offered two cycles after its data");
        write_offer_due = 1'b0;
      end
      if (wvalid && wready) begin
        check(addresses_waiting > 0, "write data taken in or before the cycle of its address");
        if (addresses_waiting > 0) addresses_waiting--;
        write_data_cycle  = cycle;
        write_offer_cycle = cycle + 2;
        write_offer_due   = 1'b1;
      end
      if (awvalid && awready) begin
        addresses_waiting++;
        write_address_cycle = cycle;
      end
    end
  end

  // Port accesses
  task automatic read_word(input logic [11:0] address, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned ready_delay;
    ready_delay = $urandom % 3;
    arvalid <= 1'b1;
    araddr  <= address | 12'($urandom % 4);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    repeat (ready_delay) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic read_expect(input logic [11:0] address, input logic [31:0] expected,
                             input string what, input logic [1:0] expected_resp = Okay);
    logic [31:0] data;
    logic [ 1:0] resp;
    read_word(address, data, resp);
    check(data == expected && resp == expected_resp, $sformatf(
          "%s: read 0x%03h returned 0x%08h resp %0d, expected 0x%08h resp %0d",
          what,
          address,
          data,
          resp,
          expected,
          expected_resp
          ));
  endtask

  // Order 0 offers address and data together, 1 the data first, 2 the address first
  task automatic write_word(input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, input int unsigned order,
                            output logic [1:0] resp);
    if (order == 1) begin
      wvalid <= 1'b1;
      wdata  <= data;
      wstrb  <= strobe;
      repeat (1 + $urandom % 3) @(posedge clk);
    end
    awvalid <= 1'b1;
    awaddr  <= address;
    if (order == 0) begin
      wvalid <= 1'b1;
      wdata  <= data;
      wstrb  <= strobe;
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
          wstrb  <= strobe;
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

  task automatic write_expect(input logic [11:0] address, input logic [31:0] data,
                              input logic [1:0] expected_resp, input string what,
                              input logic [3:0] strobe = 4'hF, input int unsigned order = 0);
    logic [1:0] resp;
    write_word(address, data, strobe, order, resp);
    check(resp == expected_resp, $sformatf(
          "%s: write 0x%03h answered %0d, expected %0d", what, address, resp, expected_resp));
  endtask

  function automatic logic [11:0] low_offset(input int unsigned index);
    return RegPerfBase + 12'(8 * index);
  endfunction

  function automatic logic [11:0] high_offset(input int unsigned index);
    return RegPerfBase + 12'(8 * index + 4);
  endfunction

  task automatic set_counter(input int unsigned index, input logic [CounterW-1:0] value,
                             input logic carry);
    counters[index] <= value;
    counter_carry[index] <= carry;
    @(posedge clk);
  endtask

  task automatic engine_reset(input int unsigned length);
    @(posedge clk);
    rst_n <= 1'b0;
    quiescent <= 1'b1;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;

    // The engine stays quiescent up to the fourth cycle after the release (Q_EXIT)
    repeat (3) @(posedge clk);
    quiescent <= 1'b0;
    @(posedge clk);
  endtask

  // Tests
  task automatic test_high_before_low();
    for (int i = 0; i < NumCounters; i++) set_counter(i, random_counter(), 1'b1);
    read_expect(high_offset(0), 32'h0, "high word with no low read since reset");
    read_expect(high_offset(5), 32'h0, "high word with no low read since reset");
  endtask

  task automatic test_latch();
    for (int i = 0; i < NumCounters; i++) begin
      logic [CounterW-1:0] value;
      logic carry;
      logic [31:0] latched;
      value = random_counter();
      if (i == 2) value[63:32] = '1;
      carry   = i % 2 == 0;
      latched = value[63:32] + 32'(carry);
      set_counter(i, value, carry);
      read_expect(low_offset(i), value[31:0], $sformatf("counter %0d low word", i));

      // Move the high word before its read
      set_counter(i, {~value[63:32], $urandom}, ~carry);
      repeat ($urandom % 5) @(posedge clk);
      read_expect(high_offset(i), latched, $sformatf(
                  "counter %0d high word latched by its low read", i));
    end
  endtask

  task automatic test_other_reads_between();
    logic [CounterW-1:0] value;
    value = random_counter();
    set_counter(3, value, 1'b1);
    read_expect(low_offset(3), value[31:0], "counter 3 low word");
    set_counter(3, random_counter(), 1'b0);
    read_expect(RegId, IdValue, "ID between the low and high reads");
    set_counter(3, random_counter(), 1'b1);
    read_expect(RegStatus, status_word(), "STATUS between the low and high reads");
    read_expect(Unmapped[0], 32'h0, "unmapped read between the low and high reads", Slverr);
    set_counter(3, random_counter(), 1'b0);
    read_expect(RegRingHead, 32'(ring_head), "RING_HEAD between the low and high reads");
    read_expect(RegVersion, VersionValue, "VERSION between the low and high reads");
    read_expect(high_offset(3), value[63:32] + 32'h1,
                "counter 3 high word after reads of other registers");
  endtask

  task automatic test_interleaved();
    logic [CounterW-1:0] first;
    logic [CounterW-1:0] second;
    first = random_counter();
    second = random_counter();
    second[63:32] = ~first[63:32];
    set_counter(1, first, 1'b0);
    set_counter(6, second, 1'b1);

    // Low, high, low, high
    read_expect(low_offset(1), first[31:0], "counter 1 low word");
    read_expect(high_offset(1), first[63:32], "counter 1 high word");
    read_expect(low_offset(6), second[31:0], "counter 6 low word");
    read_expect(high_offset(6), second[63:32] + 32'h1, "counter 6 high word");

    // The second low read takes the holding register, whichever high word is read
    read_expect(low_offset(1), first[31:0], "counter 1 low word");
    read_expect(low_offset(6), second[31:0], "counter 6 low word");
    set_counter(1, random_counter(), 1'b1);
    set_counter(6, random_counter(), 1'b0);
    read_expect(high_offset(1), second[63:32] + 32'h1,
                "counter 1 high word after a low read of counter 6");
    read_expect(high_offset(6), second[63:32] + 32'h1, "counter 6 high word read twice");

    // A high read of another counter returns the shared holding register
    set_counter(1, first, 1'b1);
    read_expect(low_offset(1), first[31:0], "counter 1 low word");
    read_expect(high_offset(4), first[63:32] + 32'h1,
                "counter 4 high word after a low read of counter 1");
  endtask

  task automatic test_writes();
    logic [31:0] base;
    logic [31:0] accepted;
    base = $urandom;

    // Data ahead of, with and after its address
    for (int order = 0; order < 3; order++) begin
      write_expect(RegRingBaseLo, base, Okay, "RING_BASE_LO while idle", 4'hF, order);
      check(write_data_cycle > write_address_cycle, $sformatf(
            "order %0d: data taken at cycle %0d, after its address at %0d",
            order,
            write_data_cycle,
            write_address_cycle
            ));
      read_expect(RegRingBaseLo, base & 32'hFFFF_FFC0, "RING_BASE_LO after an accepted write");
      check(ring_base[31:6] == base[31:6], "ring_base follows an accepted RING_BASE_LO write");
      accepted = base & 32'hFFFF_FFC0;
      base = $urandom;
    end

    // Refused writes change nothing
    status_busy <= 1'b1;
    write_expect(RegRingBaseLo, ~accepted, Slverr, "RING_BASE_LO while busy", 4'hF, 1);
    status_busy <= 1'b0;
    write_expect(RegRingBaseLo, ~accepted, Slverr, "RING_BASE_LO with a partial strobe", 4'h7);
    write_expect(RegId, 32'h0, Slverr, "ID is read-only");
    write_expect(low_offset(0), 32'h0, Slverr, "PERF_CYCLES is read-only", 4'hF, 2);
    read_expect(RegRingBaseLo, accepted, "RING_BASE_LO after refused writes");
    check(ring_base[31:6] == accepted[31:6], "ring_base unchanged by refused writes");

    // CTRL.ENABLE locks the ring base
    write_expect(RegCtrl, 32'h1, Okay, "CTRL.ENABLE set");
    check(enable, "enable follows CTRL.ENABLE");
    write_expect(RegRingBaseHi, 32'h5A, Slverr, "RING_BASE_HI while enabled");
    read_expect(RegRingBaseHi, 32'h0, "RING_BASE_HI after a locked write");
    write_expect(RegCtrl, 32'h0, Okay, "CTRL.ENABLE cleared");
    check(!enable, "enable follows CTRL.ENABLE");
  endtask

  task automatic test_quiescent();
    bit taken;
    @(posedge clk);
    quiescent <= 1'b1;
    repeat (2) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= RegId;
    taken = 1'b0;
    repeat (10) begin
      @(posedge clk);
      if (arready) taken = 1'b1;
    end
    check(!taken, "no read address taken while quiescent");
    quiescent <= 1'b0;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    rready <= 1'b0;
    check(rdata == IdValue && rresp == Okay, "read held while quiescent answered after it");
  endtask

  task automatic test_engine_reset();
    logic [CounterW-1:0] value;
    value = random_counter();
    value[63:32] = value[63:32] | 32'h1;
    set_counter(7, value, 1'b0);
    read_expect(low_offset(7), value[31:0], "counter 7 low word before an engine reset");
    engine_reset(MinResetCycles + 2);
    read_expect(high_offset(7), 32'h0, "high word with no low read since an engine reset");
  endtask

  task automatic test_random_reads();
    logic [31:0] data;
    logic [ 1:0] resp;
    random_inputs = 1'b1;
    fork
      drive_random_inputs();
    join_none
    for (int n = 0; n < RandomReads; n++) begin
      logic [11:0] address;
      int unsigned pick;
      pick = $urandom % 16;
      if (pick < 11) begin
        address = RegPerfBase + 12'(4 * ($urandom % (2 * NumCounters)));
      end else begin
        case (pick)
          11: address = RegStatus;
          12: address = RegRingHead;
          13: address = RegCplIndex;
          14: address = Unmapped[$urandom%NumUnmapped];
          default: address = RegBuild0 + 12'(4 * ($urandom % 2));
        endcase
      end
      read_word(address, data, resp);
      repeat ($urandom % 3) @(posedge clk);
    end
    random_inputs = 1'b0;
    @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    quiescent = 1'b1;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    status_busy = 1'b0;
    status_running = 1'b0;
    status_halted = 1'b0;
    status_queue_level = '0;
    status_error = ERR_NONE;
    ring_head = '0;
    cpl_index = '0;
    done_event = 1'b0;
    error_event = 1'b0;
    for (int i = 0; i < NumCounters; i++) begin
      counters[i] = random_counter();
      counter_carry[i] = 1'b1;
    end

    // Power-on reset must be a cold one, or the port keeps the unknown record it started with
    repeat (ColdResetCycles + 8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    quiescent <= 1'b0;
    @(posedge clk);

    test_high_before_low();
    test_latch();
    test_other_reads_between();
    test_interleaved();
    test_writes();
    test_quiescent();
    test_engine_reset();
    test_random_reads();
    repeat (4) @(posedge clk);

    check(expected_reads.size() == 0, "every read answered");
    check(moved_high_reads > 100, $sformatf(
          "%0d high-word reads saw the high word move after its low read", moved_high_reads));
    $display("tb_regs: %0d reads checked (%0d low, %0d high, %0d high after a move)",
             reads_checked, low_reads, high_reads, moved_high_reads);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d of %0d checks)", errors, checks);
      $fatal(1, "unit test of the register file failed");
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
