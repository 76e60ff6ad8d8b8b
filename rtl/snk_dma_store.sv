// Store micro-op control. Up to SLOTS stores are held at once; the pack
// gearbox reads their rows ahead while earlier bursts are still being written.
// A store retires when the response to its last burst arrives, with ERR_AXI_WR
// if any of its bursts had an error response.
module snk_dma_store
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned SLOTS = 4,
    localparam int unsigned SlotPtrW = $clog2(SLOTS),
    localparam int unsigned BeatsW = 20,
    localparam int unsigned LenW = $clog2(MaxBurstBeats)
) (
    input logic clk,
    input logic rst_n,

    // Micro-ops
    input  logic              uop_valid,
    output logic              uop_ready,
    // The mover needs no prime constants
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t            uop_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              uop_flush,
    output logic              retire_valid,
    output logic   [TagW-1:0] retire_tag,
    output err_e              retire_err,
    output logic              busy,

    // Bursts and their responses
    output logic                burst_valid,
    input  logic                burst_ready,
    output logic [AxiAddrW-1:0] burst_addr,
    output logic [    LenW-1:0] burst_len,
    output logic                burst_last,
    input  logic                rsp_valid,
    input  logic                rsp_error,
    input  logic                rsp_last,
    input  logic                writes_idle,

    // Gearbox
    output logic [ SLOTS-1:0][SpadRowW-1:0] slot_row_base,
    output logic [ SLOTS-1:0][  LimbRowW:0] slot_rows,
    output logic [SlotPtrW:0]               slot_wr_ptr,
    output logic                            stop,
    output logic                            abort,
    output logic [SlotPtrW:0]               abort_ptr,
    output logic                            beat_clear,
    input  logic                            pack_quiet,
    input  logic                            pack_active
);

  localparam int unsigned LaneShift = $clog2(LANES);
  localparam int unsigned BlockShift = 7;

  // Slots
  logic [ SLOTS-1:0][    TagW-1:0] slot_tag;
  logic [ SLOTS-1:0][AxiAddrW-1:0] slot_addr;
  logic [ SLOTS-1:0][  BeatsW-1:0] slot_beats;
  logic [SlotPtrW:0]               wr_ptr;
  logic [SlotPtrW:0]               issue_ptr;
  logic [SlotPtrW:0]               retire_ptr;
  logic                            err_acc;
  logic                            flushing;
  logic                            accept;

  // A micro-op offered during the flush was issued before it and counts as in
  // flight, so we take it and retire it without traffic. Once the flush input
  // falls, an offer belongs to the next job and waits for our own flush to end.
  assign uop_ready = rst_n && (uop_flush || !flushing)
      && (wr_ptr - retire_ptr) != (SlotPtrW + 1)'(SLOTS);
  assign accept = uop_valid && uop_ready;
  assign slot_wr_ptr = wr_ptr;

  logic [BeatsW-1:0] blocks;
  logic [BeatsW-1:0] new_beats;

  assign blocks    = BeatsW'((BeatsW'(uop_issue.uop.num_rows) << LaneShift) >> BlockShift);
  assign new_beats = (blocks << 3) + blocks;

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_tag[wr_ptr[SlotPtrW-1:0]] <= uop_issue.tag;
      slot_addr[wr_ptr[SlotPtrW-1:0]] <= uop_issue.uop.mem_addr;
      slot_beats[wr_ptr[SlotPtrW-1:0]] <= new_beats;
      slot_rows[wr_ptr[SlotPtrW-1:0]] <= uop_issue.uop.num_rows;
      slot_row_base[wr_ptr[SlotPtrW-1:0]] <= uop_issue.uop.src[0].row
          + SpadRowW'(uop_issue.uop.first_row);
    end
  end

  // Burst issue
  logic start_ready;

  snk_dma_burst #(
      .BEATS_W(BeatsW)
  ) u_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(issue_ptr != wr_ptr && !flushing),
      .start_ready(start_ready),
      .start_addr (slot_addr[issue_ptr[SlotPtrW-1:0]]),
      .start_beats(slot_beats[issue_ptr[SlotPtrW-1:0]]),
      .abort      (flushing),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst_addr (burst_addr),
      .burst_len  (burst_len),
      .burst_last (burst_last)
  );

  // Flush: stop reading rows, let every started burst finish and answer, then
  // clear the gearbox and the beat buffer and retire what is left
  logic drained;

  assign stop       = flushing;
  assign drained    = flushing && writes_idle && pack_quiet;
  assign abort      = drained;
  assign abort_ptr  = wr_ptr;
  assign beat_clear = drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      issue_ptr    <= '0;
      retire_ptr   <= '0;
      err_acc      <= 1'b0;
      flushing     <= 1'b0;
      retire_valid <= 1'b0;
      retire_err   <= ERR_NONE;
      retire_tag   <= '0;
    end else begin
      if (accept) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (issue_ptr != wr_ptr && !flushing && start_ready) begin
        issue_ptr <= issue_ptr + 1'b1;
      end

      if (uop_flush) begin
        flushing <= 1'b1;
      end else if (flushing && retire_ptr == wr_ptr) begin
        flushing <= 1'b0;
      end
      if (flushing) begin
        issue_ptr <= wr_ptr;
      end

      // Retire on the last response, or all that is left once drained
      retire_valid <= 1'b0;
      if (rsp_valid) begin
        err_acc <= err_acc || rsp_error;
      end
      if ((rsp_valid && rsp_last) || (drained && retire_ptr != wr_ptr)) begin
        retire_valid <= 1'b1;
        retire_tag   <= slot_tag[retire_ptr[SlotPtrW-1:0]];
        retire_err   <= (err_acc || (rsp_valid && rsp_error)) ? ERR_AXI_WR : ERR_NONE;
        retire_ptr   <= retire_ptr + 1'b1;
        err_acc      <= 1'b0;
      end
    end
  end

  // The sequencer holds flush until we are quiet, so a finished flush must not
  // count as busy while the flush input is still high.
  assign busy = wr_ptr != retire_ptr || retire_valid || pack_active ||
      (flushing && !(writes_idle && pack_quiet));

endmodule
