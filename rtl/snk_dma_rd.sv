// Read engine of the mover. Control reads (ring, context) and load bursts
// share the AR channel through a round-robin arbiter, up to MAX_BURSTS
// bursts in flight on ARID 0. Read data comes back in issue order, so a FIFO
// of burst owners names the client of each beat. Beats pass through a
// two-entry buffer, which lets RREADY come from a register at full rate.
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
    output logic                load_error_taken,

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

  // Burst owner FIFO, popped as the last beat of a burst arrives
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

  // Beat buffer. RREADY is registered from the fill the buffer will have
  // after this cycle, so two entries keep a beat a cycle flowing.
  localparam int unsigned BeatSlots = 2;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                error;
    logic                last;
    logic                burst_last;
    logic [1:0]          owner;
  } beat_t;

  beat_t [BeatSlots-1:0] beat_mem;
  logic                  beat_wr_ptr;
  logic                  beat_rd_ptr;
  logic [           1:0] beat_count;
  logic                  rready_q;
  logic                  r_done;
  logic                  beat_push;
  logic                  beat_pop;
  logic                  head_valid;
  beat_t                 head;

  // Beats that arrive with no burst known are owed from before a reset, and
  // are taken and dropped
  assign m_axi_rready = rst_n && rready_q;
  assign r_done = m_axi_rvalid && m_axi_rready;
  assign beat_push = r_done && !fifo_empty;
  assign head_valid = beat_count != '0;
  assign head = beat_mem[beat_rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_wr_ptr <= 1'b0;
      beat_rd_ptr <= 1'b0;
      beat_count  <= '0;
      rready_q    <= 1'b1;
    end else begin
      logic [1:0] count_next;
      count_next = beat_count + 2'(beat_push) - 2'(beat_pop);
      beat_count <= count_next;
      rready_q   <= 32'(count_next) < BeatSlots;
      if (beat_push) begin
        beat_wr_ptr <= !beat_wr_ptr;
      end
      if (beat_pop) begin
        beat_rd_ptr <= !beat_rd_ptr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push) begin
      beat_mem[beat_wr_ptr] <= '{
          data: m_axi_rdata,
          error: m_axi_rresp[1],
          last: m_axi_rlast,
          burst_last: last_mem[pop_ptr[PtrW-1:0]],
          owner: owner_mem[pop_ptr[PtrW-1:0]]
      };
    end
  end

  // Steering to the clients
  always_comb begin
    rsp_valid       = '0;
    load_beat_valid = 1'b0;
    beat_pop        = 1'b0;
    if (head_valid) begin
      if (head.owner == 2'(SourceLoad)) begin
        load_beat_valid = 1'b1;
        beat_pop        = load_beat_ready;
      end else begin
        rsp_valid[head.owner[0]] = 1'b1;
        beat_pop                 = rsp_ready[head.owner[0]];
      end
    end
  end

  assign rsp_data        = head.data;
  assign rsp_last        = head.last && head.burst_last;
  assign rsp_error       = head.error;
  assign load_beat_data  = head.data;
  assign load_beat_error = head.error;

  // An error beat of a load counts from the cycle the port takes it, not from
  // when the load unit drains it out of the buffer
  assign load_error_taken = beat_push && m_axi_rresp[1] &&
      owner_mem[pop_ptr[PtrW-1:0]] == 2'(SourceLoad);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_ptr    <= '0;
      load_count <= '0;
    end else begin
      if (beat_push && m_axi_rlast) begin
        pop_ptr <= pop_ptr + 1'b1;
      end
      load_count <= load_count + CountW'(issue && pick == 2'(SourceLoad))
          - CountW'(beat_pop && head.last && head.owner == 2'(SourceLoad));
    end
  end

endmodule
