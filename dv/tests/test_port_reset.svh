// Q-channel and register port across an engine reset, and write data after its address

  // Port watch, on the engine clock
  longint unsigned watch_cycle = 0;
  longint unsigned release_cycle = 0;
  longint unsigned qaccept_rise_cycle = 0;
  longint unsigned qreq_rise_cycle = 0;
  longint unsigned w_cycle = 0;
  longint unsigned ar_cycle = 0;
  int unsigned b_count = 0;
  int unsigned r_count = 0;
  int unsigned qdeny_cycles = 0;
  logic [1:0] b_resp_seen;
  logic [AxilDataW-1:0] r_data_seen;
  logic [1:0] r_resp_seen;

  // QACCEPTn in the first cycles after the last release, bit i-1 for cycle i
  localparam int unsigned WatchAfter = 16;
  logic [WatchAfter-1:0] qaccept_after;

  task automatic register_watch();
    logic last_rst_n = 1'b1;
    logic last_qaccept_n = 1'b1;
    logic last_qreq_n = 1'b1;
    longint unsigned since;
    forever begin
      @(posedge clk);
      watch_cycle++;
      if (rst_n === 1'b1) begin
        if (last_rst_n !== 1'b1) begin
          release_cycle = watch_cycle;
          qaccept_after = '0;
        end
        since = watch_cycle - release_cycle;
        if (since < WatchAfter) qaccept_after[since] = qaccept_n === 1'b1;
        if (qaccept_n === 1'b1 && last_qaccept_n !== 1'b1) qaccept_rise_cycle = watch_cycle;
        if (qdeny !== 1'b0) qdeny_cycles++;
        if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1) w_cycle = watch_cycle;
        if (s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1) ar_cycle = watch_cycle;
        if (s_axil_bvalid === 1'b1 && s_axil_bready === 1'b1) begin
          b_count++;
          b_resp_seen = s_axil_bresp;
        end
        if (s_axil_rvalid === 1'b1 && s_axil_rready === 1'b1) begin
          r_count++;
          r_data_seen = s_axil_rdata;
          r_resp_seen = s_axil_rresp;
        end
      end
      if (qreq_n === 1'b1 && last_qreq_n !== 1'b1) qreq_rise_cycle = watch_cycle;
      last_rst_n = rst_n;
      last_qaccept_n = qaccept_n;
      last_qreq_n = qreq_n;
    end
  endtask

  // Called between accesses only, so no handshake of this edge is lost
  function automatic void watch_clear();
    b_count = 0;
    r_count = 0;
    qdeny_cycles = 0;
  endfunction

  // Cycle after the last release in which a watched event happened, 1 for the first
  function automatic longint signed after_release(input longint unsigned cycle);
    return longint'(cycle) - longint'(release_cycle) + 1;
  endfunction

  // Cold reset of engine and memory, then Q_RUN and, if asked, the end of the drain window
  task automatic port_fresh(input string where, input bit past_drain);
    power_on_reset();
    for (int unsigned i = 0; i < 32 && qaccept_n !== 1'b1; i++) @(posedge clk);
    if (qaccept_n !== 1'b1) begin
      fail(where, "QACCEPTn still low 34 cycles after a cold reset");
      return;
    end
    pm.wait_running();
    if (past_drain) wait_qactive_low(3000);
    watch_clear();
  endtask

  // Engine reset of length cycles. Every port output that reset holds low must be low in each
  // of them, from the first. Starts at a clock edge and returns at the edge of the release.
  task automatic port_reset(input string where, input int unsigned length);
    int unsigned q_high = 0;
    int unsigned valid_high = 0;
    int unsigned ready_high = 0;
    int unsigned q_first = 0;
    int unsigned valid_first = 0;
    int unsigned ready_first = 0;

    rst_n <= 1'b0;
    for (int unsigned i = 1; i <= length; i++) begin
      @(posedge clk);
      if (qaccept_n !== 1'b0 || qdeny !== 1'b0) begin
        q_high++;
        if (q_first == 0) q_first = i;
      end
      if (s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0) begin
        valid_high++;
        if (valid_first == 0) valid_first = i;
      end
      if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0) begin
        ready_high++;
        if (ready_first == 0) ready_first = i;
      end
    end
    rst_n <= 1'b1;

    if (q_high != 0)
      fail(where, $sformatf("QACCEPTn or QDENY not low in %0d of %0d reset cycles, the first in cycle %0d",
                            q_high, length, q_first));
    if (valid_high != 0)
      fail(where, $sformatf("BVALID or RVALID not low in %0d of %0d reset cycles, the first in cycle %0d",
                            valid_high, length, valid_first));
    if (ready_high != 0)
      fail(where, $sformatf(
           "AWREADY, WREADY or ARREADY not low in %0d of %0d reset cycles, the first in cycle %0d", ready_high,
           length, ready_first));
  endtask

  // One channel offered from the next edge until taken or limit edges pass. taken is the edge
  // that took it, 1 for the first, or 0.
  task automatic offer_write_address(input int unsigned addr, input int unsigned limit,
                                     output int unsigned taken);
    taken = 0;
    host.drive_write_address(1'b1, addr);
    for (int unsigned i = 1; i <= limit && taken == 0; i++) begin
      @(posedge clk);
      if (s_axil_awready === 1'b1) taken = i;
    end
    host.drive_write_address(1'b0, addr);
  endtask

  task automatic offer_write_data(input int unsigned data, input int unsigned limit, output int unsigned taken);
    taken = 0;
    host.drive_write_data(1'b1, data, 4'hf);
    for (int unsigned i = 1; i <= limit && taken == 0; i++) begin
      @(posedge clk);
      if (s_axil_wready === 1'b1) taken = i;
    end
    host.drive_write_data(1'b0, data, 4'hf);
  endtask

  task automatic offer_read_address(input int unsigned addr, input int unsigned limit, output int unsigned taken);
    taken = 0;
    host.drive_read_address(1'b1, addr);
    for (int unsigned i = 1; i <= limit && taken == 0; i++) begin
      @(posedge clk);
      if (s_axil_arready === 1'b1) taken = i;
    end
    host.drive_read_address(1'b0, addr);
  endtask

  // Waits for a valid with its ready held as the caller left it; 0 if none came
  task automatic wait_bvalid(input int unsigned limit, output int unsigned seen);
    seen = 0;
    for (int unsigned i = 1; i <= limit && seen == 0; i++) begin
      @(posedge clk);
      if (s_axil_bvalid === 1'b1) seen = i;
    end
  endtask

  task automatic wait_rvalid(input int unsigned limit, output int unsigned seen);
    seen = 0;
    for (int unsigned i = 1; i <= limit && seen == 0; i++) begin
      @(posedge clk);
      if (s_axil_rvalid === 1'b1) seen = i;
    end
  endtask

  // Responses: READY high for the window, then every handshake since watch_clear is counted
  localparam int unsigned ResponseWindow = 40;

  task automatic collect_write_response(input string where, input string access, input logic [1:0] expected);
    host.drive_bready(1'b1);
    repeat (ResponseWindow) @(posedge clk);
    host.drive_bready(1'b0);
    repeat (2) @(posedge clk);
    if (b_count != 1)
      fail(where, $sformatf("%s got %0d write responses, expected exactly one", access, b_count));
    else if (b_resp_seen !== expected)
      fail(where, $sformatf("%s answered %b, expected %b", access, b_resp_seen, expected));
  endtask

  task automatic collect_read_response(input string where, input string access, input int unsigned expected);
    host.drive_rready(1'b1);
    repeat (ResponseWindow) @(posedge clk);
    host.drive_rready(1'b0);
    repeat (2) @(posedge clk);
    if (r_count != 1)
      fail(where, $sformatf("%s got %0d read responses, expected exactly one", access, r_count));
    else if (r_resp_seen !== RespOkay || r_data_seen !== expected)
      fail(where, $sformatf("%s returned %h with %b, expected %h with OKAY", access, r_data_seen, r_resp_seen,
                            expected));
  endtask

  // Address and data of one write, the data lead cycles ahead of the address (0 for together).
  // Cycles are counted from the first in which either is offered.
  task automatic offer_write(input int unsigned addr, input int unsigned data, input int unsigned lead,
                             output int unsigned address_taken, output int unsigned data_taken);
    fork
      begin
        repeat (lead) @(posedge clk);
        offer_write_address(addr, 40, address_taken);
        if (address_taken != 0) address_taken += lead;
      end
      offer_write_data(data, 40 + lead, data_taken);
    join
  endtask

  function automatic string qaccept_text();
    string text = "";
    for (int unsigned i = 0; i < WatchAfter; i++) text = {text, qaccept_after[i] ? "1" : "0"};
    return text;
  endfunction

  // Case A: reset in Q_RUN with QREQn high gives Q_EXIT, which ends in Q_RUN in the fourth cycle
  task automatic port_q_exit();
    string where = "port_reset A";
    bit as_specified = 1;

    watchdog.set_budget(10_000, where);
    port_fresh(where, 1);
    if (qreq_n !== 1'b1 || qaccept_n !== 1'b1 || qdeny !== 1'b0)
      fail(where, "Q-channel not in Q_RUN before the reset");
    port_reset(where, 12);
    repeat (WatchAfter + 1) @(posedge clk);

    // Cycles 1 to 3 low, 4 on high
    for (int unsigned i = 0; i < WatchAfter; i++) if (qaccept_after[i] != (i >= 3)) as_specified = 0;
    note(where, $sformatf("QACCEPTn in cycles 1 to %0d after the release: %s", WatchAfter, qaccept_text()));
    if (!as_specified)
      fail(where, $sformatf("QACCEPTn after the release %s, expected low in cycles 1 to 3 and high from 4",
                            qaccept_text()));
    if (qdeny_cycles != 0) fail(where, $sformatf("QDENY high in %0d cycles after the release", qdeny_cycles));
    if (pm.running()) host.expect_reg("STATUS", host.field_value("STATUS.QUIESCENT", 1), 0);
    else fail(where, "power manager not back in run after Q_EXIT");
  endtask

  // Case B: reset in Q_STOPPED with QREQn low keeps the engine stopped, and a read waits for run
  task automatic port_q_stopped();
    string where = "port_reset B";
    int unsigned held = 0;
    int unsigned first_held = 0;
    int unsigned taken;
    bit accepted;

    watchdog.set_budget(10_000, where);
    port_fresh(where, 1);
    pm.auto_exit = 0;
    pm.gate_clock = 0;
    pm.request_idle(accepted);
    if (!accepted) begin
      fail(where, "idle engine denied the request");
      pm.auto_exit = 1;
      pm.gate_clock = 1;
      return;
    end
    repeat (4) @(posedge clk);
    watch_clear();
    port_reset(where, 12);

    // QREQn low for 60 cycles more, a read of ID offered from the first
    fork
      offer_read_address(host.offset("ID"), 200, taken);
      begin
        for (int unsigned i = 1; i <= 60; i++) begin
          @(posedge clk);
          if (qaccept_n !== 1'b0 || qdeny !== 1'b0) begin
            held++;
            if (first_held == 0) first_held = i;
          end
        end
        fork
          pm.exit_idle();
        join_none
        for (int unsigned i = 0; i < 64 && qaccept_n !== 1'b1; i++) @(posedge clk);
      end
    join
    @(posedge clk);
    pm.auto_exit = 1;
    pm.gate_clock = 1;

    if (held != 0)
      fail(where, $sformatf(
           "QACCEPTn or QDENY high in %0d of the 60 cycles after the release with QREQn low, the first in cycle %0d",
           held, first_held));
    if (qaccept_n !== 1'b1 || qaccept_rise_cycle <= qreq_rise_cycle) begin
      fail(where, "QACCEPTn did not rise after QREQn rose");
    end else begin
      note(where, $sformatf("QACCEPTn rose %0d cycles after QREQn", qaccept_rise_cycle - qreq_rise_cycle));
      if (qaccept_rise_cycle - qreq_rise_cycle > 16)
        fail(where, $sformatf("QACCEPTn rose %0d cycles after QREQn", qaccept_rise_cycle - qreq_rise_cycle));
    end
    if (taken == 0) begin
      fail(where, "read offered in the stop not accepted within 200 cycles");
    end else begin
      if (ar_cycle < qaccept_rise_cycle || qaccept_rise_cycle <= release_cycle)
        fail(where, $sformatf("read accepted in cycle %0d after the release, before the engine left Q_STOPPED",
                              after_release(ar_cycle)));
      collect_read_response(where, "read of ID held in Q_STOPPED", constant("ID_VALUE"));
    end
    if (qdeny_cycles != 0) fail(where, $sformatf("QDENY high in %0d cycles", qdeny_cycles));
    if (pm.running()) host.expect_reg("STATUS", host.field_value("STATUS.QUIESCENT", 1), 0);
  endtask

  // Case 1: address taken, data held back through the reset and offered after it
  task automatic port_held_data();
    string where = "port_reset 1";
    int unsigned value = random.range(1, 3);
    int unsigned length = random.range(MinResetCycles, ColdResetCycles - 1);
    int unsigned taken;
    int unsigned data_taken;
    int unsigned readback;
    logic [1:0] resp;

    watchdog.set_budget(10_000, where);
    port_fresh(where, 0);
    offer_write_address(host.offset("IRQ_ENABLE"), 20, taken);
    if (taken == 0) begin
      fail(where, "write address of IRQ_ENABLE not accepted");
      return;
    end
    repeat (random.range(0, 4)) @(posedge clk);
    note(where, $sformatf("engine reset for %0d cycles with the write address of IRQ_ENABLE held", length));
    port_reset(where, length);

    // Data and BREADY from the first cycle after the release
    host.drive_bready(1'b1);
    offer_write_data(value, 40, data_taken);
    collect_write_response(where, "write of IRQ_ENABLE across the reset", RespSlverr);
    if (data_taken == 0) begin
      fail(where, "write data not accepted within 40 cycles of the release");
    end else begin
      note(where, $sformatf("write data taken in cycle %0d after the release", data_taken));
      if (qaccept_rise_cycle <= release_cycle || w_cycle < qaccept_rise_cycle)
        fail(where, $sformatf("write data taken in cycle %0d, before QACCEPTn rose", data_taken));
    end
    // A write whose address the reset found held changes nothing
    host.read(host.offset("IRQ_ENABLE"), readback, resp);
    if (resp !== RespOkay || readback != 0)
      fail(where, $sformatf("IRQ_ENABLE reads %h with %b after the refused write, expected 0", readback, resp));
  endtask

  // Case 2: a response owed at the reset is offered again from the first cycle after it
  task automatic port_owed_read();
    string where = "port_reset 2 read";
    int unsigned length = random.range(MinResetCycles, ColdResetCycles - 1);
    int unsigned hold = random.range(1, 4);
    int unsigned taken;
    int unsigned seen;
    int unsigned missing = 0;

    watchdog.set_budget(10_000, where);
    port_fresh(where, 0);
    offer_read_address(host.offset("ID"), 20, taken);
    wait_rvalid(20, seen);
    if (taken == 0 || seen == 0) begin
      fail(where, "read of ID not accepted or not answered");
      return;
    end
    repeat (random.range(0, 3)) @(posedge clk);
    note(where, $sformatf("engine reset for %0d cycles with RVALID high, RREADY low for %0d cycles after",
                          length, hold));
    port_reset(where, length);
    for (int unsigned i = 1; i <= hold; i++) begin
      @(posedge clk);
      if (s_axil_rvalid !== 1'b1) missing++;
    end
    if (missing != 0)
      fail(where, $sformatf("RVALID low in %0d of the first %0d cycles after the release", missing, hold));
    collect_read_response(where, "read of ID owed at the reset", constant("ID_VALUE"));
  endtask

  task automatic port_owed_write();
    string where = "port_reset 2 write";
    int unsigned value = random.range(1, 3);
    int unsigned length = random.range(MinResetCycles, ColdResetCycles - 1);
    int unsigned hold = random.range(1, 4);
    int unsigned address_taken;
    int unsigned data_taken;
    int unsigned seen;
    int unsigned missing = 0;

    watchdog.set_budget(10_000, where);
    port_fresh(where, 0);
    offer_write(host.offset("IRQ_ENABLE"), value, 0, address_taken, data_taken);
    wait_bvalid(20, seen);
    if (address_taken == 0 || data_taken == 0 || seen == 0) begin
      fail(where, "write of IRQ_ENABLE not accepted or not answered");
      return;
    end
    repeat (random.range(0, 3)) @(posedge clk);
    note(where, $sformatf("engine reset for %0d cycles with BVALID high, BREADY low for %0d cycles after",
                          length, hold));
    port_reset(where, length);
    for (int unsigned i = 1; i <= hold; i++) begin
      @(posedge clk);
      if (s_axil_bvalid !== 1'b1) missing++;
    end
    if (missing != 0)
      fail(where, $sformatf("BVALID low in %0d of the first %0d cycles after the release", missing, hold));
    collect_write_response(where, "write of IRQ_ENABLE owed at the reset", RespOkay);

    // The write took effect before the reset, which cleared it
    host.expect_reg("IRQ_ENABLE", 32'hffff_ffff, 0);
  endtask

  // Reset 0 to 3 cycles after the address or the data was taken; every access gets one response
  task automatic port_reset_sweep();
    string where;
    int unsigned taken;
    int unsigned address_taken;
    int unsigned data_taken;
    int unsigned value;
    int unsigned readback;
    logic [1:0] resp;

    watchdog.set_budget(20_000, "port_reset 2 sweep");
    for (int unsigned delay = 0; delay < 4; delay++) begin
      where = $sformatf("port_reset 2 read, reset %0d cycles after the address", delay);
      port_fresh(where, 0);
      offer_read_address(host.offset("ID"), 20, taken);
      if (taken == 0) begin
        fail(where, "read of ID not accepted");
        continue;
      end
      repeat (delay) @(posedge clk);
      port_reset(where, random.range(MinResetCycles, ColdResetCycles - 1));
      collect_read_response(where, "read of ID", constant("ID_VALUE"));
    end

    for (int unsigned delay = 0; delay < 4; delay++) begin
      where = $sformatf("port_reset 2 write, reset %0d cycles after the data", delay);
      value = random.range(1, 3);
      port_fresh(where, 0);
      offer_write(host.offset("IRQ_ENABLE"), value, 0, address_taken, data_taken);
      if (address_taken == 0 || data_taken == 0) begin
        fail(where, "write of IRQ_ENABLE not accepted");
        continue;
      end
      repeat (delay) @(posedge clk);
      port_reset(where, random.range(MinResetCycles, ColdResetCycles - 1));
      // The port writes in the cycle after it takes the data. A reset from that cycle finds the
      // write held and refuses it (SLVERR), and a later one clears a write already made (OKAY).
      collect_write_response(where, "write of IRQ_ENABLE", delay == 0 ? RespSlverr : RespOkay);
      host.read(host.offset("IRQ_ENABLE"), readback, resp);
      if (resp !== RespOkay || readback != 0)
        fail(where, $sformatf("IRQ_ENABLE reads %h with %b, expected 0", readback, resp));
      else note(where, $sformatf("IRQ_ENABLE reads %h", readback));
    end
  endtask

  // Case 6: an access offered in the first cycle after an engine reset and after a cold reset
  task automatic port_first_access();
    string where;
    int unsigned lengths[2] = '{random.range(MinResetCycles, ColdResetCycles - 1), ColdResetCycles + 8};
    int unsigned taken;
    int unsigned address_taken;
    int unsigned data_taken;
    int unsigned value;

    watchdog.set_budget(20_000, "port_reset 6");
    foreach (lengths[i]) begin
      where = $sformatf("port_reset 6, %0d-cycle reset", lengths[i]);
      port_fresh(where, 0);
      port_reset(where, lengths[i]);
      offer_read_address(host.offset("ID"), 20, taken);
      if (taken != 4)
        fail(where, $sformatf("read offered in the first cycle after the release accepted in cycle %0d, expected 4",
                              taken));
      if (taken != 0) collect_read_response(where, "first read after the reset", constant("ID_VALUE"));

      // A write offered with its data in the first cycle: address in cycle 4, data later
      watch_clear();
      value = random.range(1, 3);
      port_reset(where, lengths[i]);
      offer_write(host.offset("IRQ_ENABLE"), value, 0, address_taken, data_taken);
      if (address_taken != 4)
        fail(where, $sformatf(
             "write address offered in the first cycle after the release accepted in cycle %0d, expected 4",
             address_taken));
      if (data_taken != 0 && data_taken <= address_taken)
        fail(where, $sformatf("write data taken in cycle %0d with its address taken in cycle %0d", data_taken,
                              address_taken));
      if (address_taken != 0 && data_taken != 0) begin
        collect_write_response(where, "first write after the reset", RespOkay);
        host.expect_reg("IRQ_ENABLE", 32'hffff_ffff, value);
      end
    end
  endtask

  // Case 5: WREADY with the engine clock held, one input of the register port toggled at a time
  task automatic wready_probe(input string where);
    logic resting;
    int unsigned changed = 0;
    string inputs = "";
    string names[5] = '{"AWVALID", "WVALID", "ARVALID", "BREADY", "RREADY"};

    // No engine edge from the next free-clock edge on
    pm.hold_clock = 1'b1;
    @(posedge clk_free);
    resting = s_axil_wready;
    foreach (names[i]) begin
      case (i)
        0: host.drive_write_address(1'b1, host.offset("CTRL"));
        1: host.drive_write_data(1'b1, 32'h5a5a_a5a5, 4'hf);
        2: host.drive_read_address(1'b1, host.offset("STATUS"));
        3: host.drive_bready(1'b1);
        default: host.drive_rready(1'b1);
      endcase
      @(posedge clk_free);
      if (s_axil_wready !== resting) begin
        changed++;
        inputs = {inputs, " ", names[i]};
      end
      case (i)
        0: host.drive_write_address(1'b0, host.offset("CTRL"));
        1: host.drive_write_data(1'b0, 32'h5a5a_a5a5, 4'hf);
        2: host.drive_read_address(1'b0, host.offset("STATUS"));
        3: host.drive_bready(1'b0);
        default: host.drive_rready(1'b0);
      endcase
      @(posedge clk_free);
      if (s_axil_wready !== resting) begin
        changed++;
        inputs = {inputs, " ", names[i], " back"};
      end
    end
    pm.hold_clock = 1'b0;
    @(posedge clk);

    if (changed != 0)
      fail(where, $sformatf("WREADY %b changed with an input between clock edges:%s", resting, inputs));
    else note(where, $sformatf("WREADY stayed %b", resting));
  endtask

  // Probes with the port idle and with a write address held, then writes whose data comes with
  // or before the address
  task automatic wready_cases(input string where);
    int unsigned taken;
    int unsigned address_taken;
    int unsigned data_taken;
    int unsigned value;
    int unsigned lead;

    wready_probe({where, ", port idle"});
    offer_write_address(host.offset("IRQ_ENABLE"), 20, taken);
    if (taken == 0) begin
      fail(where, "write address of IRQ_ENABLE not accepted");
    end else begin
      repeat (2) @(posedge clk);
      wready_probe({where, ", write address held"});
      watch_clear();
      offer_write_data(3, 20, data_taken);
      if (data_taken == 0) fail(where, "write data of the held address not accepted");
      else collect_write_response(where, "write of IRQ_ENABLE", RespOkay);
    end

    for (int unsigned n = 0; n < 8; n++) begin
      lead = n % 4;
      value = random.range(0, 3);
      watch_clear();
      offer_write(host.offset("IRQ_ENABLE"), value, lead, address_taken, data_taken);
      if (address_taken == 0 || data_taken == 0) begin
        fail(where, $sformatf("write with its data %0d cycles ahead not accepted", lead));
        continue;
      end
      if (data_taken <= address_taken)
        fail(where, $sformatf("data offered %0d cycles ahead of its address taken in cycle %0d, the address in %0d",
                              lead, data_taken, address_taken));
      collect_write_response(where, "write of IRQ_ENABLE", RespOkay);
      host.expect_reg("IRQ_ENABLE", 32'hffff_ffff, value);
    end
  endtask

  task automatic port_wready();
    string where = "port_reset 5";
    job_t job;
    record_t record;
    int handle;
    int unsigned status;

    watchdog.set_budget(20_000, where);
    port_fresh(where, 0);
    wready_cases({where, " idle"});

    // The same with a job running
    watchdog.set_budget(1_500_000, where);
    mem.set_latency(60, 30);
    ring_setup(4);
    handle = new_case(seed_value * 7 + 3);
    case_set(handle, "op", 2);
    case_set(handle, "log_n", 12);
    case_set(handle, "rotations", 2);
    case_set(handle, "outputs", 1);
    case_set(handle, "irq", 0);
    case_set(handle, "tag", 32'hf100_0001);
    if (!load_case(handle, CaseBase, job)) return;
    post_job(job);
    set_enable(1);
    doorbell();
    wait_status("STATUS.RUNNING", 1, 5000);
    wready_cases({where, " running"});
    read_status(status);
    if (host.field("STATUS.RUNNING", status) != 1)
      fail(where, "job completed before the probes ended, so they did not meet a running job");
    finish_job(job, 1_200_000, record);
    set_enable(0);
    snk_model_free(handle);
  endtask

  task automatic test_port_reset();
    // Every case reports its own failures, so one fault of the port does not hide the others
    error_limit = 200;
    fork
      register_watch();
    join_none
    port_q_exit();
    port_q_stopped();
    port_held_data();
    port_owed_read();
    port_owed_write();
    port_reset_sweep();
    port_first_access();
    port_wready();
  endtask
