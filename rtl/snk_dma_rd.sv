// Read engine of the mover. Control reads (ring, context) and load bursts
// share the AR channel through a round-robin arbiter, up to MAX_BURSTS
// bursts in flight on ARID 0. Read data comes back in issue order, so a FIFO
// of burst owners steers each beat to its client.
module snk_dma_rd
  import snk_pkg::*;
#(
    parameter int unsigned MAX_BURSTS = MaxReadBursts,
    localparam int unsigned LenW = $clog2(MaxBurstBeats),
    localparam int unsigned CountW = $clog2(MAX_BURSTS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic drain,

    // Control read clients: 0 ring, 1 context
    input  logic [         1:0]               req_valid,
    output logic [         1:0]               req_ready,
    input  logic [         1:0][AxiAddrW-1:0] req_addr,
    input  logic [         1:0][        11:0] req_beats,
    output logic [         1:0]               rsp_valid,
    input  logic [         1:0]               rsp_ready,
    output logic [AxiDataW-1:0]               rsp_data,
    output logic                              rsp_last,
    output logic                              rsp_error,

    // Load bursts and their beats
    input  logic                load_burst_valid,
    output logic                load_burst_ready,
    input  logic [AxiAddrW-1:0] load_burst_addr,
    input  logic [    LenW-1:0] load_burst_len,
    output logic                load_beat_valid,
    input  logic                load_beat_ready,
    output logic [AxiDataW-1:0] load_beat_data,
    output logic                load_beat_error,

    output logic [CountW-1:0] bursts_out,
    output logic [CountW-1:0] load_bursts_out,

    // AXI read channels
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    // Bit 0 only tells EXOKAY from OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                m_axi_rlast
);

  localparam int unsigned Sources = 3;
  // Source arrays are padded to a power of two so that no pick reads past them
  localparam int unsigned SourceSlots = 4;
  localparam int unsigned SourceLoad = 2;
  localparam int unsigned PtrW = $clog2(MAX_BURSTS);

  // The burst table's pointers wrap, so its depth must be a power of two
  if (MAX_BURSTS != (1 << PtrW)) begin : g_bursts_check
    $error("snk_dma_rd: MAX_BURSTS %0d is not a power of two", MAX_BURSTS);
  end

  // Control read splitters
  logic [SourceSlots-1:0]               src_valid;
  logic [SourceSlots-1:0]               src_ready;
  logic [SourceSlots-1:0][AxiAddrW-1:0] src_addr;
  logic [SourceSlots-1:0][    LenW-1:0] src_len;
  logic [SourceSlots-1:0]               src_last;

  for (genvar c = 0; c < 2; c++) begin : g_ctrl
    snk_dma_burst #(
        .BEATS_W(12)
    ) u_split (
        .clk        (clk),
        .rst_n      (rst_n),
        .start_valid(req_valid[c]),
        .start_ready(req_ready[c]),
        .start_addr (req_addr[c]),
        .start_beats(req_beats[c]),
        .abort      (1'b0),
        .burst_valid(src_valid[c]),
        .burst_ready(src_ready[c]),
        .burst_addr (src_addr[c]),
        .burst_len  (src_len[c]),
        .burst_last (src_last[c])
    );
  end

  assign src_valid[SourceLoad]    = load_burst_valid;
  assign src_addr[SourceLoad]     = load_burst_addr;
  assign src_len[SourceLoad]      = load_burst_len;
  assign src_last[SourceLoad]     = 1'b0;
  assign load_burst_ready         = src_ready[SourceLoad];
  assign src_valid[SourceSlots-1] = 1'b0;
  assign src_addr[SourceSlots-1]  = '0;
  assign src_len[SourceSlots-1]   = '0;
  assign src_last[SourceSlots-1]  = 1'b0;

  // Burst owner FIFO
  logic [MAX_BURSTS-1:0][1:0] owner_mem;
  logic [MAX_BURSTS-1:0]      last_mem;
  logic [        PtrW:0]      push_ptr;
  logic [        PtrW:0]      pop_ptr;
  logic [    CountW-1:0]      load_count;
  logic                       fifo_empty;
  logic                       can_issue;
  logic                       ar_pending;

  assign bursts_out = CountW'(push_ptr - pop_ptr);
  assign load_bursts_out = load_count;
  assign fifo_empty = push_ptr == pop_ptr;
  assign can_issue = !drain && 32'(bursts_out) < MAX_BURSTS && (!ar_pending || m_axi_arready);

  // Round-robin pick
  logic [$clog2(Sources)-1:0] last_grant;
  logic [$clog2(Sources)-1:0] pick;
  logic                       pick_valid;

  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int k = Sources; k >= 1; k--) begin
      int unsigned index;
      index = 32'(last_grant) + k;
      if (index >= Sources) begin
        index = index - Sources;
      end
      if (src_valid[index[$clog2(SourceSlots)-1:0]]) begin
        pick       = index[$clog2(Sources)-1:0];
        pick_valid = 1'b1;
      end
    end
    src_ready = '0;
    if (can_issue && pick_valid) begin
      src_ready[pick] = 1'b1;
    end
  end

  // AR register
  logic issue;

  assign m_axi_arvalid = ar_pending && rst_n;
  assign issue = can_issue && pick_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_pending <= 1'b0;
      last_grant <= '0;
      push_ptr   <= '0;
    end else begin
      if (m_axi_arready) begin
        ar_pending <= 1'b0;
      end
      if (issue) begin
        ar_pending <= 1'b1;
        last_grant <= pick;
        push_ptr   <= push_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_araddr                  <= src_addr[pick];
      m_axi_arlen                   <= 8'(src_len[pick]);
      owner_mem[push_ptr[PtrW-1:0]] <= pick;
      last_mem[push_ptr[PtrW-1:0]]  <= src_last[pick];
    end
  end

  // Read data steering
  logic [1:0] head_owner;
  logic       head_last;
  logic       beat;

  assign head_owner = owner_mem[pop_ptr[PtrW-1:0]];
  assign head_last  = last_mem[pop_ptr[PtrW-1:0]];

  always_comb begin
    rsp_valid       = '0;
    load_beat_valid = 1'b0;
    m_axi_rready    = 1'b1;
    if (!fifo_empty) begin
      if (head_owner == 2'(SourceLoad)) begin
        load_beat_valid = m_axi_rvalid;
        m_axi_rready    = load_beat_ready;
      end else begin
        rsp_valid[head_owner[0]] = m_axi_rvalid;
        m_axi_rready             = rsp_ready[head_owner[0]];
      end
    end
    m_axi_rready = m_axi_rready && rst_n;
  end

  assign rsp_data        = m_axi_rdata;
  assign rsp_last        = m_axi_rlast && head_last;
  assign rsp_error       = m_axi_rresp[1];
  assign load_beat_data  = m_axi_rdata;
  assign load_beat_error = m_axi_rresp[1];
  assign beat            = m_axi_rvalid && m_axi_rready && !fifo_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_ptr    <= '0;
      load_count <= '0;
    end else begin
      if (beat && m_axi_rlast) begin
        pop_ptr <= pop_ptr + 1'b1;
      end
      load_count <= load_count + CountW'(issue && pick == 2'(SourceLoad))
          - CountW'(beat && m_axi_rlast && head_owner == 2'(SourceLoad));
    end
  end

endmodule
