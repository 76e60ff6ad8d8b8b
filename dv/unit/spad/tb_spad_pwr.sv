// Scratchpad with the power controller: bank sleep against queued port requests
module tb_spad_pwr;
  import snk_pkg::*;

  parameter int unsigned LANES = 8;
  parameter int unsigned BANKS = 8;
  parameter int unsigned BANK_ROWS = 16;

  localparam int unsigned RowW = LANES * CoeffW;
  localparam int unsigned Timeout = 200;

  // Banks of the cases
  localparam int unsigned LoadBank = 2;
  localparam int unsigned NextBank = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  snk_spad_rd_if #(.LANES(LANES)) rd_if[4] ();
  snk_spad_wr_if #(.LANES(LANES)) wr_if[4] ();
  snk_pwr_if #(.BANKS(BANKS)) pwr ();

  snk_spad #(
      .LANES    (LANES),
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .dma_rd  (rd_if[0]),
      .ntt_rd  (rd_if[1]),
      .lanes_rd(rd_if[2]),
      .bconv_rd(rd_if[3]),
      .dma_wr  (wr_if[0]),
      .ntt_wr  (wr_if[1]),
      .lanes_wr(wr_if[2]),
      .bconv_wr(wr_if[3]),
      .pwr     (pwr)
  );

  logic qaccept_n;
  logic qdeny;
  logic qactive;

  snk_pwr #(
      .BANKS(BANKS)
  ) u_pwr (
      .clk           (clk),
      .rst_n         (rst_n),
      .pwr           (pwr),
      .s_axil_awvalid(1'b0),
      .s_axil_arvalid(1'b0),
      .qreq_n        (1'b1),
      .qaccept_n     (qaccept_n),
      .qdeny         (qdeny),
      .qactive       (qactive)
  );

  // The sequencer's lookahead and the other Q-channel inputs
  logic [BANKS-1:0] live;
  logic [BANKS-1:0] wanted;

  assign pwr.unit_work   = '0;
  assign pwr.unit_busy   = '0;
  assign pwr.cmd_active  = 1'b0;
  assign pwr.mem_active  = 1'b0;
  assign pwr.bank_live   = live;
  assign pwr.bank_wanted = wanted;

  // Only the mover's ports carry traffic
  for (genvar i = 1; i < 4; i++) begin : g_quiet
    assign rd_if[i].req_valid = 1'b0;
    assign rd_if[i].req_row   = '0;
    assign rd_if[i].req_pair  = 1'b0;
    assign rd_if[i].req_row_b = '0;
    assign rd_if[i].req_half  = 1'b0;
    assign wr_if[i].req_valid = 1'b0;
    assign wr_if[i].req_row   = '0;
    assign wr_if[i].req_pair  = 1'b0;
    assign wr_if[i].req_row_b = '0;
    assign wr_if[i].req_half  = 1'b0;
    assign wr_if[i].req_data  = '0;
  end

  logic                wr_valid;
  logic [SpadRowW-1:0] wr_row;
  logic [    RowW-1:0] wr_data;
  logic                rd_valid;
  logic [SpadRowW-1:0] rd_row;

  assign wr_if[0].req_valid = wr_valid;
  assign wr_if[0].req_row   = wr_row;
  assign wr_if[0].req_pair  = 1'b0;
  assign wr_if[0].req_row_b = '0;
  assign wr_if[0].req_half  = 1'b0;
  assign wr_if[0].req_data  = wr_data;
  assign rd_if[0].req_valid = rd_valid;
  assign rd_if[0].req_row   = rd_row;
  assign rd_if[0].req_pair  = 1'b0;
  assign rd_if[0].req_row_b = '0;
  assign rd_if[0].req_half  = 1'b0;

  function automatic logic [RowW-1:0] random_row_data();
    logic [RowW-1:0] value;
    for (int i = 0; i < RowW; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  function automatic int unsigned bank_row(int unsigned bank, int unsigned row);
    return bank * BANK_ROWS + row;
  endfunction

  task automatic fail(string what);
    $error("%s", what);
    errors++;
  endtask

  // Requests are driven and sampled at the falling edge, away from the
  // registers that they meet at the rising one
  task automatic write_row(input int unsigned row, input logic [RowW-1:0] data,
                           output int unsigned waited);
    waited = 0;
    @(negedge clk);
    wr_valid = 1'b1;
    wr_row   = SpadRowW'(row);
    wr_data  = data;
    while (wr_if[0].req_ready !== 1'b1 && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  // Read one row and compare it with the data written there
  task automatic check_row(input int unsigned row, input logic [RowW-1:0] want, input string what);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    rd_valid = 1'b1;
    rd_row   = SpadRowW'(row);
    while (rd_if[0].req_ready !== 1'b1 && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    rd_valid = 1'b0;
    if (waited >= Timeout) begin
      fail($sformatf("%s: read of row %0d not accepted", what, row));
      return;
    end
    waited = 0;
    while (rd_if[0].rsp_valid !== 1'b1 && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= Timeout) begin
      fail($sformatf("%s: no response for row %0d", what, row));
    end else if (rd_if[0].rsp_data !== want) begin
      fail($sformatf("%s: row %0d read %h, written %h", what, row, rd_if[0].rsp_data, want));
    end
  endtask

  task automatic wait_asleep(input int unsigned bank, input string what);
    int unsigned waited;
    waited = 0;
    while (pwr.bank_sleep[bank] !== 1'b1 && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= Timeout) fail($sformatf("%s: bank %0d never went to sleep", what, bank));
  endtask

  initial begin
    logic [RowW-1:0] stale[2];
    logic [RowW-1:0] next_data;
    int unsigned waited;

    live = '0;
    wanted = '0;
    wr_valid = 1'b0;
    wr_row = '0;
    wr_data = '0;
    rd_valid = 1'b0;
    rd_row = '0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    wait_asleep(LoadBank, "after reset");
    repeat (WakeCycles + 8) @(posedge clk);

    // A load enters the dispatcher and wakes its bank, issues, and its first
    // two rows reach the mover's write port while the bank still wakes
    wanted[LoadBank] <= 1'b1;
    repeat (3) @(posedge clk);
    live[LoadBank]   <= 1'b1;
    wanted[LoadBank] <= 1'b0;
    for (int r = 0; r < 2; r++) begin
      stale[r] = random_row_data();
      write_row(bank_row(LoadBank, r), stale[r], waited);
      if (waited >= Timeout) fail($sformatf("load row %0d not accepted", r));
    end
    if (pwr.bank_awake[LoadBank] === 1'b1) begin
      fail("the load's bank woke before its rows were queued, so the case is not reached");
    end

    // An abort drops the rest of the load. The mover goes idle with both rows
    // still queued, the flush ends and the sequencer clears every region.
    repeat (3) @(posedge clk);
    live[LoadBank] <= 1'b0;
    repeat (WakeCycles + 40) @(posedge clk);

    // The next job loads into another bank through the same port
    wanted[NextBank] <= 1'b1;
    repeat (3) @(posedge clk);
    live[NextBank]   <= 1'b1;
    wanted[NextBank] <= 1'b0;
    next_data = random_row_data();
    write_row(bank_row(NextBank, 0), next_data, waited);
    if (waited >= Timeout) begin
      fail($sformatf(
           "next job's write waited %0d cycles behind rows for bank %0d", Timeout, LoadBank));
    end else begin
      check_row(bank_row(NextBank, 0), next_data, "next job");

      // The rows queued before the flush have landed, and the bank sleeps again
      wait_asleep(LoadBank, "after the queued rows");
      wanted[LoadBank] <= 1'b1;
      for (int r = 0; r < 2; r++) check_row(bank_row(LoadBank, r), stale[r], "queued row");
      wanted[LoadBank] <= 1'b0;
    end

    if (errors == 0) begin
      $display("PASS tb_spad_pwr LANES=%0d BANKS=%0d BANK_ROWS=%0d", LANES, BANKS, BANK_ROWS);
    end else begin
      $error("FAIL tb_spad_pwr: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #1ms;
    $error("timeout");
    $finish;
  end

endmodule
