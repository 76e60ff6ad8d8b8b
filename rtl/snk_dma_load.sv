// Load micro-op control. Up to SLOTS loads are held at once, so the bursts of
// the next load are issued while the data of the one before is still in
// flight. Loads retire in order once their last row is taken by the
// scratchpad, with ERR_AXI_RD if any of their beats came back with an error.
module snk_dma_load
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned SLOTS = 4,
    localparam int unsigned SlotPtrW = $clog2(SLOTS),
    localparam int unsigned BeatsW = 20,
    localparam int unsigned LenW = $clog2(MaxBurstBeats),
    localparam int unsigned CountW = $clog2(MaxReadBursts + 1)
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

    // Bursts
    output logic                burst_valid,
    input  logic                burst_ready,
    output logic [AxiAddrW-1:0] burst_addr,
    output logic [    LenW-1:0] burst_len,
    input  logic [  CountW-1:0] bursts_out,

    // Beats as they leave the read channel
    input  logic beat_done,
    input  logic beat_error,
    output logic discard,

    // Gearbox
    output logic [ SLOTS-1:0][SpadRowW-1:0] slot_row_base,
    output logic [ SLOTS-1:0][  LimbRowW:0] slot_rows,
    output logic                            abort,
    output logic [SlotPtrW:0]               abort_ptr,
    input  logic [SlotPtrW:0]               done_ptr,
    input  logic                            unpack_active
);

  localparam int unsigned LaneShift = $clog2(LANES);
  localparam int unsigned BlockShift = 7;

  // Slots
  logic [ SLOTS-1:0][    TagW-1:0] slot_tag;
  logic [ SLOTS-1:0][AxiAddrW-1:0] slot_addr;
  logic [ SLOTS-1:0][  BeatsW-1:0] slot_beats;
  logic [ SLOTS-1:0]               slot_err;
  logic [SlotPtrW:0]               wr_ptr;
  logic [SlotPtrW:0]               issue_ptr;
  logic [SlotPtrW:0]               beat_ptr;
  logic [SlotPtrW:0]               retire_ptr;
  logic [BeatsW-1:0]               beat_count;
  logic                            flushing;
  logic                            accept;

  // A micro-op offered during the flush was issued before it and counts as in
  // flight, so we take it and retire it without traffic. Once the flush input
  // falls, an offer belongs to the next job and waits for our own flush to end.
  assign uop_ready = rst_n && (uop_flush || !flushing)
      && (wr_ptr - retire_ptr) != (SlotPtrW + 1)'(SLOTS);
  assign accept = uop_valid && uop_ready;

  // Beats of a load: num_rows * LANES coefficients of 36 bits, nine beats for
  // every 128 coefficients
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
      slot_row_base[wr_ptr[SlotPtrW-1:0]] <= uop_issue.uop.dst[0].row
          + SpadRowW'(uop_issue.uop.first_row);
    end
  end

  // Burst issue; loads count beats, not bursts
  logic start_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic last_burst;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .burst_last (last_burst)
  );

  // Flush: drop unissued bursts, discard the data of issued ones, then clear
  // the gearbox and retire what is left
  assign discard   = flushing;
  assign abort     = flushing && bursts_out == '0;
  assign abort_ptr = wr_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      issue_ptr    <= '0;
      beat_ptr     <= '0;
      beat_count   <= '0;
      retire_ptr   <= '0;
      flushing     <= 1'b0;
      slot_err     <= '0;
      retire_valid <= 1'b0;
      retire_err   <= ERR_NONE;
      retire_tag   <= '0;
    end else begin
      if (accept) begin
        wr_ptr                         <= wr_ptr + 1'b1;
        slot_err[wr_ptr[SlotPtrW-1:0]] <= 1'b0;
      end
      if (issue_ptr != wr_ptr && !flushing && start_ready) begin
        issue_ptr <= issue_ptr + 1'b1;
      end

      // Beat count per load, to pin each error on its load
      if (beat_done && !flushing) begin
        if (beat_error) begin
          slot_err[beat_ptr[SlotPtrW-1:0]] <= 1'b1;
        end
        if (beat_count == slot_beats[beat_ptr[SlotPtrW-1:0]] - 1'b1) begin
          beat_count <= '0;
          beat_ptr   <= beat_ptr + 1'b1;
        end else begin
          beat_count <= beat_count + 1'b1;
        end
      end

      if (uop_flush) begin
        flushing <= 1'b1;
      end else if (flushing && retire_ptr == wr_ptr && done_ptr == wr_ptr) begin
        flushing <= 1'b0;
      end
      if (flushing) begin
        issue_ptr  <= wr_ptr;
        beat_ptr   <= wr_ptr;
        beat_count <= '0;
      end

      // Retire in order
      retire_valid <= 1'b0;
      if (done_ptr != retire_ptr) begin
        retire_valid <= 1'b1;
        retire_tag   <= slot_tag[retire_ptr[SlotPtrW-1:0]];
        retire_err   <= slot_err[retire_ptr[SlotPtrW-1:0]] ? ERR_AXI_RD : ERR_NONE;
        retire_ptr   <= retire_ptr + 1'b1;
      end
    end
  end

  // The sequencer holds flush until we are quiet, so a finished flush must not
  // count as busy while the flush input is still high.
  assign busy = wr_ptr != retire_ptr || retire_valid || unpack_active ||
      (flushing && bursts_out != '0);

endmodule
