// AXI4 subordinate device memory with latency, stalls, error injection and manager checks
module snk_axi_mem
  import snk_tb_pkg::*;
#(
    parameter int unsigned ID_W = 4,
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 512,
    parameter int unsigned MAX_READS = 32,
    parameter int unsigned MAX_WRITES = 16,
    parameter int unsigned MAX_BEATS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic manager_rst_n,

    input  logic              awvalid,
    output logic              awready,
    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic [       3:0] awcache,
    input  logic [       2:0] awprot,
    input  logic              wvalid,
    output logic              wready,
    input  logic [DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic              wlast,
    output logic              bvalid,
    input  logic              bready,
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    input  logic              arvalid,
    output logic              arready,
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic [       3:0] arcache,
    input  logic [       2:0] arprot,
    output logic              rvalid,
    input  logic              rready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExokay = 2'b01;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned SizeBeat = $clog2(DATA_W / 8);

  typedef struct {
    logic [ID_W-1:0]   id;
    longint unsigned   addr;
    int unsigned       beats;
    logic [1:0]        resp;
    longint unsigned   due;
    bit                before_reset;
    int                fault_beat;
    logic [1:0]        fault_resp;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strobe;
    logic                last;
  } wbeat_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0]      resp;
    bit              on_read;
    bit              on_write;
  } error_range_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
  } window_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    int unsigned     cycles;
  } slow_range_t;

  typedef struct {
    bit              armed;
    longint unsigned low;
    longint unsigned high;
    int unsigned     beat;
    logic [1:0]      resp;
  } shot_t;

  // Knobs, set by the tests
  int unsigned read_latency = 20;
  int unsigned write_latency = 10;
  int unsigned ar_stall = 0;
  int unsigned r_stall = 0;
  int unsigned aw_stall = 0;
  int unsigned w_stall = 0;
  int unsigned b_stall = 0;
  int unsigned read_jitter = 0;
  int unsigned write_jitter = 0;
  int unsigned exokay_percent = 0;
  bit check_drain = 1'b1;
  bit check_ready = 1'b1;
  // The memory stores an unknown bit as 0, which can match an expected zero. Gate-level runs set
  // +WRITE_X_CHECK to fail on an unknown byte under a write strobe instead.
  bit check_write_x = 1'b0;
  error_range_t error_ranges[$];
  window_t write_windows[$];
  slow_range_t slow_ranges[$];
  shot_t read_shot;
  shot_t write_shot;

  // Statistics
  longint unsigned cycle = 0;
  longint unsigned read_bursts = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_bursts = 0;
  longint unsigned write_beats = 0;
  longint unsigned error_bursts = 0;
  int unsigned reads_outstanding = 0;
  int unsigned writes_outstanding = 0;
  int unsigned peak_reads = 0;
  int unsigned peak_writes = 0;
  int unsigned owed_before_reset = 0;
  longint unsigned rready_stalls = 0;
  longint unsigned last_read_cycle = 0;
  longint unsigned last_write_cycle = 0;
  longint unsigned bready_stalls = 0;
  longint unsigned r_held_cycles = 0;
  longint unsigned b_held_cycles = 0;
  longint unsigned exokay_beats = 0;
  longint unsigned exokay_responses = 0;
  longint unsigned read_shot_addr = 0;
  longint unsigned write_shot_addr = 0;

  burst_t read_queue[$];
  burst_t aw_queue[$];
  burst_t b_queue[$];
  wbeat_t w_queue[$];
  int unsigned read_beat = 0;
  int unsigned write_beat = 0;

  snk_rand random_source = new(32'h51ed_270b);

  initial check_write_x = $test$plusargs("WRITE_X_CHECK") != 0;

  // Test controls
  function automatic void seed(input int unsigned value);
    random_source = new(value ^ 32'h51ed_270b);
  endfunction

  function automatic void set_latency(input int unsigned read_cycles, input int unsigned write_cycles);
    read_latency = (read_cycles == 0) ? 1 : read_cycles;
    write_latency = (write_cycles == 0) ? 1 : write_cycles;
  endfunction

  function automatic void set_stalls(input int unsigned ar, input int unsigned r, input int unsigned aw,
                                     input int unsigned w, input int unsigned b);
    ar_stall = ar;
    r_stall = r;
    aw_stall = aw;
    w_stall = w;
    b_stall = b;
  endfunction

  // Extra latency drawn per burst. Bursts still complete in order on each channel, but read
  // data and write responses then interleave differently from run to run.
  function automatic void set_jitter(input int unsigned read_cycles, input int unsigned write_cycles);
    read_jitter = read_cycles;
    write_jitter = write_cycles;
  endfunction

  function automatic int unsigned extra_latency(input int unsigned jitter);
    return (jitter == 0) ? 0 : random_source.range(0, jitter);
  endfunction

  function automatic void set_full_bandwidth(input int unsigned read_cycles);
    set_latency(read_cycles, read_cycles / 2);
    set_stalls(0, 0, 0, 0, 0);
  endfunction

  function automatic void add_error_range(input longint unsigned low, input longint unsigned bytes,
                                          input bit decode_error, input bit on_read,
                                          input bit on_write);
    error_range_t range;
    range.low = low;
    range.high = low + bytes - 1;
    range.resp = decode_error ? RespDecerr : RespSlverr;
    range.on_read = on_read;
    range.on_write = on_write;
    error_ranges.push_back(range);
  endfunction

  function automatic void clear_error_ranges();
    error_ranges.delete();
  endfunction

  // One-shot faults. The next read burst whose address lies in the range answers one beat (the
  // last if the burst is shorter) with SLVERR or DECERR and the others as usual, and the next
  // write burst there gets an error response. The address that failed is kept for the test.
  function automatic void arm_read_fault(input longint unsigned low, input longint unsigned bytes,
                                         input int unsigned beat, input bit decode_error);
    read_shot.armed = 1;
    read_shot.low = low;
    read_shot.high = low + bytes - 1;
    read_shot.beat = beat;
    read_shot.resp = decode_error ? RespDecerr : RespSlverr;
  endfunction

  function automatic void arm_write_fault(input longint unsigned low, input longint unsigned bytes,
                                          input bit decode_error);
    write_shot.armed = 1;
    write_shot.low = low;
    write_shot.high = low + bytes - 1;
    write_shot.beat = 0;
    write_shot.resp = decode_error ? RespDecerr : RespSlverr;
  endfunction

  function automatic void disarm_faults();
    read_shot.armed = 0;
    write_shot.armed = 0;
  endfunction

  // A share of successful read beats and write responses answered EXOKAY, which the engine
  // must take as success
  function automatic void set_exokay(input int unsigned percent);
    exokay_percent = percent;
  endfunction

  function automatic logic [1:0] success_resp(input logic [1:0] resp, input bit is_read);
    if (resp != RespOkay || !random_source.chance(exokay_percent)) return resp;
    if (is_read) exokay_beats++;
    else exokay_responses++;
    return RespExokay;
  endfunction

  // Reads that touch a slow range come back late. Read data stays in order, so every burst
  // behind such a read waits as well.
  function automatic void add_slow_range(input longint unsigned low, input longint unsigned bytes,
                                         input int unsigned cycles);
    slow_range_t range;
    range.low = low;
    range.high = low + bytes - 1;
    range.cycles = cycles;
    slow_ranges.push_back(range);
  endfunction

  function automatic void clear_slow_ranges();
    slow_ranges.delete();
  endfunction

  function automatic int unsigned slow_cycles(input longint unsigned addr, input int unsigned beats);
    longint unsigned last = addr + beats * BeatBytes - 1;
    foreach (slow_ranges[i])
      if (addr <= slow_ranges[i].high && last >= slow_ranges[i].low) return slow_ranges[i].cycles;
    return 0;
  endfunction

  // An empty list allows every write
  function automatic void add_write_window(input longint unsigned low, input longint unsigned bytes);
    window_t window;
    window.low = low;
    window.high = low + bytes - 1;
    write_windows.push_back(window);
  endfunction

  function automatic void clear_write_windows();
    write_windows.delete();
  endfunction

  function automatic bit idle();
    return read_queue.size() == 0 && aw_queue.size() == 0 && b_queue.size() == 0 &&
        w_queue.size() == 0 && !rvalid && !bvalid;
  endfunction

  function automatic void report();
    note("axi_mem", $sformatf(
         "read bursts %0d beats %0d, write bursts %0d beats %0d, peak outstanding %0d reads %0d writes, %0d error bursts",
         read_bursts, read_beats, write_bursts, write_beats, peak_reads, peak_writes, error_bursts));
    if (rready_stalls != 0 || bready_stalls != 0)
      note("axi_mem", $sformatf("RREADY low on %0d owed beats, BREADY low on %0d owed responses",
                                rready_stalls, bready_stalls));
    if (r_held_cycles != 0 || b_held_cycles != 0)
      note("axi_mem", $sformatf("read data held back %0d cycles, write responses held back %0d cycles",
                                r_held_cycles, b_held_cycles));
  endfunction

  function automatic logic [1:0] range_resp(input longint unsigned addr, input int unsigned beats,
                                           input bit is_read);
    longint unsigned last = addr + beats * BeatBytes - 1;
    foreach (error_ranges[i]) begin
      if ((is_read ? error_ranges[i].on_read : error_ranges[i].on_write) &&
          addr <= error_ranges[i].high && last >= error_ranges[i].low)
        return error_ranges[i].resp;
    end
    return RespOkay;
  endfunction

  // Address phase checks shared by AR and AW
  function automatic void check_address(input string channel, input longint unsigned addr,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst, input logic [ID_W-1:0] id,
                                        input logic [3:0] cache, input logic [2:0] prot);
    longint unsigned bytes = (longint'(len) + 1) * BeatBytes;
    if (id !== '0 || cache !== 4'd0 || prot !== 3'd0)
      fail("axi_mem", $sformatf("%s at %h with id %0d cache %0d prot %0d, all must be 0", channel,
                                addr, id, cache, prot));
    if (burst !== BurstIncr)
      fail("axi_mem", $sformatf("%s burst type %0d at %h, only INCR is used", channel, burst, addr));
    if (size !== SizeBeat[2:0])
      fail("axi_mem", $sformatf("%s size %0d at %h, beats must be %0d bytes", channel, size, addr,
                                BeatBytes));
    if (int'(len) + 1 > MAX_BEATS)
      fail("axi_mem", $sformatf("%s burst of %0d beats at %h exceeds %0d", channel, len + 1, addr,
                                MAX_BEATS));
    if (addr % BeatBytes != 0)
      fail("axi_mem", $sformatf("%s address %h not beat aligned", channel, addr));
    if ((addr % 4096) + bytes > 4096)
      fail("axi_mem", $sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, addr, len + 1));
  endfunction

  function automatic bit in_write_window(input longint unsigned addr);
    if (write_windows.size() == 0) return 1'b1;
    foreach (write_windows[i])
      if (addr >= write_windows[i].low && addr + BeatBytes - 1 <= write_windows[i].high) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_write_known(input longint unsigned addr, input wbeat_t beat);
    int unsigned unknown_bytes = 0;
    int first = -1;
    if ($isunknown(beat.strobe)) begin
      fail("axi_mem", $sformatf("write beat at %h has WSTRB %h", addr, beat.strobe));
      return;
    end
    for (int i = 0; i < DATA_W / 8; i++) begin
      if (beat.strobe[i] && $isunknown(beat.data[8*i+:8])) begin
        if (first < 0) first = i;
        unknown_bytes++;
      end
    end
    if (unknown_bytes != 0)
      fail("axi_mem", $sformatf("write beat at %h has %0d unknown bytes under its strobe, first at %h",
                                addr, unknown_bytes, addr + first));
  endfunction

  // Held payloads for the stability checks
  bit ar_hold = 0;
  bit aw_hold = 0;
  bit w_hold = 0;
  logic [ID_W+ADDR_W+8+3+2+4+3-1:0] ar_held;
  logic [ID_W+ADDR_W+8+3+2+4+3-1:0] aw_held;
  logic [DATA_W+DATA_W/8:0] w_held;

  always @(posedge clk) begin
    burst_t burst;
    wbeat_t beat;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    bit manager_in_reset;
    bit due;
    bit held;

    cycle++;
    manager_in_reset = (manager_rst_n !== 1'b1);

    if (!rst_n) begin
      read_queue.delete();
      aw_queue.delete();
      b_queue.delete();
      w_queue.delete();
      read_beat = 0;
      write_beat = 0;
      reads_outstanding = 0;
      writes_outstanding = 0;
      owed_before_reset = 0;
      ar_hold = 0;
      aw_hold = 0;
      w_hold = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      bid <= '0;
      bresp <= '0;
    end else begin

      // Manager quiet in reset
      if (manager_in_reset) begin
        if (arvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0)
          fail("axi_mem", $sformatf("manager drives valid (ar %b aw %b w %b) while in reset", arvalid,
                                    awvalid, wvalid));
        ar_hold = 0;
        aw_hold = 0;
        w_hold = 0;
        foreach (read_queue[i]) read_queue[i].before_reset = 1;
        foreach (aw_queue[i]) aw_queue[i].before_reset = 1;
        foreach (b_queue[i]) b_queue[i].before_reset = 1;
      end else begin
        if (ar_hold && (arvalid !== 1'b1 || {arid, araddr, arlen, arsize, arburst, arcache, arprot} !== ar_held))
          fail("axi_mem", "AR valid dropped or payload changed before ready");
        if (aw_hold && (awvalid !== 1'b1 || {awid, awaddr, awlen, awsize, awburst, awcache, awprot} !== aw_held))
          fail("axi_mem", "AW valid dropped or payload changed before ready");
        if (w_hold && (wvalid !== 1'b1 || {wdata, wstrb, wlast} !== w_held))
          fail("axi_mem", "W valid dropped or payload changed before ready");
        // RREADY may stall read data, except for data owed from before an engine reset, which
        // the engine must drain; count every stalled cycle but report only the first
        if (rvalid && rready !== 1'b1) begin
          if (check_ready && read_queue[0].before_reset && rready_stalls == 0)
            fail("axi_mem", $sformatf("RREADY low while draining data owed from before a reset (beat at %h)",
                                      read_queue[0].addr + read_beat * BeatBytes));
          rready_stalls++;
        end
        if (check_ready && bvalid && bready !== 1'b1) begin
          if (bready_stalls == 0) fail("axi_mem", "BREADY low while a write response is owed");
          bready_stalls++;
        end
        ar_hold = arvalid && !arready;
        aw_hold = awvalid && !awready;
        w_hold = wvalid && !wready;
        ar_held = {arid, araddr, arlen, arsize, arburst, arcache, arprot};
        aw_held = {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
        w_held = {wdata, wstrb, wlast};
      end

      // Read address
      if (arvalid === 1'b1 && arready) begin
        check_address("AR", araddr, arlen, arsize, arburst, arid, arcache, arprot);
        if (check_drain && owed_before_reset != 0)
          fail("axi_mem", $sformatf("AR at %h while %0d responses from before the reset are owed",
                                    araddr, owed_before_reset));
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = arlen + 1;
        burst.resp = range_resp(araddr, arlen + 1, 1'b1);
        burst.due = cycle + read_latency + extra_latency(read_jitter) + slow_cycles(araddr, arlen + 1);
        burst.before_reset = manager_in_reset;
        burst.fault_beat = -1;
        if (read_shot.armed && araddr >= read_shot.low && araddr <= read_shot.high) begin
          burst.fault_beat = (read_shot.beat > arlen) ? int'(arlen) : int'(read_shot.beat);
          burst.fault_resp = read_shot.resp;
          read_shot.armed = 0;
          read_shot_addr = araddr + burst.fault_beat * BeatBytes;
        end
        read_queue.push_back(burst);
        read_bursts++;
        reads_outstanding++;
        if (burst.resp != RespOkay || burst.fault_beat >= 0) error_bursts++;
        if (reads_outstanding > peak_reads) peak_reads = reads_outstanding;
        if (reads_outstanding > MAX_READS)
          fail("axi_mem", $sformatf("%0d reads outstanding, limit %0d", reads_outstanding, MAX_READS));
      end

      // Read data
      if (rvalid && rready === 1'b1) begin
        read_beats++;
        last_read_cycle = cycle;
        read_beat++;
        if (read_beat == read_queue[0].beats) begin
          if (read_queue[0].before_reset) owed_before_reset--;
          void'(read_queue.pop_front());
          read_beat = 0;
          reads_outstanding--;
        end
      end
      if (!rvalid || rready === 1'b1) begin
        due = read_queue.size() != 0 && read_queue[0].due <= cycle;
        held = due && random_source.chance(r_stall);
        if (held) r_held_cycles++;
        if (due && !held) begin
          snk_tb_mem_read_beat(read_queue[0].addr + read_beat * BeatBytes, data);
          rvalid <= 1'b1;
          rid <= read_queue[0].id;
          rdata <= data;
          rresp <= (int'(read_beat) == read_queue[0].fault_beat) ? read_queue[0].fault_resp :
              success_resp(read_queue[0].resp, 1'b1);
          rlast <= (read_beat + 1 == read_queue[0].beats);
        end else begin
          rvalid <= 1'b0;
          rdata <= 'x;
          rlast <= 1'b0;
        end
      end

      // Write address and data
      if (awvalid === 1'b1 && awready) begin
        check_address("AW", awaddr, awlen, awsize, awburst, awid, awcache, awprot);
        if (check_drain && owed_before_reset != 0)
          fail("axi_mem", $sformatf("AW at %h while %0d responses from before the reset are owed",
                                    awaddr, owed_before_reset));
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = awlen + 1;
        burst.resp = range_resp(awaddr, awlen + 1, 1'b0);
        burst.due = 0;
        burst.before_reset = manager_in_reset;
        burst.fault_beat = -1;
        if (write_shot.armed && awaddr >= write_shot.low && awaddr <= write_shot.high) begin
          burst.resp = write_shot.resp;
          write_shot.armed = 0;
          write_shot_addr = awaddr;
        end
        aw_queue.push_back(burst);
        write_bursts++;
        writes_outstanding++;
        if (burst.resp != RespOkay) error_bursts++;
        if (writes_outstanding > peak_writes) peak_writes = writes_outstanding;
        if (writes_outstanding > MAX_WRITES)
          fail("axi_mem", $sformatf("%0d writes outstanding, limit %0d", writes_outstanding,
                                    MAX_WRITES));
      end
      if (wvalid === 1'b1 && wready) begin
        beat.data = wdata;
        beat.strobe = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
      end

      // Match data beats to bursts; W may run ahead of AW
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        beat = w_queue.pop_front();
        if (beat.last !== (write_beat + 1 == aw_queue[0].beats))
          fail("axi_mem", $sformatf("WLAST %b on beat %0d of a %0d-beat burst at %h", beat.last,
                                    write_beat, aw_queue[0].beats, aw_queue[0].addr));
        if (!in_write_window(aw_queue[0].addr + write_beat * BeatBytes))
          fail("axi_mem", $sformatf("write to %h outside the regions the job may write",
                                    aw_queue[0].addr + write_beat * BeatBytes));
        if (aw_queue[0].resp == RespOkay) begin
          if (check_write_x) check_write_known(aw_queue[0].addr + write_beat * BeatBytes, beat);
          snk_tb_mem_write_beat(aw_queue[0].addr + write_beat * BeatBytes, beat.data, beat.strobe);
        end
        write_beats++;
        last_write_cycle = cycle;
        write_beat++;
        if (write_beat == aw_queue[0].beats) begin
          burst = aw_queue.pop_front();
          burst.due = cycle + write_latency + extra_latency(write_jitter);
          b_queue.push_back(burst);
          write_beat = 0;
        end
      end

      // Write response
      if (bvalid && bready === 1'b1) begin
        if (b_queue[0].before_reset) owed_before_reset--;
        void'(b_queue.pop_front());
        writes_outstanding--;
      end
      if (!bvalid || bready === 1'b1) begin
        due = b_queue.size() != 0 && b_queue[0].due <= cycle;
        held = due && random_source.chance(b_stall);
        if (held) b_held_cycles++;
        if (due && !held) begin
          bvalid <= 1'b1;
          bid <= b_queue[0].id;
          bresp <= success_resp(b_queue[0].resp, 1'b0);
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Responses owed from before a manager reset
      if (manager_in_reset) begin
        owed_before_reset = read_queue.size() + aw_queue.size() + b_queue.size();
      end

      // Ready for the next cycle
      arready <= !random_source.chance(ar_stall);
      awready <= !random_source.chance(aw_stall);
      wready <= !random_source.chance(w_stall);
    end
  end

endmodule
