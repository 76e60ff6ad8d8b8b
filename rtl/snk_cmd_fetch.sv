// Ring fetch and job queue of the command unit. We read up to 16 ring entries
// in one burst, never across the wrap and never more than the queue can take,
// and keep one burst in flight. Each arriving descriptor is written to the
// queue RAM at once and checked on its way in, and it counts as queued once its
// code is known. While the unit is stopping, arriving beats are dropped and
// the ring head stays where it is, so those entries are fetched again later.
module snk_cmd_fetch
  import snk_pkg::*;
#(
    parameter int unsigned MAX_LOG_N  = DefaultMaxLogN,
    parameter int unsigned RING_IDX_W = 15,
    parameter int unsigned DEPTH      = JobQueueDepth
) (
    input logic clk,
    input logic rst_n,

    // Ring registers
    input  logic                  fetch_enable,
    input  logic                  discard,
    input  logic                  ring_reset,
    input  logic [  AxiAddrW-1:6] ring_base,
    input  logic [RING_IDX_W-1:0] ring_mask,
    input  logic [RING_IDX_W-1:0] ring_tail,
    output logic [RING_IDX_W-1:0] ring_head,

    // Descriptor reads through the mover
    snk_mem_rd_if.client ring_rd,

    // Queue head
    output logic [           4:0] level,
    output err_e                  head_code,
    output logic [          31:0] head_tag,
    output logic                  head_irq,
    output logic [RING_IDX_W-1:0] head_index,
    input  logic                  pop,
    input  logic                  read_desc,
    input  logic                  hold_ram,
    output logic [     DescW-1:0] desc,

    // Activity and a failed fetch
    output logic busy,
    output logic fetch_error
);

  localparam int unsigned Depth = DEPTH;
  localparam int unsigned SlotW = $clog2(Depth);

  // The queue's pointers wrap, so its depth must be a power of two
  if (Depth != (1 << SlotW)) begin : g_depth_check
    $error("snk_cmd_fetch: DEPTH %0d is not a power of two", Depth);
  end
  localparam int unsigned LevelW = SlotW + 1;
  localparam int unsigned BeatsW = $clog2(MaxBurstBeats + 1);

  // Entry bookkeeping carried through the check
  typedef struct packed {
    logic [SlotW-1:0]      slot;
    logic [31:0]           tag;
    logic                  irq;
    logic [RING_IDX_W-1:0] index;
  } entry_t;

  // Request issue
  logic [RING_IDX_W-1:0] head_q;
  logic [    LevelW-1:0] reserved;
  logic [    BeatsW-1:0] owed_beats;
  logic                  req_valid_q;
  logic [  AxiAddrW-1:0] req_addr_q;
  logic [    BeatsW-1:0] req_beats_q;
  logic [  RING_IDX_W:0] until_end;
  logic [  RING_IDX_W:0] until_tail;
  logic [  RING_IDX_W:0] available;
  logic [    LevelW-1:0] room;
  logic [    BeatsW-1:0] burst;
  logic                  can_issue;

  assign until_end = {1'b0, ring_mask} - {1'b0, head_q} + 1'b1;
  assign until_tail = {1'b0, ring_tail} - {1'b0, head_q};
  assign available = (ring_tail >= head_q) ? until_tail : until_end;
  assign room = LevelW'(Depth) - reserved;

  always_comb begin
    burst = BeatsW'(MaxBurstBeats);
    if (available < (RING_IDX_W + 1)'(burst)) begin
      burst = BeatsW'(available);
    end
    if (room < burst) begin
      burst = room;
    end
  end

  assign can_issue = fetch_enable && !discard && !req_valid_q && (owed_beats == '0) &&
      (ring_tail != head_q) && (room != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_addr_q  <= '0;
      req_beats_q <= '0;
    end else if (can_issue) begin
      req_valid_q <= 1'b1;
      req_addr_q  <= {ring_base + (AxiAddrW - 6)'(head_q), 6'b0};
      req_beats_q <= burst;
    end else if (ring_rd.req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  assign ring_rd.req_valid = req_valid_q;
  assign ring_rd.req_addr  = req_addr_q;
  assign ring_rd.req_beats = 12'(req_beats_q);

  // Responses
  logic beat_fire;
  logic beat_keep;
  logic beat_drop;
  logic burst_failed;

  logic ram_awake;

  assign ring_rd.rsp_ready = !hold_ram && ram_awake;
  assign beat_fire = ring_rd.rsp_valid && ring_rd.rsp_ready;
  assign beat_keep = beat_fire && !discard && !burst_failed && !ring_rd.rsp_error;
  assign beat_drop = beat_fire && !beat_keep;
  assign fetch_error = beat_fire && !discard && !burst_failed && ring_rd.rsp_error;

  // The rest of a burst after a failed beat is dropped too
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_failed <= 1'b0;
    end else if (can_issue) begin
      burst_failed <= 1'b0;
    end else if (fetch_error) begin
      burst_failed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_beats <= '0;
    end else if (req_valid_q && ring_rd.req_ready) begin
      owed_beats <= req_beats_q;
    end else if (beat_fire) begin
      owed_beats <= owed_beats - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ring_reset) begin
      head_q <= '0;
    end else if (beat_keep) begin
      head_q <= (head_q + 1'b1) & ring_mask;
    end
  end

  // Slots reserved for queued, checking and requested entries
  logic [LevelW-1:0] reserve_add;
  logic [LevelW-1:0] reserve_sub;

  assign reserve_add = can_issue ? burst : '0;
  assign reserve_sub = LevelW'(pop) + LevelW'(beat_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + reserve_add - reserve_sub;
    end
  end

  // Queue RAM, written as beats arrive and read at the head
  logic [SlotW-1:0] write_slot;
  logic [SlotW-1:0] read_slot;
  logic             ram_en;

  assign ram_en = beat_keep || read_desc;

  // Two halves, so each array stays within the size that synthesis keeps in flops
  localparam int unsigned Halves = 2;
  localparam int unsigned HalfW = DescW / Halves;

  logic [Halves-1:0] half_awake;

  for (genvar half = 0; half < Halves; half++) begin : g_queue_ram
    snk_ram_1rw #(
        .WIDTH(HalfW),
        .DEPTH(Depth)
    ) u_queue_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .sleep(1'b0),
        .awake(half_awake[half]),
        .en   (ram_en),
        .we   (beat_keep),
        .addr (beat_keep ? write_slot : read_slot),
        .wdata(ring_rd.rsp_data[half*HalfW+:HalfW]),
        .rdata(desc[half*HalfW+:HalfW])
    );
  end

  assign ram_awake = &half_awake;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= '0;
    end else if (beat_keep) begin
      write_slot <= write_slot + 1'b1;
    end
  end

  // Check on the way in
  entry_t entry_in;
  entry_t entry_out;
  logic   checked_valid;
  err_e   checked_code;

  assign entry_in.slot  = write_slot;
  assign entry_in.tag   = ring_rd.rsp_data[DescTag+:32];
  assign entry_in.irq   = ring_rd.rsp_data[DescFlagIrq];
  assign entry_in.index = head_q;

  snk_cmd_check #(
      .MAX_LOG_N(MAX_LOG_N),
      .PAYLOAD_W($bits(entry_t))
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (beat_keep),
      .in_desc    (ring_rd.rsp_data),
      .in_payload (entry_in),
      .out_valid  (checked_valid),
      .out_code   (checked_code),
      .out_payload(entry_out)
  );

  // Per-entry details kept in flops beside the RAM
  err_e [ Depth-1:0]                 entry_code;
  logic [ Depth-1:0][          31:0] entry_tag;
  logic [ Depth-1:0]                 entry_irq;
  logic [ Depth-1:0][RING_IDX_W-1:0] entry_index;
  logic [LevelW-1:0]                 level_q;
  logic [       1:0]                 checking;

  always_ff @(posedge clk) begin
    if (checked_valid) begin
      entry_code[entry_out.slot]  <= checked_code;
      entry_tag[entry_out.slot]   <= entry_out.tag;
      entry_irq[entry_out.slot]   <= entry_out.irq;
      entry_index[entry_out.slot] <= entry_out.index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_slot <= '0;
      level_q   <= '0;
    end else begin
      if (pop) begin
        read_slot <= read_slot + 1'b1;
      end
      level_q <= level_q + LevelW'(checked_valid) - LevelW'(pop);
    end
  end

  // Beats inside the check pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking <= '0;
    end else begin
      checking <= {checking[0], beat_keep};
    end
  end

  assign level = 5'(level_q);
  assign head_code = entry_code[read_slot];
  assign head_tag = entry_tag[read_slot];
  assign head_irq = entry_irq[read_slot];
  assign head_index = entry_index[read_slot];
  assign ring_head = head_q;
  assign busy = req_valid_q || (owed_beats != '0) || (checking != '0);

endmodule
