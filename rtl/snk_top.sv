// Snooker-FHE top level. The command unit takes jobs from the host's ring and
// the sequencer expands each into micro-ops for the mover, NTT, lanes and base
// converter, which meet in the banked scratchpad. The power controller gates the
// four datapath clocks and the bank sleep and answers the SoC's Q-channel.
module snk_top
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned MAX_LIMBS = DefaultMaxLimbs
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

    // AXI4 manager to device memory
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [ AxiIdW-1:0]  m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [ AxiIdW-1:0]  m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [ AxiIdW-1:0]  m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [ AxiIdW-1:0]  m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

    // Completion interrupt, level
    output logic irq,

    // Q-channel to the SoC power manager
    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive
);

  // Gated datapath clocks
  logic [NumGates-1:0] gated_clk;

  // Unit interfaces
  snk_job_if job ();
  snk_mem_rd_if ring_rd ();
  snk_mem_rd_if ctx_rd ();
  snk_mem_wr_if rec_wr ();
  snk_pwr_if #(.BANKS(BANKS)) pwr ();

  snk_uop_if load_uop ();
  snk_uop_if store_uop ();
  snk_uop_if ntt_uop ();
  snk_uop_if lanes_uop ();
  snk_uop_if bconv_uop ();

  snk_spad_wr_if #(.LANES(LANES)) dma_spad_wr ();
  snk_spad_rd_if #(.LANES(LANES)) dma_spad_rd ();
  snk_spad_rd_if #(.LANES(LANES)) ntt_spad_rd ();
  snk_spad_wr_if #(.LANES(LANES)) ntt_spad_wr ();
  snk_auto_rd_if #(.LANES(LANES)) lanes_auto_rd ();
  snk_spad_rd_if #(.LANES(LANES)) lanes_spad_rd ();
  snk_spad_wr_if #(.LANES(LANES)) lanes_spad_wr ();
  snk_spad_rd_if #(.LANES(LANES)) bconv_spad_rd ();
  snk_spad_wr_if #(.LANES(LANES)) bconv_spad_wr ();

  perf_t perf;

  // Busy flags of the gated domains
  assign pwr.unit_busy[GATE_NTT] = ntt_uop.busy;
  assign pwr.unit_busy[GATE_BCONV] = bconv_uop.busy;
  assign pwr.unit_busy[GATE_LANES] = lanes_uop.busy;
  assign pwr.unit_busy[GATE_DMA] = load_uop.busy | store_uop.busy;

  // Performance events
  always_comb begin
    perf = '0;
    perf.rd_beat = m_axi_rvalid & m_axi_rready;
    perf.clk_en = pwr.clk_en;
    perf.awake_banks = 7'($countones(pwr.bank_awake));
    perf.dead_banks = 7'($countones(
        pwr.bank_awake & ~pwr.bank_live & ~pwr.bank_wanted & ~pwr.bank_queued
    ));
  end

  // Command unit
  snk_cmd #(
      .LANES    (LANES),
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS),
      .MAX_LOG_N(MAX_LOG_N),
      .MAX_LIMBS(MAX_LIMBS)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .ring_rd       (ring_rd),
      .rec_wr        (rec_wr),
      .job           (job),
      .pwr           (pwr),
      .perf          (perf),
      .irq           (irq)
  );

  // Convolution sequencer with the key-switch and rescale expanders
  logic [1:0] transfer_error;

  snk_seq #(
      .LANES    (LANES),
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS),
      .MAX_LOG_N(MAX_LOG_N),
      .MAX_LIMBS(MAX_LIMBS)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .job           (job),
      .ctx_rd        (ctx_rd),
      .load_uop      (load_uop),
      .store_uop     (store_uop),
      .ntt_uop       (ntt_uop),
      .lanes_uop     (lanes_uop),
      .bconv_uop     (bconv_uop),
      .transfer_error(transfer_error),
      .pwr           (pwr)
  );

  // Memory mover; the AXI engine runs on clk, the gearboxes on the gated clock
  snk_dma #(
      .LANES(LANES)
  ) u_dma (
      .clk           (clk),
      .clk_dp        (gated_clk[GATE_DMA]),
      .rst_n         (rst_n),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .ring_rd       (ring_rd),
      .ctx_rd        (ctx_rd),
      .rec_wr        (rec_wr),
      .load_uop      (load_uop),
      .store_uop     (store_uop),
      .transfer_error(transfer_error),
      .spad_wr       (dma_spad_wr),
      .spad_rd       (dma_spad_rd),
      .pwr           (pwr)
  );

  // Scratchpad
  snk_spad #(
      .LANES    (LANES),
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_spad (
      .clk     (clk),
      .rst_n   (rst_n),
      .dma_rd  (dma_spad_rd),
      .dma_wr  (dma_spad_wr),
      .ntt_rd  (ntt_spad_rd),
      .ntt_wr  (ntt_spad_wr),
      .lanes_rd(lanes_spad_rd),
      .lanes_wr(lanes_spad_wr),
      .bconv_rd(bconv_spad_rd),
      .bconv_wr(bconv_spad_wr),
      .pwr     (pwr)
  );

  // NTT unit
  snk_ntt #(
      .LANES    (LANES),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_ntt (
      .clk    (gated_clk[GATE_NTT]),
      .rst_n  (rst_n),
      .uop    (ntt_uop),
      .spad_rd(ntt_spad_rd),
      .spad_wr(ntt_spad_wr)
  );

  // Modular lanes and the automorphism unit in their read path
  snk_lanes #(
      .LANES(LANES)
  ) u_lanes (
      .clk    (gated_clk[GATE_LANES]),
      .rst_n  (rst_n),
      .uop    (lanes_uop),
      .rd     (lanes_auto_rd),
      .spad_wr(lanes_spad_wr)
  );

  snk_auto #(
      .LANES    (LANES),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_auto (
      .clk     (gated_clk[GATE_LANES]),
      .rst_n   (rst_n),
      .lanes_rd(lanes_auto_rd),
      .spad_rd (lanes_spad_rd)
  );

  // Base converter
  snk_bconv #(
      .LANES(LANES)
  ) u_bconv (
      .clk    (gated_clk[GATE_BCONV]),
      .rst_n  (rst_n),
      .uop    (bconv_uop),
      .spad_rd(bconv_spad_rd),
      .spad_wr(bconv_spad_wr)
  );

  // Power controller and the clock gates
  snk_pwr #(
      .BANKS(BANKS)
  ) u_pwr (
      .clk           (clk),
      .rst_n         (rst_n),
      .pwr           (pwr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_arvalid(s_axil_arvalid),
      .qreq_n        (qreq_n),
      .qaccept_n     (qaccept_n),
      .qdeny         (qdeny),
      .qactive       (qactive)
  );

  for (genvar gate = 0; gate < NumGates; gate++) begin : g_clk_gate
    snk_clk_gate u_clk_gate (
        .clk      (clk),
        .enable   (pwr.clk_en[gate]),
        .test_en  (1'b0),
        .gated_clk(gated_clk[gate])
    );
  end

endmodule
