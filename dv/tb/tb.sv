// Top-level testbench of snk_top

module tb
  import snk_pkg::*;
  import snk_tb_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned MAX_LIMBS = DefaultMaxLimbs
);

  // Clocks and resets
  logic clk_free;
  logic clk;
  logic clock_enable;
  logic rst_n;
  logic mem_rst_n;

  initial begin
    clk_free = 1'b0;
    clk = 1'b0;
    forever begin
      #1;
      clk_free = 1'b1;
      if (clock_enable !== 1'b0) clk = 1'b1;
      #1;
      clk_free = 1'b0;
      clk = 1'b0;
    end
  end

  // Register port
  logic                 s_axil_awvalid;
  logic                 s_axil_awready;
  logic [AxilAddrW-1:0] s_axil_awaddr;
  logic [          2:0] s_axil_awprot;
  logic                 s_axil_wvalid;
  logic                 s_axil_wready;
  logic [AxilDataW-1:0] s_axil_wdata;
  logic [          3:0] s_axil_wstrb;
  logic                 s_axil_bvalid;
  logic                 s_axil_bready;
  logic [          1:0] s_axil_bresp;
  logic                 s_axil_arvalid;
  logic                 s_axil_arready;
  logic [AxilAddrW-1:0] s_axil_araddr;
  logic [          2:0] s_axil_arprot;
  logic                 s_axil_rvalid;
  logic                 s_axil_rready;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [          1:0] s_axil_rresp;

  // Memory port
  logic                m_axi_awvalid;
  logic                m_axi_awready;
  logic [  AxiIdW-1:0] m_axi_awid;
  logic [AxiAddrW-1:0] m_axi_awaddr;
  logic [         7:0] m_axi_awlen;
  logic [         2:0] m_axi_awsize;
  logic [         1:0] m_axi_awburst;
  logic [         3:0] m_axi_awcache;
  logic [         2:0] m_axi_awprot;
  logic                m_axi_wvalid;
  logic                m_axi_wready;
  logic [AxiDataW-1:0] m_axi_wdata;
  logic [AxiStrbW-1:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_bvalid;
  logic                m_axi_bready;
  logic [  AxiIdW-1:0] m_axi_bid;
  logic [         1:0] m_axi_bresp;
  logic                m_axi_arvalid;
  logic                m_axi_arready;
  logic [  AxiIdW-1:0] m_axi_arid;
  logic [AxiAddrW-1:0] m_axi_araddr;
  logic [         7:0] m_axi_arlen;
  logic [         2:0] m_axi_arsize;
  logic [         1:0] m_axi_arburst;
  logic [         3:0] m_axi_arcache;
  logic [         2:0] m_axi_arprot;
  logic                m_axi_rvalid;
  logic                m_axi_rready;
  logic [  AxiIdW-1:0] m_axi_rid;
  logic [AxiDataW-1:0] m_axi_rdata;
  logic [         1:0] m_axi_rresp;
  logic                m_axi_rlast;

  logic irq;
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;

  snk_top #(
      .LANES(LANES),
      .BANKS(BANKS),
      .BANK_ROWS(BANK_ROWS),
      .MAX_LOG_N(MAX_LOG_N),
      .MAX_LIMBS(MAX_LIMBS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .irq(irq),
      .qreq_n(qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive)
  );

  // The host and the power manager keep running while the engine clock is stopped
  snk_axil_host #(
      .ADDR_W(AxilAddrW),
      .DATA_W(AxilDataW)
  ) host (
      .clk(clk_free),
      .rst_n(rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .bresp(s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp)
  );

  snk_axi_mem #(
      .ID_W(AxiIdW),
      .ADDR_W(AxiAddrW),
      .DATA_W(AxiDataW),
      .MAX_READS(MaxReadBursts),
      .MAX_WRITES(MaxWriteBursts),
      .MAX_BEATS(MaxBurstBeats)
  ) mem (
      .clk(clk),
      .rst_n(mem_rst_n),
      .manager_rst_n(rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast)
  );

  snk_qchannel_pm pm (
      .clk(clk_free),
      .rst_n(rst_n),
      .qreq_n(qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny(qdeny),
      .qactive(qactive),
      .clock_enable(clock_enable)
  );

  snk_watchdog watchdog (.clk(clk_free));

  snk_read_monitor read_monitor (
      .clk(clk),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  // Probes inside the engine
  snk_power_monitor #(
      .GATES(NumGates),
      .BANKS(BANKS),
      .GRACE(SleepEntryAwakeCycles)
  ) power_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .clk_en(dut.pwr.clk_en),
      .bank_awake(dut.pwr.bank_awake),
      .bank_live(dut.pwr.bank_live),
      .bank_wanted(dut.pwr.bank_wanted),
      .bank_sleep(dut.pwr.bank_sleep)
  );

  snk_ntt_monitor #(
      .TAG_W(TagW),
      .LOG_N_W(LogNW)
  ) ntt_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dut.ntt_uop.valid),
      .ready(dut.ntt_uop.ready),
      .tag(dut.ntt_uop.issue.tag),
      .log_n(dut.ntt_uop.issue.uop.log_n),
      .retire_valid(dut.ntt_uop.retire_valid),
      .retire_tag(dut.ntt_uop.retire_tag)
  );

  // Quiescent engine takes no register access and issues no memory request. After an engine
  // reset the mover still closes a write burst that it had open, in Q_EXIT or Q_STOPPED too, so
  // its write address is let through until the next WLAST or until QACCEPTn rises.
  bit closing_burst = 1'b0;

  always @(posedge clk_free) begin
    if (rst_n === 1'b1 && qaccept_n === 1'b0) begin
      if ((s_axil_awvalid && s_axil_awready === 1'b1) || (s_axil_arvalid && s_axil_arready === 1'b1) ||
          (s_axil_wvalid && s_axil_wready === 1'b1))
        fail("tb", "register port accepted a transfer while quiescent");
      if (m_axi_arvalid === 1'b1 || (m_axi_awvalid === 1'b1 && !closing_burst))
        fail("tb", "memory request issued while quiescent");
    end
    if (rst_n !== 1'b1) closing_burst = 1'b1;
    else if (qaccept_n === 1'b1 || (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1 && m_axi_wlast === 1'b1))
      closing_burst = 1'b0;
  end

  // Control outputs known out of reset
  always @(posedge clk) begin
    if (rst_n === 1'b1 && $isunknown({irq, qaccept_n, qdeny, qactive, s_axil_awready, s_axil_wready,
                                      s_axil_arready, s_axil_bvalid, s_axil_rvalid, m_axi_arvalid,
                                      m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}))
      fail("tb", "control output unknown out of reset");
  end

  // Test selector
  string test_name;
  int unsigned seed_value;

  // Tests and helpers are class methods, because Verilator inlines a module task at every call
  // and the test selector then became one C++ function of about 250,000 lines
  class snk_bench;
    `include "snk_tb_env.svh"
    `include "snk_tests.svh"
  endclass

  snk_bench bench;

  initial begin
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    host.seed(seed_value);
    mem.seed(seed_value);
    bench = new();
    bench.random = new(seed_value);
    note("tb", $sformatf("test %s seed %0d, %0d lanes, %0d banks, N up to 2^%0d, %0d limbs",
                         test_name, seed_value, LANES, BANKS, MAX_LOG_N, MAX_LIMBS));
    bench.power_on_reset();
    bench.run_test(test_name);
    bench.finish_test();
  end

endmodule
