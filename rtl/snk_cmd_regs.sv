// Register file of the command unit behind its AXI4-Lite port. We hold one
// write and one read at a time. Write data is taken only from the cycle after
// its address, so WREADY comes from registers alone, and the write is applied
// once both are held. The held addresses, data and owed responses survive an
// engine reset and are cleared only by a cold reset, so every address taken
// before a reset still gets its one response after the release.
module snk_cmd_regs
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned MAX_LIMBS = DefaultMaxLimbs,
    parameter int unsigned RING_IDX_W = 15,
    parameter int unsigned COUNTER_W = 64,
    parameter int unsigned NUM_COUNTERS = 8,
    parameter int unsigned COLD_RESET_CYCLES = ColdResetCycles
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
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
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // Port blocked while quiescent
    input  logic quiescent,
    output logic port_busy,

    // Control to the unit
    output logic                  enable,
    output logic                  abort_req,
    output logic                  clear_error_req,
    output logic                  perf_clear,
    output logic                  ring_reset,
    output logic [  AxiAddrW-1:6] ring_base,
    output logic [RING_IDX_W-1:0] ring_mask,
    output logic [RING_IDX_W-1:0] ring_tail,
    output logic [  AxiAddrW-1:6] cpl_base,

    // Status from the unit
    input logic                  status_busy,
    input logic                  status_running,
    input logic                  status_halted,
    input logic [           4:0] status_queue_level,
    input err_e                  status_error,
    input logic [RING_IDX_W-1:0] ring_head,
    input logic [RING_IDX_W-1:0] cpl_index,

    // Interrupt events and line
    input  logic done_event,
    input  logic error_event,
    output logic irq_pending,
    output logic irq,

    // Performance counters; a set carry is still owed to the high word
    input logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] counters,
    input logic [NUM_COUNTERS-1:0]                counter_carry
);

  // Register offsets
  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegVersion = 12'h004;
  localparam logic [AxilAddrW-1:0] RegBuild0 = 12'h008;
  localparam logic [AxilAddrW-1:0] RegBuild1 = 12'h00C;
  localparam logic [AxilAddrW-1:0] RegCtrl = 12'h010;
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h014;
  localparam logic [AxilAddrW-1:0] RegRingBaseLo = 12'h020;
  localparam logic [AxilAddrW-1:0] RegRingBaseHi = 12'h024;
  localparam logic [AxilAddrW-1:0] RegRingSize = 12'h028;
  localparam logic [AxilAddrW-1:0] RegRingHead = 12'h02C;
  localparam logic [AxilAddrW-1:0] RegRingTail = 12'h030;
  localparam logic [AxilAddrW-1:0] RegCplIndex = 12'h034;
  localparam logic [AxilAddrW-1:0] RegCplBaseLo = 12'h038;
  localparam logic [AxilAddrW-1:0] RegCplBaseHi = 12'h03C;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h040;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h044;
  localparam logic [AxilAddrW-1:0] RegPerfBase = 12'h100;

  localparam logic [AxilDataW-1:0] IdValue = 32'h534E_4B46;
  localparam logic [AxilDataW-1:0] VersionValue = 32'h0001_0000;
  localparam logic [RING_IDX_W-1:0] RingMaskReset = RING_IDX_W'(15);
  localparam int unsigned PerfSelW = $clog2(NUM_COUNTERS);
  localparam int unsigned HalfW = COUNTER_W / 2;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // CTRL and IRQ bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned CtrlClearError = 2;
  localparam int unsigned CtrlPerfClear = 3;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;

  // Cold reset, found as the mover finds it, from rst_n and its earlier values.
  // The port's record below is cleared only here and holds still while rst_n
  // is low, so an engine reset neither loses nor repeats an access.
  logic [COLD_RESET_CYCLES-2:0] reset_history;
  logic                         cold;

  always_ff @(posedge clk) begin
    reset_history <= {reset_history[COLD_RESET_CYCLES-3:0], rst_n};
  end

  assign cold = !rst_n && reset_history == '0;

  // Write channel capture
  logic                 aw_held;
  logic [AxilAddrW-1:0] aw_addr;
  logic                 w_held;
  logic [AxilDataW-1:0] w_data;
  logic [          3:0] w_strb;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 write_now;
  logic                 bvalid_q;

  assign s_axil_awready = rst_n && !quiescent && !aw_held && !bvalid_q;
  assign s_axil_wready = rst_n && !quiescent && aw_held && !w_held;
  assign aw_fire = s_axil_awvalid && s_axil_awready;

  // Registers are whole words
  logic unused_byte_offset;
  assign unused_byte_offset = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};
  assign w_fire = s_axil_wvalid && s_axil_wready;

  // A held write is finished whatever the Q-channel state, because its
  // address was accepted before
  assign write_now = rst_n && aw_held && w_held;

  always_ff @(posedge clk) begin
    if (cold) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else if (rst_n) begin
      if (aw_fire) begin
        aw_held <= 1'b1;
      end else if (write_now) begin
        aw_held <= 1'b0;
      end
      if (w_fire) begin
        w_held <= 1'b1;
      end else if (write_now) begin
        w_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr <= {s_axil_awaddr[AxilAddrW-1:2], 2'b00};
    end
    if (w_fire) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // Write decode
  logic [           1:0] write_resp;
  logic                  write_ok;
  logic                  locked;
  logic                  size_legal;
  logic                  tail_legal;

  logic                  enable_q;
  logic [  AxiAddrW-1:6] ring_base_q;
  logic [RING_IDX_W-1:0] ring_mask_q;
  logic [RING_IDX_W-1:0] ring_tail_q;
  logic [  AxiAddrW-1:6] cpl_base_q;
  logic [           1:0] irq_enable_q;
  logic [           1:0] irq_status_q;

  assign locked = enable_q || status_busy;
  // A power of two written without $onehot, which the proofs' front end does not read
  assign size_legal = (w_data != '0) && ((w_data & (w_data - 1'b1)) == '0) && !w_data[0] &&
      (w_data[AxilDataW-1:RING_IDX_W+1] == '0);
  assign tail_legal = (w_data[AxilDataW-1:RING_IDX_W] == '0) &&
      ((w_data[RING_IDX_W-1:0] & ~ring_mask_q) == '0);

  always_comb begin
    write_ok = 1'b0;
    if (w_strb == 4'hF) begin
      case (aw_addr)
        RegCtrl, RegIrqEnable, RegIrqStatus: write_ok = 1'b1;
        RegRingBaseLo, RegRingBaseHi, RegCplBaseLo, RegCplBaseHi: write_ok = !locked;
        RegRingSize: write_ok = !locked && size_legal;
        RegRingTail: write_ok = tail_legal;
        default: write_ok = 1'b0;
      endcase
    end
  end

  // A write whose address an engine reset found held is answered SLVERR and
  // changes nothing, because the reset has cleared the bases and sizes it may
  // depend on.
  logic write_void;

  always_ff @(posedge clk) begin
    if (cold) begin
      write_void <= 1'b0;
    end else if (!rst_n) begin
      write_void <= write_void || aw_held;
    end else if (write_now) begin
      write_void <= 1'b0;
    end
  end

  assign write_resp = (write_ok && !write_void) ? RespOkay : RespSlverr;

  // Write response
  always_ff @(posedge clk) begin
    if (cold) begin
      bvalid_q     <= 1'b0;
      s_axil_bresp <= RespOkay;
    end else if (rst_n) begin
      if (write_now) begin
        bvalid_q     <= 1'b1;
        s_axil_bresp <= write_resp;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid = rst_n && bvalid_q;

  // Register state
  logic write_reg;
  assign write_reg = write_now && write_ok && !write_void;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      ring_base_q  <= '0;
      ring_mask_q  <= RingMaskReset;
      ring_tail_q  <= '0;
      cpl_base_q   <= '0;
      irq_enable_q <= '0;
    end else if (write_reg) begin
      case (aw_addr)
        RegCtrl: enable_q <= w_data[CtrlEnable];
        RegRingBaseLo: ring_base_q[31:6] <= w_data[31:6];
        RegRingBaseHi: ring_base_q[AxiAddrW-1:32] <= w_data[AxiAddrW-33:0];
        RegRingSize: begin
          ring_mask_q <= RING_IDX_W'(w_data - 1'b1);
          ring_tail_q <= '0;
        end
        RegRingTail: ring_tail_q <= w_data[RING_IDX_W-1:0];
        RegCplBaseLo: cpl_base_q[31:6] <= w_data[31:6];
        RegCplBaseHi: cpl_base_q[AxiAddrW-1:32] <= w_data[AxiAddrW-33:0];
        RegIrqEnable: irq_enable_q <= w_data[1:0];
        default: ;
      endcase
    end
  end

  // Pulses to the unit
  logic ctrl_write;
  assign ctrl_write = write_reg && (aw_addr == RegCtrl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_req       <= 1'b0;
      clear_error_req <= 1'b0;
      perf_clear      <= 1'b0;
      ring_reset      <= 1'b0;
    end else begin
      abort_req       <= ctrl_write && w_data[CtrlAbort];
      clear_error_req <= ctrl_write && w_data[CtrlClearError];
      perf_clear      <= ctrl_write && w_data[CtrlPerfClear];
      ring_reset      <= write_reg && (aw_addr == RegRingSize);
    end
  end

  // Interrupt status; a new event wins over a clear in the same cycle
  logic [1:0] irq_clear;
  logic [1:0] irq_set;
  assign irq_clear = (write_reg && (aw_addr == RegIrqStatus)) ? w_data[1:0] : 2'b00;
  assign irq_set[IrqDone] = done_event;
  assign irq_set[IrqError] = error_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq          <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_pending = |(irq_status_q & irq_enable_q);

  // Read channel
  logic                 ar_held;
  logic [AxilAddrW-1:0] ar_addr;
  logic                 ar_fire;
  logic                 read_now;
  logic                 rvalid_q;
  logic [AxilDataW-1:0] read_data;
  logic                 read_ok;
  logic                 read_perf_lo;
  logic [ PerfSelW-1:0] perf_sel;
  logic                 perf_window;
  logic [    HalfW-1:0] perf_hold;

  assign s_axil_arready = rst_n && !quiescent && !ar_held && !rvalid_q;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign read_now = rst_n && ar_held;

  always_ff @(posedge clk) begin
    if (cold) begin
      ar_held <= 1'b0;
    end else if (rst_n) begin
      ar_held <= ar_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      ar_addr <= {s_axil_araddr[AxilAddrW-1:2], 2'b00};
    end
  end

  assign perf_window = (ar_addr >= RegPerfBase) &&
      (ar_addr < RegPerfBase + AxilAddrW'(8 * NUM_COUNTERS));
  assign perf_sel = ar_addr[3+:PerfSelW];
  assign read_perf_lo = perf_window && !ar_addr[2];

  always_comb begin
    read_data = '0;
    read_ok   = 1'b1;
    if (perf_window) begin
      read_data = ar_addr[2] ? perf_hold : counters[perf_sel][HalfW-1:0];
    end else begin
      case (ar_addr)
        RegId:         read_data = IdValue;
        RegVersion:    read_data = VersionValue;
        RegBuild0: begin
          read_data[7:0]   = 8'(LANES);
          read_data[15:8]  = 8'(BANKS);
          read_data[23:16] = 8'(MAX_LOG_N);
          read_data[31:24] = 8'(MAX_LIMBS);
        end
        RegBuild1: begin
          read_data[15:0]  = 16'(BANK_ROWS);
          read_data[23:16] = 8'(JobQueueDepth);
        end
        RegCtrl:       read_data[CtrlEnable] = enable_q;
        RegStatus: begin
          read_data[0]     = status_busy;
          read_data[1]     = status_running;
          read_data[2]     = status_halted;
          read_data[3]     = quiescent;
          read_data[12:8]  = status_queue_level;
          read_data[19:16] = status_error;
        end
        RegRingBaseLo: read_data[31:6] = ring_base_q[31:6];
        RegRingBaseHi: read_data[AxiAddrW-33:0] = ring_base_q[AxiAddrW-1:32];
        RegRingSize:   read_data = AxilDataW'(ring_mask_q) + 1'b1;
        RegRingHead:   read_data[RING_IDX_W-1:0] = ring_head;
        RegRingTail:   read_data[RING_IDX_W-1:0] = ring_tail_q;
        RegCplIndex:   read_data[RING_IDX_W-1:0] = cpl_index;
        RegCplBaseLo:  read_data[31:6] = cpl_base_q[31:6];
        RegCplBaseHi:  read_data[AxiAddrW-33:0] = cpl_base_q[AxiAddrW-1:32];
        RegIrqEnable:  read_data[1:0] = irq_enable_q;
        RegIrqStatus:  read_data[1:0] = irq_status_q;
        default:       read_ok = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (cold) begin
      rvalid_q     <= 1'b0;
      s_axil_rdata <= '0;
      s_axil_rresp <= RespOkay;
    end else if (rst_n) begin
      if (read_now) begin
        rvalid_q     <= 1'b1;
        s_axil_rdata <= read_data;
        s_axil_rresp <= read_ok ? RespOkay : RespSlverr;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid = rst_n && rvalid_q;

  // Shared high-word holding register of the counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_hold <= '0;
    end else if (read_now && read_perf_lo) begin
      perf_hold <= counters[perf_sel][COUNTER_W-1:HalfW] + HalfW'(counter_carry[perf_sel]);
    end
  end

  // Outputs
  assign enable = enable_q;
  assign ring_base = ring_base_q;
  assign ring_mask = ring_mask_q;
  assign ring_tail = ring_tail_q;
  assign cpl_base = cpl_base_q;
  assign port_busy = aw_held || w_held || ar_held || bvalid_q || rvalid_q;

endmodule
