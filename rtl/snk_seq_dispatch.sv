// Dispatcher of the sequencer. It takes the expander's in-order micro-op stream,
// tags each micro-op and appends it to the pending queue of its unit in the
// scoreboard. A queue head moves into its unit's issue slot, with its prime
// constants fetched from the prime table, once the scoreboard allows it. From
// the queues and the live regions we also drive the power controller's lookahead.
module snk_seq_dispatch
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    // A limb's ModDown work waits at the head of the in-order lanes queue while
    // the next limb's key loads queue behind it. At 8 entries the key stream
    // stalled at every limb boundary.
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned INFLIGHT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    snk_seq_if.core seq,

    snk_uop_if.seq load_uop,
    snk_uop_if.seq store_uop,
    snk_uop_if.seq ntt_uop,
    snk_uop_if.seq lanes_uop,
    snk_uop_if.seq bconv_uop,

    // Error responses of the mover's loads (bit 0) and stores (bit 1)
    input logic [1:0] transfer_error,

    snk_pwr_if.seq pwr
);

  localparam int unsigned UnitW = clog2_min1(NumUnits);
  localparam int unsigned NumSrc = 4;
  localparam int unsigned NumDst = 2;
  localparam int unsigned LogLanes = $clog2(LANES);
  localparam int unsigned LogBankRows = $clog2(BANK_ROWS);
  localparam int unsigned LimbShiftW = $clog2(MAX_LOG_N + 1);
  localparam int unsigned SpanW = MAX_LOG_N - LogLanes + 7;
  localparam int unsigned RowSumW = ((SpadRowW > SpanW) ? SpadRowW : SpanW) + 1;
  localparam int unsigned BankIdxW = RowSumW - LogBankRows;
  localparam int unsigned PrimeRamW = $bits(prime_t);
  localparam int unsigned RowBits = spad_row_bits(BANKS, BANK_ROWS);

  typedef struct packed {
    logic [TagW-1:0] tag;
    uop_t            uop;
  } pending_t;

  localparam int unsigned PendingW = $bits(pending_t);

  // Unit interfaces as arrays, indexed by unit_e
  logic   [NumUnits-1:0] unit_ready;
  logic   [NumUnits-1:0] unit_retire_valid;
  err_e   [NumUnits-1:0] unit_retire_err;
  logic   [NumUnits-1:0] unit_busy;
  logic   [NumUnits-1:0] slot_valid;
  issue_t [NumUnits-1:0] slot_issue;
  logic                  flushing;

  assign unit_ready[UNIT_DMA_RD] = load_uop.ready;
  assign unit_ready[UNIT_DMA_WR] = store_uop.ready;
  assign unit_ready[UNIT_NTT]    = ntt_uop.ready;
  assign unit_ready[UNIT_LANES]  = lanes_uop.ready;
  assign unit_ready[UNIT_BCONV]  = bconv_uop.ready;

  assign unit_retire_valid[UNIT_DMA_RD] = load_uop.retire_valid;
  assign unit_retire_valid[UNIT_DMA_WR] = store_uop.retire_valid;
  assign unit_retire_valid[UNIT_NTT]    = ntt_uop.retire_valid;
  assign unit_retire_valid[UNIT_LANES]  = lanes_uop.retire_valid;
  assign unit_retire_valid[UNIT_BCONV]  = bconv_uop.retire_valid;

  assign unit_retire_err[UNIT_DMA_RD] = load_uop.retire_err;
  assign unit_retire_err[UNIT_DMA_WR] = store_uop.retire_err;
  assign unit_retire_err[UNIT_NTT]    = ntt_uop.retire_err;
  assign unit_retire_err[UNIT_LANES]  = lanes_uop.retire_err;
  assign unit_retire_err[UNIT_BCONV]  = bconv_uop.retire_err;

  assign unit_busy[UNIT_DMA_RD] = load_uop.busy;
  assign unit_busy[UNIT_DMA_WR] = store_uop.busy;
  assign unit_busy[UNIT_NTT]    = ntt_uop.busy;
  assign unit_busy[UNIT_LANES]  = lanes_uop.busy;
  assign unit_busy[UNIT_BCONV]  = bconv_uop.busy;

  assign load_uop.valid  = slot_valid[UNIT_DMA_RD];
  assign store_uop.valid = slot_valid[UNIT_DMA_WR];
  assign ntt_uop.valid   = slot_valid[UNIT_NTT];
  assign lanes_uop.valid = slot_valid[UNIT_LANES];
  assign bconv_uop.valid = slot_valid[UNIT_BCONV];

  assign load_uop.issue  = slot_issue[UNIT_DMA_RD];
  assign store_uop.issue = slot_issue[UNIT_DMA_WR];
  assign ntt_uop.issue   = slot_issue[UNIT_NTT];
  assign lanes_uop.issue = slot_issue[UNIT_LANES];
  assign bconv_uop.issue = slot_issue[UNIT_BCONV];

  assign load_uop.flush  = flushing;
  assign store_uop.flush = flushing;
  assign ntt_uop.flush   = flushing;
  assign lanes_uop.flush = flushing;
  assign bconv_uop.flush = flushing;

  // Banks covered by rows [row, row + rows)
  function automatic logic [BANKS-1:0] bank_span(input logic [SpadRowW-1:0] row,
                                                 input logic [SpanW-1:0] rows);
    logic [ RowSumW-1:0] last_row;
    logic [BankIdxW-1:0] first_bank;
    logic [BankIdxW-1:0] last_bank;
    logic [   BANKS-1:0] mask;
    last_row   = RowSumW'(row) + RowSumW'(rows) - 1'b1;
    first_bank = BankIdxW'(row >> LogBankRows);
    last_bank  = BankIdxW'(last_row >> LogBankRows);
    for (int b = 0; b < BANKS; b++) begin
      mask[b] = (BankIdxW'(b) >= first_bank) && (BankIdxW'(b) <= last_bank);
    end
    return mask;
  endfunction

  // Operand rows cut to the rows of this scratchpad. The row fields are sized
  // for the largest scratchpad of the build, and we clear the bits above it as
  // a micro-op enters, so the pending queues hold no row bits that no unit uses.
  function automatic uop_t scratchpad_rows(input uop_t value);
    uop_t result;
    result = value;
    for (int k = 0; k < NumSrc; k++) begin
      result.src[k].row = SpadRowW'(value.src[k].row[RowBits-1:0]);
    end
    for (int j = 0; j < NumDst; j++) begin
      result.dst[j].row = SpadRowW'(value.dst[j].row[RowBits-1:0]);
    end
    return result;
  endfunction

  // Entry stage
  logic                                    entry_valid;
  uop_t                                    entry_uop;
  logic     [         TagW-1:0]            entry_tag;
  logic     [         TagW-1:0]            next_tag;
  logic                                    entry_push;
  logic                                    entry_known_unit;
  logic     [        UnitW-1:0]            entry_unit;
  logic     [   LimbShiftW-1:0]            limb_shift;
  logic     [        SpanW-1:0]            limb_rows;
  logic     [        SpanW-1:0]            source_rows;
  logic     [        SpanW-1:0]            block_rows;
  logic     [NumSrc+NumDst-1:0][BANKS-1:0] operand_banks;
  pending_t                                entry_pending;
  logic     [        BANKS-1:0]            entry_banks;

  always_comb begin
    entry_unit = UnitW'(entry_uop.unit);
    entry_known_unit = (entry_uop.unit <= UNIT_BCONV);
    limb_shift       = (entry_uop.log_n > LogNW'(LogLanes)) ?
        LimbShiftW'(entry_uop.log_n - LogNW'(LogLanes)) : '0;
    limb_rows = SpanW'(1) << limb_shift;
  end

  // A converting micro-op reads its count source limbs from one base row, and
  // an accumulating one reads a single limb. A block operand covers the
  // micro-op's rows from its own row.
  always_comb begin
    source_rows = limb_rows;
    if ((entry_uop.unit == UNIT_BCONV) && (entry_uop.op == BconvOpConvert) &&
        (entry_uop.count > 6'd1)) begin
      source_rows = SpanW'(entry_uop.count) << limb_shift;
    end
    block_rows = SpanW'(entry_uop.num_rows);

    for (int k = 0; k < NumSrc; k++) begin
      operand_banks[k] = '0;
      if (entry_uop.src[k].valid) begin
        operand_banks[k] = bank_span(
          entry_uop.src[k].row,
          entry_uop.src[k].block ? block_rows : (k == 0) ? source_rows : limb_rows
        );
      end
    end
    for (int j = 0; j < NumDst; j++) begin
      operand_banks[NumSrc+j] = '0;
      if (entry_uop.dst[j].valid) begin
        operand_banks[NumSrc+j] =
            bank_span(entry_uop.dst[j].row, entry_uop.dst[j].block ? block_rows : limb_rows);
      end
    end

    entry_pending.tag = entry_tag;
    entry_pending.uop = entry_uop;
    entry_banks = '0;
    for (int k = 0; k < NumSrc + NumDst; k++) begin
      entry_banks |= operand_banks[k];
    end
  end

  // Scoreboard
  logic                                sb_enter_ready;
  logic [  NumUnits-1:0]               head_valid;
  logic [  NumUnits-1:0]               head_met;
  logic [  NumUnits-1:0]               head_ready;
  logic [  NumUnits-1:0][PendingW-1:0] head_payload;
  logic [  NumUnits-1:0]               issue;
  logic [  NumUnits-1:0]               retire_q;
  err_e [  NumUnits-1:0]               retire_err_q;
  logic [  NumUnits-1:0][   BANKS-1:0] head_banks;
  logic [     BANKS-1:0]               pending_banks;
  logic [  NumUnits-1:0]               inflight_any;
  logic                                pending_empty;
  logic [NumRegions-1:0]               region_live;
  logic [    NumSrc-1:0]               src_valid;
  logic [    NumSrc-1:0]               src_last;
  logic [    NumSrc-1:0][ RegionW-1:0] src_region;
  logic [    NumDst-1:0]               dst_valid;
  logic [    NumDst-1:0]               dst_last;
  logic [    NumDst-1:0][ RegionW-1:0] dst_region;
  logic                                sb_clear;
  logic                                drained;

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      src_valid[k]  = entry_uop.src[k].valid;
      src_last[k]   = entry_uop.src[k].last_read;
      src_region[k] = entry_uop.src[k].region;
    end
    for (int j = 0; j < NumDst; j++) begin
      dst_valid[j]  = entry_uop.dst[j].valid;
      dst_last[j]   = entry_uop.dst[j].last_read;
      dst_region[j] = entry_uop.dst[j].region;
    end
  end

  assign entry_push = entry_valid && entry_known_unit && sb_enter_ready && !flushing;

  snk_seq_scoreboard #(
      .NUM_REGIONS   (NumRegions),
      .NUM_UNITS     (NumUnits),
      .NUM_SRC       (NumSrc),
      .NUM_DST       (NumDst),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .INFLIGHT_DEPTH(INFLIGHT_DEPTH),
      .PAYLOAD_W     (PendingW),
      .MASK_W        (BANKS)
  ) u_scoreboard (
      .clk             (clk),
      .rst_n           (rst_n),
      .enter_valid     (entry_push),
      .enter_ready     (sb_enter_ready),
      .enter_unit      (entry_unit),
      .enter_src_valid (src_valid),
      .enter_src_last  (src_last),
      .enter_src_region(src_region),
      .enter_dst_valid (dst_valid),
      .enter_dst_last  (dst_last),
      .enter_dst_region(dst_region),
      .enter_payload   (entry_pending),
      .enter_mask      (entry_banks),
      .head_valid      (head_valid),
      .head_met        (head_met),
      .head_ready      (head_ready),
      .head_payload    (head_payload),
      .head_mask       (head_banks),
      .issue           (issue),
      .retire          (retire_q),
      .pending_mask    (pending_banks),
      .flush           (flushing),
      .clear           (sb_clear),
      .inflight_any    (inflight_any),
      .pending_empty   (pending_empty),
      .region_live     (region_live)
  );

  // The entry register frees when its micro-op enters the queue. A micro-op that
  // names no unit stays here, stops the stream and ends the job with INTERNAL
  // until the flush clears it. Reset gates the ready so that no micro-op is
  // taken while the core is held.
  assign seq.uop_ready = rst_n && !flushing && (!entry_valid || entry_push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      next_tag    <= '0;
    end else begin
      if (seq.uop_valid && seq.uop_ready) begin
        entry_valid <= 1'b1;
        next_tag    <= next_tag + 1'b1;
      end else if (entry_push || flushing) begin
        entry_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq.uop_valid && seq.uop_ready) begin
      entry_uop <= scratchpad_rows(seq.uop);
      entry_tag <= next_tag;
    end
  end

  // Bank footprint of each region. The expander may place successive values of
  // one region in different slots, so every producer's banks are added, and a
  // footprint is dropped only once the core is drained and the region is dead.
  logic [NumRegions-1:0][BANKS-1:0] region_banks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_banks <= '0;
    end else begin
      for (int r = 0; r < NumRegions; r++) begin
        if (drained && !region_live[r]) begin
          region_banks[r] <= '0;
        end
      end
      if (entry_push) begin
        for (int j = 0; j < NumDst; j++) begin
          if (entry_uop.dst[j].valid) begin
            region_banks[entry_uop.dst[j].region] <= region_banks[entry_uop.dst[j].region] |
                operand_banks[NumSrc+j];
          end
        end
      end
    end
  end

  // Prime table, read for one queue head a cycle by round robin. A fill
  // invalidates every fetched prime so that no head issues with a stale one.
  logic                     prime_awake;
  logic     [ NumUnits-1:0] prime_valid;
  prime_t   [ NumUnits-1:0] prime_held;
  logic     [ NumUnits-1:0] prime_request;
  logic     [ NumUnits-1:0] prime_grant;
  logic     [    UnitW-1:0] grant_unit;
  logic     [    UnitW-1:0] rotate;
  logic                     read_pending;
  logic     [    UnitW-1:0] read_unit;
  logic     [PrimeIdxW-1:0] grant_index;
  logic     [PrimeRamW-1:0] prime_rdata;
  logic     [ NumUnits-1:0] prime_ready;
  prime_t   [ NumUnits-1:0] prime_now;
  pending_t [ NumUnits-1:0] head_pending;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      head_pending[u] = pending_t'(head_payload[u]);
      prime_request[u] = head_valid[u] && !prime_valid[u] &&
          !(read_pending && (read_unit == UnitW'(u)));
    end

    // Round robin from the unit after the last grant
    prime_grant = '0;
    grant_unit  = '0;
    for (int offset = NumUnits - 1; offset >= 0; offset--) begin
      logic [UnitW:0] candidate;
      candidate = (UnitW + 1)'(rotate) + (UnitW + 1)'(offset);
      if (candidate >= (UnitW + 1)'(NumUnits)) begin
        candidate = candidate - (UnitW + 1)'(NumUnits);
      end
      if (prime_request[candidate[UnitW-1:0]]) begin
        grant_unit = candidate[UnitW-1:0];
      end
    end
    if (!seq.prime_we && prime_awake && !flushing) begin
      prime_grant[grant_unit] = prime_request[grant_unit];
    end
    grant_index = head_pending[grant_unit].uop.prime;

    for (int u = 0; u < NumUnits; u++) begin
      prime_ready[u] = prime_valid[u] ||
          (read_pending && (read_unit == UnitW'(u)) && !seq.prime_we);
      prime_now[u] = prime_valid[u] ? prime_held[u] : prime_t'(prime_rdata);
    end
  end

  snk_ram_1rw #(
      .WIDTH(PrimeRamW),
      .DEPTH(MaxPrimes)
  ) u_prime_table (
      .clk  (clk),
      .rst_n(rst_n),
      .sleep(1'b0),
      .awake(prime_awake),
      .en   (seq.prime_we || (prime_grant != '0)),
      .we   (seq.prime_we),
      .addr (seq.prime_we ? seq.prime_idx : grant_index),
      .wdata(seq.prime_data),
      .rdata(prime_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prime_valid  <= '0;
      read_pending <= 1'b0;
      read_unit    <= '0;
      rotate       <= '0;
    end else begin
      read_pending <= (prime_grant != '0);
      if (prime_grant != '0) begin
        read_unit <= grant_unit;
        rotate    <= (grant_unit == UnitW'(NumUnits - 1)) ? '0 : grant_unit + 1'b1;
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (seq.prime_we || flushing || issue[u]) begin
          prime_valid[u] <= 1'b0;
        end else if (read_pending && (read_unit == UnitW'(u))) begin
          prime_valid[u] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < NumUnits; u++) begin
      if (read_pending && (read_unit == UnitW'(u)) && !prime_valid[u]) begin
        prime_held[u] <= prime_t'(prime_rdata);
      end
    end
  end

  // Issue slots
  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      issue[u] = head_ready[u] && prime_ready[u] && !flushing && (!slot_valid[u] || unit_ready[u]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      for (int u = 0; u < NumUnits; u++) begin
        if (issue[u]) begin
          slot_valid[u] <= 1'b1;
        end else if (unit_ready[u]) begin
          slot_valid[u] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < NumUnits; u++) begin
      if (issue[u]) begin
        slot_issue[u].tag   <= head_pending[u].tag;
        slot_issue[u].prime <= prime_now[u];
        slot_issue[u].uop   <= head_pending[u].uop;
      end
    end
  end

  logic [NumUnits-1:0][BANKS-1:0] slot_banks;

  always_ff @(posedge clk) begin
    for (int u = 0; u < NumUnits; u++) begin
      if (issue[u]) begin
        slot_banks[u] <= head_banks[u];
      end
    end
  end

  // Retire, registered before it reaches the scoreboard
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_q     <= '0;
      retire_err_q <= {NumUnits{ERR_NONE}};
    end else begin
      retire_q     <= unit_retire_valid;
      retire_err_q <= unit_retire_err;
    end
  end

  // First unit error since the last flush
  logic error_seen;
  err_e error_code;
  err_e first_error;

  always_comb begin
    first_error = ERR_NONE;
    if (entry_valid && !entry_known_unit && !flushing) begin
      first_error = ERR_INTERNAL;
    end
    if (transfer_error[1]) begin
      first_error = ERR_AXI_WR;
    end
    if (transfer_error[0]) begin
      first_error = ERR_AXI_RD;
    end
    for (int u = NumUnits - 1; u >= 0; u--) begin
      if (retire_q[u] && (retire_err_q[u] != ERR_NONE)) begin
        first_error = retire_err_q[u];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sb_clear) begin
      error_seen <= 1'b0;
      error_code <= ERR_NONE;
    end else if (!error_seen && (first_error != ERR_NONE)) begin
      error_seen <= 1'b1;
      error_code <= first_error;
    end
  end

  assign seq.err_valid = error_seen;
  assign seq.err_code  = error_code;

  // Flush and idle. The flush holds until every issued micro-op has retired and
  // every unit is quiet, and the scoreboard is cleared in that cycle.
  logic flush_q;

  assign drained = pending_empty && (inflight_any == '0) && (retire_q == '0) &&
      (unit_busy == '0) && !entry_valid;
  assign flushing = seq.flush || flush_q;
  assign sb_clear = flushing && drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= seq.flush || (flush_q && !drained);
    end
  end

  assign seq.idle = drained;

  // Lookahead to the power controller
  logic [BANKS-1:0] bank_live_q;
  logic [BANKS-1:0] bank_wanted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_live_q   <= '0;
      bank_wanted_q <= '0;
    end else begin
      logic [BANKS-1:0] live_banks;
      logic [BANKS-1:0] wanted_banks;
      live_banks = '0;
      for (int r = 0; r < NumRegions; r++) begin
        if (region_live[r]) begin
          live_banks |= region_banks[r];
        end
      end
      wanted_banks = pending_banks;
      if (entry_valid) begin
        wanted_banks |= entry_banks;
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (slot_valid[u]) begin
          wanted_banks |= slot_banks[u];
        end
      end
      bank_live_q   <= live_banks;
      bank_wanted_q <= wanted_banks;
    end
  end

  assign pwr.bank_live   = bank_live_q;
  assign pwr.bank_wanted = bank_wanted_q;

  // A unit is enabled while its slot holds a micro-op or its head can issue now
  logic [NumUnits-1:0] unit_work;

  assign unit_work = slot_valid | (head_valid & head_met);

  assign pwr.unit_work[GATE_NTT] = unit_work[UNIT_NTT];
  assign pwr.unit_work[GATE_BCONV] = unit_work[UNIT_BCONV];
  assign pwr.unit_work[GATE_LANES] = unit_work[UNIT_LANES];
  assign pwr.unit_work[GATE_DMA] = unit_work[UNIT_DMA_RD] || unit_work[UNIT_DMA_WR];

endmodule
