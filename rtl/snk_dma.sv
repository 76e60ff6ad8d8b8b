// Memory mover, the engine's only AXI4 manager. Loads stream beats through the
// unpack gearbox into scratchpad rows and stores pack rows back into beats;
// both gearboxes run on the gated datapath clock, while the AXI engines, the
// control reads and the completion records run on clk. After reset the mover
// drains stray responses for DrainCycles quiet cycles before it issues again.
module snk_dma
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes
) (
    input logic clk,
    input logic clk_dp,
    input logic rst_n,

    // AXI4 manager
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AxiIdW-1:0] m_axi_awid,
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
    // Every transaction uses ID 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxiIdW-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxiIdW-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

    // Control traffic
    snk_mem_rd_if.mover ring_rd,
    snk_mem_rd_if.mover ctx_rd,
    snk_mem_wr_if.mover rec_wr,

    // Micro-ops and the scratchpad
    snk_uop_if.unit load_uop,
    snk_uop_if.unit store_uop,
    output logic [1:0] transfer_error,
    snk_spad_wr_if.requester spad_wr,
    snk_spad_rd_if.requester spad_rd,

    snk_pwr_if.mover pwr
);

  localparam int unsigned Slots = 4;
  localparam int unsigned SlotPtrW = $clog2(Slots);
  localparam int unsigned LenW = $clog2(MaxBurstBeats);
  localparam int unsigned ReadCountW = $clog2(MaxReadBursts + 1);
  localparam int unsigned WriteCountW = $clog2(MaxWriteBursts + 1);
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);

  // Fixed burst attributes: 64-byte INCR, device non-bufferable
  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'($clog2(BeatBytes));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0000;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_arid    = '0;
  assign m_axi_arsize  = 3'($clog2(BeatBytes));
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0000;
  assign m_axi_arprot  = 3'b000;

  // Drain window after reset
  logic              drain;
  logic [DrainW-1:0] drain_count;
  logic              burst_open;
  logic              response_seen;

  assign response_seen = (m_axi_rvalid && m_axi_rready) || (m_axi_bvalid && m_axi_bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain       <= 1'b1;
      drain_count <= DrainW'(DrainCycles);
    end else if (drain) begin
      if (response_seen) begin
        drain_count <= DrainW'(DrainCycles);
      end else if (drain_count != '0) begin
        drain_count <= drain_count - 1'b1;
      end
      if (drain_count == '0 && !burst_open) begin
        drain <= 1'b0;
      end
    end
  end

  // Read engine
  logic [           1:0]               ctrl_req_valid;
  logic [           1:0]               ctrl_req_ready;
  logic [           1:0][AxiAddrW-1:0] ctrl_req_addr;
  logic [           1:0][        11:0] ctrl_req_beats;
  logic [           1:0]               ctrl_rsp_valid;
  logic [           1:0]               ctrl_rsp_ready;
  logic [  AxiDataW-1:0]               ctrl_rsp_data;
  logic                                ctrl_rsp_last;
  logic                                ctrl_rsp_error;

  logic                                load_burst_valid;
  logic                                load_burst_ready;
  logic [  AxiAddrW-1:0]               load_burst_addr;
  logic [      LenW-1:0]               load_burst_len;
  logic                                load_beat_valid;
  logic                                load_beat_ready;
  logic [  AxiDataW-1:0]               load_beat_data;
  logic                                load_beat_error;
  logic                                load_error_taken;
  logic [ReadCountW-1:0]               read_bursts;
  logic [ReadCountW-1:0]               load_bursts;

  assign ctrl_req_valid = {ctx_rd.req_valid, ring_rd.req_valid};
  assign ctrl_req_addr = {ctx_rd.req_addr, ring_rd.req_addr};
  assign ctrl_req_beats = {ctx_rd.req_beats, ring_rd.req_beats};
  assign ring_rd.req_ready = ctrl_req_ready[0];
  assign ctx_rd.req_ready = ctrl_req_ready[1];
  assign ctrl_rsp_ready = {ctx_rd.rsp_ready, ring_rd.rsp_ready};
  assign ring_rd.rsp_valid = ctrl_rsp_valid[0];
  assign ctx_rd.rsp_valid = ctrl_rsp_valid[1];
  assign ring_rd.rsp_data = ctrl_rsp_data;
  assign ctx_rd.rsp_data = ctrl_rsp_data;
  assign ring_rd.rsp_last = ctrl_rsp_last;
  assign ctx_rd.rsp_last = ctrl_rsp_last;
  assign ring_rd.rsp_error = ctrl_rsp_error;
  assign ctx_rd.rsp_error = ctrl_rsp_error;

  snk_dma_rd u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .drain           (drain),
      .req_valid       (ctrl_req_valid),
      .req_ready       (ctrl_req_ready),
      .req_addr        (ctrl_req_addr),
      .req_beats       (ctrl_req_beats),
      .rsp_valid       (ctrl_rsp_valid),
      .rsp_ready       (ctrl_rsp_ready),
      .rsp_data        (ctrl_rsp_data),
      .rsp_last        (ctrl_rsp_last),
      .rsp_error       (ctrl_rsp_error),
      .load_burst_valid(load_burst_valid),
      .load_burst_ready(load_burst_ready),
      .load_burst_addr (load_burst_addr),
      .load_burst_len  (load_burst_len),
      .load_beat_valid (load_beat_valid),
      .load_beat_ready (load_beat_ready),
      .load_beat_data  (load_beat_data),
      .load_beat_error (load_beat_error),
      .load_error_taken(load_error_taken),
      .bursts_out      (read_bursts),
      .load_bursts_out (load_bursts),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast)
  );

  // Loads
  logic [ Slots-1:0][SpadRowW-1:0] load_row_base;
  logic [ Slots-1:0][  LimbRowW:0] load_rows;
  logic                            load_abort;
  logic [SlotPtrW:0]               load_abort_ptr;
  logic [SlotPtrW:0]               load_done_ptr;
  logic                            unpack_active;
  logic                            load_discard;
  logic                            unpack_beat_ready;

  assign load_beat_ready = load_discard || unpack_beat_ready;

  snk_dma_load #(
      .LANES(LANES),
      .SLOTS(Slots)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .uop_valid    (load_uop.valid),
      .uop_ready    (load_uop.ready),
      .uop_issue    (load_uop.issue),
      .uop_flush    (load_uop.flush),
      .retire_valid (load_uop.retire_valid),
      .retire_tag   (load_uop.retire_tag),
      .retire_err   (load_uop.retire_err),
      .busy         (load_uop.busy),
      .burst_valid  (load_burst_valid),
      .burst_ready  (load_burst_ready),
      .burst_addr   (load_burst_addr),
      .burst_len    (load_burst_len),
      .bursts_out   (load_bursts),
      .beat_done    (load_beat_valid && load_beat_ready),
      .beat_error   (load_beat_error),
      .discard      (load_discard),
      .slot_row_base(load_row_base),
      .slot_rows    (load_rows),
      .abort        (load_abort),
      .abort_ptr    (load_abort_ptr),
      .done_ptr     (load_done_ptr),
      .unpack_active(unpack_active)
  );

  snk_dma_unpack #(
      .LANES(LANES),
      .SLOTS(Slots)
  ) u_unpack (
      .clk          (clk_dp),
      .rst_n        (rst_n),
      .beat_valid   (load_beat_valid && !load_discard),
      .beat_ready   (unpack_beat_ready),
      .beat_data    (load_beat_data),
      .slot_row_base(load_row_base),
      .slot_rows    (load_rows),
      .abort        (load_abort),
      .abort_ptr    (load_abort_ptr),
      .done_ptr     (load_done_ptr),
      .active       (unpack_active),
      .req_valid    (spad_wr.req_valid),
      .req_ready    (spad_wr.req_ready),
      .req_row      (spad_wr.req_row),
      .req_data     (spad_wr.req_data)
  );

  assign spad_wr.req_pair  = 1'b0;
  assign spad_wr.req_row_b = '0;
  assign spad_wr.req_half  = 1'b0;

  // Stores
  logic                                 store_burst_valid;
  logic                                 store_burst_ready;
  logic [   AxiAddrW-1:0]               store_burst_addr;
  logic [       LenW-1:0]               store_burst_len;
  logic                                 store_burst_last;
  logic                                 store_rsp_valid;
  logic                                 store_rsp_error;
  logic                                 store_rsp_last;
  logic [WriteCountW-1:0]               write_bursts;
  logic [      Slots-1:0][SpadRowW-1:0] store_row_base;
  logic [      Slots-1:0][  LimbRowW:0] store_rows;
  logic [     SlotPtrW:0]               store_wr_ptr;
  logic                                 pack_stop;
  logic                                 pack_abort;
  logic [     SlotPtrW:0]               pack_abort_ptr;
  logic                                 beat_clear;
  logic                                 pack_quiet;
  logic                                 pack_active;
  logic                                 pack_beat_valid;
  logic                                 pack_beat_ready;
  logic [   AxiDataW-1:0]               pack_beat_data;

  snk_dma_store #(
      .LANES(LANES),
      .SLOTS(Slots)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .uop_valid    (store_uop.valid),
      .uop_ready    (store_uop.ready),
      .uop_issue    (store_uop.issue),
      .uop_flush    (store_uop.flush),
      .retire_valid (store_uop.retire_valid),
      .retire_tag   (store_uop.retire_tag),
      .retire_err   (store_uop.retire_err),
      .busy         (store_uop.busy),
      .burst_valid  (store_burst_valid),
      .burst_ready  (store_burst_ready),
      .burst_addr   (store_burst_addr),
      .burst_len    (store_burst_len),
      .burst_last   (store_burst_last),
      .rsp_valid    (store_rsp_valid),
      .rsp_error    (store_rsp_error),
      .rsp_last     (store_rsp_last),
      .writes_idle  (write_bursts == '0 && !burst_open),
      .slot_row_base(store_row_base),
      .slot_rows    (store_rows),
      .slot_wr_ptr  (store_wr_ptr),
      .stop         (pack_stop),
      .abort        (pack_abort),
      .abort_ptr    (pack_abort_ptr),
      .beat_clear   (beat_clear),
      .pack_quiet   (pack_quiet),
      .pack_active  (pack_active)
  );

  // Error responses, told to the sequencer at once rather than at the retire,
  // so that an abort written after them cannot take the job's code
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      transfer_error <= '0;
    end else begin
      transfer_error <= {store_rsp_valid && store_rsp_error, load_error_taken};
    end
  end

  snk_dma_pack #(
      .LANES(LANES),
      .SLOTS(Slots)
  ) u_pack (
      .clk          (clk_dp),
      .rst_n        (rst_n),
      .slot_row_base(store_row_base),
      .slot_rows    (store_rows),
      .slot_wr_ptr  (store_wr_ptr),
      .stop         (pack_stop),
      .abort        (pack_abort),
      .abort_ptr    (pack_abort_ptr),
      .quiet        (pack_quiet),
      .active       (pack_active),
      .req_valid    (spad_rd.req_valid),
      .req_ready    (spad_rd.req_ready),
      .req_row      (spad_rd.req_row),
      .rsp_valid    (spad_rd.rsp_valid),
      .rsp_data     (spad_rd.rsp_data),
      .beat_valid   (pack_beat_valid),
      .beat_ready   (pack_beat_ready),
      .beat_data    (pack_beat_data)
  );

  assign spad_rd.req_pair  = 1'b0;
  assign spad_rd.req_row_b = '0;
  assign spad_rd.req_half  = 1'b0;

  // Write engine
  snk_dma_wr u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .drain            (drain),
      .rec_valid        (rec_wr.req_valid),
      .rec_ready        (rec_wr.req_ready),
      .rec_addr         (rec_wr.req_addr),
      .rec_data         (rec_wr.req_data),
      .rec_strb         (rec_wr.req_strb),
      .rec_rsp_valid    (rec_wr.rsp_valid),
      .rec_rsp_error    (rec_wr.rsp_error),
      .store_burst_valid(store_burst_valid),
      .store_burst_ready(store_burst_ready),
      .store_burst_addr (store_burst_addr),
      .store_burst_len  (store_burst_len),
      .store_burst_last (store_burst_last),
      .beat_valid       (pack_beat_valid),
      .beat_ready       (pack_beat_ready),
      .beat_data        (pack_beat_data),
      .beat_clear       (beat_clear),
      .store_rsp_valid  (store_rsp_valid),
      .store_rsp_error  (store_rsp_error),
      .store_rsp_last   (store_rsp_last),
      .writes_out       (write_bursts),
      .burst_open       (burst_open),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bresp      (m_axi_bresp)
  );

  // Activity for the Q-channel
  assign pwr.mem_active = drain || read_bursts != '0 || write_bursts != '0 || burst_open
      || ring_rd.req_valid || ctx_rd.req_valid || !ctrl_req_ready[0] || !ctrl_req_ready[1]
      || rec_wr.req_valid || load_uop.busy || store_uop.busy;

endmodule
