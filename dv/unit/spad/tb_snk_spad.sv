// Scratchpad unit testbench with a behavioral reference memory of logical rows
module tb_snk_spad;
  import snk_pkg::*;

  parameter int unsigned LANES = 8;
  parameter int unsigned BANKS = 8;
  parameter int unsigned BANK_ROWS = 16;

  localparam int unsigned RowW = LANES * CoeffW;
  localparam int unsigned HalfW = RowW / 2;
  localparam int unsigned TotalRows = BANKS * BANK_ROWS;
  localparam int unsigned RowBits = $clog2(BANK_ROWS);
  localparam int unsigned TotalBits = $clog2(TotalRows);
  localparam int unsigned Ports = 8;

  // Port numbers
  localparam int DmaRd = 0;
  localparam int NttRd = 1;
  localparam int LanesRd = 2;
  localparam int BconvRd = 3;
  localparam int DmaWr = 4;
  localparam int NttWr = 5;
  localparam int LanesWr = 6;
  localparam int BconvWr = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Interfaces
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

  // Requests as the testbench sees them
  typedef struct {
    int unsigned row;
    bit pair;
    int unsigned row_b;
    bit half;
    logic [RowW-1:0] data;
  } request_t;

  logic [Ports-1:0] t_valid;
  logic [Ports-1:0] t_ready;
  logic [Ports-1:0][SpadRowW-1:0] t_row;
  logic [Ports-1:0] t_pair;
  logic [Ports-1:0][SpadRowW-1:0] t_row_b;
  logic [Ports-1:0] t_half;
  logic [Ports-1:0][RowW-1:0] t_data;
  logic [3:0] t_rsp_valid;
  logic [3:0][RowW-1:0] t_rsp_data;

  for (genvar i = 0; i < 4; i++) begin : g_if
    assign rd_if[i].req_valid = t_valid[i];
    assign rd_if[i].req_row = t_row[i];
    assign rd_if[i].req_pair = t_pair[i];
    assign rd_if[i].req_row_b = t_row_b[i];
    assign rd_if[i].req_half = t_half[i];
    assign t_ready[i] = rd_if[i].req_ready;
    assign t_rsp_valid[i] = rd_if[i].rsp_valid;
    assign t_rsp_data[i] = rd_if[i].rsp_data;
    assign wr_if[i].req_valid = t_valid[4+i];
    assign wr_if[i].req_row = t_row[4+i];
    assign wr_if[i].req_pair = t_pair[4+i];
    assign wr_if[i].req_row_b = t_row_b[4+i];
    assign wr_if[i].req_half = t_half[4+i];
    assign wr_if[i].req_data = t_data[4+i];
    assign t_ready[4+i] = wr_if[i].req_ready;
  end

  logic [BANKS-1:0] bank_sleep;
  assign pwr.bank_sleep = bank_sleep;

  // Reference memory and per-port state
  logic [RowW-1:0] ref_mem[int unsigned];
  request_t queue[Ports][$];
  logic [RowW-1:0] expected[4][$];
  int unsigned rate[Ports];
  int unsigned stalls[Ports];
  int unsigned accepted[Ports];
  int unsigned responses[4];
  int unsigned errors = 0;

  function automatic logic [HalfW-1:0] half_of(logic [RowW-1:0] row, bit half);
    return half ? row[HalfW+:HalfW] : row[0+:HalfW];
  endfunction

  function automatic logic [RowW-1:0] model_read(request_t r);
    if (!ref_mem.exists(r.row) || (r.pair && !ref_mem.exists(r.row_b))) begin
      $error("testbench reads unwritten row %0d", r.row);
      return 'x;
    end
    if (!r.pair) begin
      return ref_mem[r.row];
    end
    return {half_of(ref_mem[r.row_b], r.half), half_of(ref_mem[r.row], r.half)};
  endfunction

  function automatic void model_write(request_t r);
    logic [RowW-1:0] old;
    if (!r.pair) begin
      ref_mem[r.row] = r.data;
      return;
    end
    old = ref_mem.exists(r.row) ? ref_mem[r.row] : '0;
    if (r.half) old[HalfW+:HalfW] = r.data[0+:HalfW];
    else old[0+:HalfW] = r.data[0+:HalfW];
    ref_mem[r.row] = old;
    old = ref_mem.exists(r.row_b) ? ref_mem[r.row_b] : '0;
    if (r.half) old[HalfW+:HalfW] = r.data[HalfW+:HalfW];
    else old[0+:HalfW] = r.data[HalfW+:HalfW];
    ref_mem[r.row_b] = old;
  endfunction

  function automatic logic [RowW-1:0] random_row_data();
    logic [RowW-1:0] value;
    for (int i = 0; i < RowW; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  // Drivers: present the queue head, take it away when accepted
  for (genvar p = 0; p < Ports; p++) begin : g_drive
    always @(posedge clk) begin
      if (!rst_n) begin
        t_valid[p] <= 1'b0;
      end else begin
        if (t_valid[p] && t_ready[p]) begin
          request_t r;
          r = queue[p].pop_front();
          if (p >= 4) model_write(r);
          else expected[p].push_back(model_read(r));
          accepted[p]++;
        end
        if (t_valid[p] && !t_ready[p]) begin
          stalls[p]++;
        end else if (queue[p].size() != 0 && ($urandom % 100) < rate[p]) begin
          request_t r;
          r = queue[p][0];
          t_valid[p] <= 1'b1;
          t_row[p]   <= SpadRowW'(r.row);
          t_pair[p]  <= r.pair;
          t_row_b[p] <= SpadRowW'(r.row_b);
          t_half[p]  <= r.half;
          t_data[p]  <= r.data;
        end else begin
          t_valid[p] <= 1'b0;
        end
      end
    end
  end

  // Response checks
  for (genvar p = 0; p < 4; p++) begin : g_check
    always @(posedge clk) begin
      if (rst_n && t_rsp_valid[p]) begin
        logic [RowW-1:0] want;
        if (expected[p].size() == 0) begin
          $error("port %0d: response with no request", p);
          errors++;
        end else begin
          want = expected[p].pop_front();
          if (t_rsp_data[p] !== want) begin
            $error("port %0d: response %0d mismatch: got %h want %h", p, responses[p],
                   t_rsp_data[p], want);
            errors++;
          end
        end
        responses[p]++;
      end
    end
  end

  // Helpers
  task automatic wait_idle(int unsigned limit = 200000);
    int unsigned waited = 0;
    bit busy;
    do begin
      @(posedge clk);
      waited++;
      busy = t_valid != '0;
      for (int p = 0; p < Ports; p++) busy |= queue[p].size() != 0;
      for (int p = 0; p < 4; p++) busy |= expected[p].size() != 0;
    end while (busy && waited < limit);
    if (busy) begin
      $error("traffic did not drain in %0d cycles", limit);
      errors++;
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic clear_stalls();
    for (int p = 0; p < Ports; p++) stalls[p] = 0;
  endtask

  task automatic expect_no_stall(int p, string what);
    if (stalls[p] != 0) begin
      $error("%s: port %0d stalled %0d cycles", what, p, stalls[p]);
      errors++;
    end
  endtask

  function automatic request_t whole(int unsigned row, logic [RowW-1:0] data = '0);
    request_t r;
    r.row   = row;
    r.pair  = 1'b0;
    r.row_b = 0;
    r.half  = 1'b0;
    r.data  = data;
    return r;
  endfunction

  function automatic request_t paired(int unsigned row, int unsigned row_b, bit half,
                                      logic [RowW-1:0] data = '0);
    request_t r;
    r.row   = row;
    r.pair  = 1'b1;
    r.row_b = row_b;
    r.half  = half;
    r.data  = data;
    return r;
  endfunction

  task automatic read_all_back(int p);
    for (int unsigned r = 0; r < TotalRows; r++) queue[p].push_back(whole(r));
    wait_idle();
  endtask

  // Stimulus
  initial begin
    int unsigned perm[];
    int unsigned cycles;

    t_valid = '0;
    bank_sleep = '0;
    for (int p = 0; p < Ports; p++) rate[p] = 100;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Fill with whole rows and read back, one a cycle
    clear_stalls();
    for (int unsigned r = 0; r < TotalRows; r++)
    queue[DmaWr].push_back(whole(r, random_row_data()));
    wait_idle();
    expect_no_stall(DmaWr, "fill");
    clear_stalls();
    read_all_back(DmaRd);
    expect_no_stall(DmaRd, "whole-row read");

    // Every NTT stride, reads then writes
    for (int k = 0; k < TotalBits; k++) begin
      clear_stalls();
      for (int unsigned r = 0; r < TotalRows; r++) begin
        if (r[k] == 1'b0) begin
          queue[NttRd].push_back(paired(r, r + (1 << k), 1'b0));
          queue[NttRd].push_back(paired(r, r + (1 << k), 1'b1));
        end
      end
      wait_idle();
      expect_no_stall(NttRd, $sformatf("stride %0d read", k));
      clear_stalls();
      for (int unsigned r = 0; r < TotalRows; r++) begin
        if (r[k] == 1'b0) begin
          queue[NttWr].push_back(paired(r, r + (1 << k), 1'b0, random_row_data()));
          queue[NttWr].push_back(paired(r, r + (1 << k), 1'b1, random_row_data()));
        end
      end
      wait_idle();
      expect_no_stall(NttWr, $sformatf("stride %0d write", k));
    end
    clear_stalls();
    read_all_back(NttRd);
    expect_no_stall(NttRd, "read after strides");

    // Automorphism-like permutation of whole rows
    perm = new[TotalRows];
    foreach (perm[i]) perm[i] = i;
    perm.shuffle();
    clear_stalls();
    foreach (perm[i]) queue[LanesRd].push_back(whole(perm[i]));
    wait_idle();
    expect_no_stall(LanesRd, "permuted read");
    perm.shuffle();
    clear_stalls();
    foreach (perm[i]) queue[LanesWr].push_back(whole(perm[i], random_row_data()));
    wait_idle();
    expect_no_stall(LanesWr, "permuted write");
    read_all_back(LanesRd);

    // Ports on banks of their own run together without a stall, because a
    // request waits only for writes queued on another port to its half-banks
    clear_stalls();
    for (int unsigned r = 0; r < BANK_ROWS; r++) begin
      queue[DmaWr].push_back(whole(r, random_row_data()));
      queue[NttWr].push_back(whole(BANK_ROWS + r, random_row_data()));
      queue[LanesRd].push_back(whole(2 * BANK_ROWS + r));
      queue[BconvRd].push_back(whole(3 * BANK_ROWS + r));
    end
    wait_idle();
    expect_no_stall(DmaWr, "write beside other banks' traffic");
    expect_no_stall(NttWr, "write beside other banks' traffic");
    expect_no_stall(LanesRd, "read beside other banks' writes");
    expect_no_stall(BconvRd, "read beside other banks' writes");

    // Writes held by a sleeping bank hold back no read of another bank
    bank_sleep[2] <= 1'b1;
    repeat (4) @(posedge clk);
    for (int unsigned r = 0; r < 4; r++)
    queue[DmaWr].push_back(whole(2 * BANK_ROWS + r, random_row_data()));
    repeat (8) @(posedge clk);
    for (int unsigned r = 0; r < 8; r++) queue[LanesRd].push_back(whole(4 * BANK_ROWS + r));
    repeat (40) @(posedge clk);
    if (queue[LanesRd].size() != 0 || expected[LanesRd].size() != 0) begin
      $error("reads of bank 4 waited for writes held by sleeping bank 2");
      errors++;
    end
    bank_sleep[2] <= 1'b0;
    wait_idle();

    // Two requesters on one bank are both served
    cycles = 0;
    for (int unsigned r = 0; r < BANK_ROWS; r++) begin
      queue[DmaRd].push_back(whole(r));
      queue[BconvRd].push_back(whole(BANK_ROWS - 1 - r));
      queue[DmaWr].push_back(whole(BANK_ROWS + r, random_row_data()));
      queue[BconvWr].push_back(whole(2 * BANK_ROWS - 1 - r, random_row_data()));
    end
    fork
      begin
        wait_idle();
      end
      begin
        while (queue[DmaRd].size() != 0 || queue[BconvRd].size() != 0) begin
          @(posedge clk);
          cycles++;
        end
      end
    join
    if (accepted[DmaRd] == 0 || cycles < BANK_ROWS * 2 - 2) begin
      $error("shared bank: two readers took %0d cycles for %0d rows each", cycles, BANK_ROWS);
      errors++;
    end
    read_all_back(DmaRd);

    // A write to a sleeping bank lands after the wake
    bank_sleep[2] <= 1'b1;
    repeat (4) @(posedge clk);
    for (int unsigned r = 0; r < 4; r++)
    queue[DmaWr].push_back(whole(2 * BANK_ROWS + r, random_row_data()));
    repeat (40) @(posedge clk);
    if (queue[DmaWr].size() == 0) begin
      $error("writes to a sleeping bank did not wait");
      errors++;
    end
    // Reads from another port, accepted after the first two writes, must see them
    if (queue[DmaWr].size() > 2) begin
      $error("writes to a sleeping bank were not queued");
      errors++;
    end
    queue[LanesRd].push_back(whole(2 * BANK_ROWS + 0));
    queue[LanesRd].push_back(paired(2 * BANK_ROWS + 1, 2 * BANK_ROWS + 0, 1'b1));
    repeat (10) @(posedge clk);
    bank_sleep[2] <= 1'b0;
    wait_idle();
    read_all_back(DmaRd);

    // Sleep raised and released under a stream of reads
    for (int unsigned r = 0; r < BANK_ROWS; r++) queue[LanesRd].push_back(whole(3 * BANK_ROWS + r));
    repeat (BANK_ROWS / 2) @(posedge clk);
    bank_sleep[3] <= 1'b1;
    repeat (30) @(posedge clk);
    bank_sleep[3] <= 1'b0;
    wait_idle();

    // A read accepted the cycle after a write to the same row on another port
    // sees the write
    for (int unsigned r = 0; r < 16; r++) begin
      int unsigned row;
      row = (r % BANKS) * BANK_ROWS + (r / BANKS) % BANK_ROWS;
      queue[NttWr].push_back(whole(row, random_row_data()));
      @(posedge clk);
      queue[BconvRd].push_back(whole(row));
      @(posedge clk);
    end
    wait_idle();

    // Short sleep pulses on a bank under reads and writes. The bank's ready is
    // a cycle late, so grants arrive as bank_sleep rises.
    for (int unsigned width = 1; width <= 6; width++) begin
      // Reads take the low rows and writes the high rows, because a write
      // accepted after a read on another port may pass it
      for (int unsigned r = 0; r < BANK_ROWS; r++) begin
        queue[DmaRd].push_back(whole(5 * BANK_ROWS + r % (BANK_ROWS / 2)));
        queue[LanesWr].push_back(
            whole(5 * BANK_ROWS + BANK_ROWS / 2 + r % (BANK_ROWS / 2), random_row_data()));
      end
      repeat (width + 1) @(posedge clk);
      bank_sleep[5] <= 1'b1;
      repeat (width) @(posedge clk);
      bank_sleep[5] <= 1'b0;
      wait_idle();
    end

    // A read held by a sleeping bank returns WakeCycles + 7 cycles after the
    // cycle in which the sleep is released
    begin
      int unsigned release_cycle;
      int unsigned wake_latency;
      bank_sleep[4] <= 1'b1;
      repeat (8) @(posedge clk);
      queue[LanesRd].push_back(whole(4 * BANK_ROWS + 1));
      repeat (12) @(posedge clk);
      bank_sleep[4] <= 1'b0;
      release_cycle = cycle;
      do @(posedge clk); while (t_rsp_valid[LanesRd] !== 1'b1 && cycle - release_cycle < 200);
      wake_latency = cycle - release_cycle - 1;
      if (wake_latency != WakeCycles + 7) begin
        $error("read held by a sleeping bank returned %0d cycles after the release, not %0d",
               wake_latency, WakeCycles + 7);
        errors++;
      end
      wait_idle();
    end

    // Random traffic on all ports; writes and reads use opposite halves of
    // each bank by the top in-bank row bit, swapped every phase
    for (int phase = 0; phase < 8; phase++) begin
      for (int p = 0; p < Ports; p++) rate[p] = 30 + $urandom % 71;
      for (int p = 0; p < Ports; p++) begin
        for (int n = 0; n < 200; n++) begin
          int unsigned row;
          int unsigned k;
          bit pick_pair;
          row = $urandom % TotalRows;
          row[RowBits-1] = (p >= 4) ? phase[0] : !phase[0];
          pick_pair = $urandom % 2;
          k = $urandom % TotalBits;
          if (k == RowBits - 1) k = 0;
          // Each write port keeps to its own banks so that writes never race
          if (p >= 4) begin
            row[RowBits+:2] = 2'(p - 4);
            if (k == RowBits || k == RowBits + 1) k = 0;
          end
          row[k] = 1'b0;
          if (pick_pair) begin
            queue[p].push_back(paired(row, row + (1 << k), $urandom % 2, random_row_data()));
          end else begin
            queue[p].push_back(whole(row, random_row_data()));
          end
        end
      end
      fork
        wait_idle();
        begin
          repeat (60) begin
            int b;
            b = $urandom % BANKS;
            repeat ($urandom % 20) @(posedge clk);
            bank_sleep[b] <= 1'b1;
            repeat ($urandom % 40) @(posedge clk);
            bank_sleep[b] <= 1'b0;
          end
        end
      join
    end
    read_all_back(BconvRd);

    for (int p = 0; p < 4; p++) begin
      if (responses[p] != accepted[p]) begin
        $error("port %0d: %0d requests, %0d responses", p, accepted[p], responses[p]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS tb_snk_spad LANES=%0d BANKS=%0d BANK_ROWS=%0d", LANES, BANKS, BANK_ROWS);
    end else begin
      $error("FAIL tb_snk_spad: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50ms;
    $error("timeout");
    $finish;
  end

endmodule
