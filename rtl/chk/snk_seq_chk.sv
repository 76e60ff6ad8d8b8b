// Assertions on the dispatcher: region ordering, queues, retire, clock enables and idle state
module snk_seq_chk
  import snk_pkg::*;
#(
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned INFLIGHT_DEPTH = 4,
    localparam int unsigned UnitW = clog2_min1(NumUnits)
) (
    input logic clk,
    input logic rst_n,

    input logic uop_valid,
    input logic uop_ready,
    input uop_t uop,
    input logic flush,

    input logic            entry_valid,
    input logic            entry_known_unit,
    input logic            entry_push,
    input logic [TagW-1:0] entry_tag,
    input uop_t            entry_uop,

    input logic   [NumUnits-1:0] issue,
    input logic   [NumUnits-1:0] slot_valid,
    input issue_t [NumUnits-1:0] slot_issue,
    input logic   [NumUnits-1:0] unit_ready,
    input logic   [NumUnits-1:0] unit_work,
    input logic   [NumUnits-1:0] unit_busy,

    input logic [NumUnits-1:0]           unit_retire_valid,
    input logic [NumUnits-1:0][TagW-1:0] unit_retire_tag,
    input logic [NumUnits-1:0]           retire_q,

    input logic flushing,
    input logic sb_clear,
    input logic drained,
    input logic err_valid,
    input logic [1:0] transfer_error,

    input logic [  NumUnits-1:0] head_valid,
    input logic [  NumUnits-1:0] prime_valid,
    input logic                  read_pending,
    input logic [     UnitW-1:0] read_unit,
    input logic                  counts_balanced,
    input logic                  counts_clear,
    input logic [NumRegions-1:0] region_live
);

  // Program-order record of every micro-op that entered and has not retired
  typedef struct packed {
    logic [TagW-1:0]       tag;
    logic [NumRegions-1:0] reads;
    logic [NumRegions-1:0] writes;
  } access_t;

  access_t            outstanding  [       $];
  logic    [TagW-1:0] pending_tags [NumUnits] [$];
  logic    [TagW-1:0] inflight_tags[NumUnits] [$];

  function automatic access_t access_of(input logic [TagW-1:0] tag, input uop_t op);
    access_t access;
    access.tag    = tag;
    access.reads  = '0;
    access.writes = '0;
    for (int k = 0; k < 4; k++) begin
      if (op.src[k].valid) begin
        access.reads[op.src[k].region] = 1'b1;
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (op.dst[j].valid) begin
        access.writes[op.dst[j].region] = 1'b1;
      end
    end
    return access;
  endfunction

  task automatic remove_outstanding(input logic [TagW-1:0] tag);
    for (int i = 0; i < outstanding.size(); i++) begin
      if (outstanding[i].tag == tag) begin
        outstanding.delete(i);
        return;
      end
    end
  endtask

  // Walking the outstanding list for every unit on every cycle took a tenth of a
  // reduced-build run, so the hazard flags are worked out again only after a
  // clock edge that could change the model, which this count marks.
  int unsigned model_changes = 0;

  // Model updates
  always_ff @(posedge clk) begin
    if (!rst_n || entry_push || (issue != '0) || (retire_q != '0) || flushing) begin
      model_changes <= model_changes + 1;
    end
    if (!rst_n) begin
      outstanding.delete();
      for (int u = 0; u < NumUnits; u++) begin
        pending_tags[u].delete();
        inflight_tags[u].delete();
      end
    end else begin
      if (entry_push) begin
        outstanding.push_back(access_of(entry_tag, entry_uop));
        pending_tags[entry_uop.unit].push_back(entry_tag);
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (issue[u] && (pending_tags[u].size() != 0)) begin
          inflight_tags[u].push_back(pending_tags[u].pop_front());
        end
        if (retire_q[u] && (inflight_tags[u].size() != 0)) begin
          remove_outstanding(inflight_tags[u].pop_front());
        end
      end
      if (flushing) begin
        for (int u = 0; u < NumUnits; u++) begin
          while (pending_tags[u].size() != 0) begin
            remove_outstanding(pending_tags[u].pop_front());
          end
        end
      end
    end
  end

  // The flags below are settled on the falling edge from the state after the
  // rising one, so the concurrent assertions sample them like registers.
  logic [NumUnits-1:0]           raw_hazard;
  logic [NumUnits-1:0]           overwrite_hazard;
  logic [NumUnits-1:0]           queue_empty;
  logic [NumUnits-1:0]           queue_full;
  logic [NumUnits-1:0]           inflight_empty;
  logic [NumUnits-1:0]           inflight_full;
  logic [NumUnits-1:0][TagW-1:0] head_tag;
  logic [NumUnits-1:0][TagW-1:0] retire_expected;
  logic [NumUnits-1:0]           retire_known;
  logic                          model_empty;
  logic [        31:0]           hazard_changes;

  always_ff @(negedge clk) begin
    model_empty <= (outstanding.size() == 0);
    for (int u = 0; u < NumUnits; u++) begin
      int unsigned inflight_size;
      inflight_size = inflight_tags[u].size();
      queue_empty[u] <= (pending_tags[u].size() == 0);
      queue_full[u] <= (pending_tags[u].size() >= QUEUE_DEPTH);
      inflight_empty[u] <= (inflight_size == 0);
      inflight_full[u] <= (inflight_size >= INFLIGHT_DEPTH);
      head_tag[u] <= (pending_tags[u].size() != 0) ? pending_tags[u][0] : '0;

      // A retire seen one cycle ago is still at the front
      retire_known[u] <= (inflight_size > (retire_q[u] ? 1 : 0));
      retire_expected[u] <= '0;
      if (inflight_size > (retire_q[u] ? 1 : 0)) begin
        retire_expected[u] <= inflight_tags[u][retire_q[u]?1 : 0];
      end
    end

    // Hazards of each head against the micro-ops ahead of it
    if (hazard_changes !== model_changes) begin
      hazard_changes <= model_changes;
      for (int u = 0; u < NumUnits; u++) begin
        raw_hazard[u] <= 1'b0;
        overwrite_hazard[u] <= 1'b0;
        if (pending_tags[u].size() != 0) begin
          logic [NumRegions-1:0] earlier_reads;
          logic [NumRegions-1:0] earlier_writes;
          earlier_reads  = '0;
          earlier_writes = '0;
          foreach (outstanding[i]) begin
            if (outstanding[i].tag == pending_tags[u][0]) begin
              raw_hazard[u] <= |(earlier_writes & outstanding[i].reads);
              overwrite_hazard[u] <= |((earlier_reads | earlier_writes) & outstanding[i].writes);
              break;
            end
            earlier_reads |= outstanding[i].reads;
            earlier_writes |= outstanding[i].writes;
          end
        end
      end
    end
  end

  // Expander handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      uop_valid && !uop_ready && !flush |=> (uop_valid && $stable(
      uop
  )) || flush)
  else $error("snk_seq_chk: micro-op changed or withdrawn while stalled");

  // Every operand row lies in the scratchpad, so the dispatcher's cut to its
  // row bits changes no row. A block operand's rows all lie in it too.
  logic operand_outside;

  always_comb begin
    operand_outside = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (uop.src[k].valid && 64'(uop.src[k].row) + (uop.src[k].block ? 64'(uop.num_rows) : 64'd1)
          > 64'(BANKS) * 64'(BANK_ROWS)) begin
        operand_outside = 1'b1;
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (uop.dst[j].valid && 64'(uop.dst[j].row) + (uop.dst[j].block ? 64'(uop.num_rows) : 64'd1)
          > 64'(BANKS) * 64'(BANK_ROWS)) begin
        operand_outside = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) uop_valid |-> !operand_outside)
  else $error("snk_seq_chk: micro-op names a row outside the scratchpad");

  // A micro-op that names no unit is held until the flush and raises an error
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && !entry_known_unit && !flushing |=> entry_valid || flushing)
  else $error("snk_seq_chk: micro-op that names no unit was dropped");

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && !entry_known_unit && !flushing |=> err_valid || flushing)
  else $error("snk_seq_chk: micro-op that names no unit raised no error");

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && !entry_known_unit |-> !entry_push)
  else $error("snk_seq_chk: micro-op that names no unit entered a queue");

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit
    // Region ordering
    assert property (@(posedge clk) disable iff (!rst_n) issue[u] |-> !raw_hazard[u])
    else
      $error("snk_seq_chk: unit %0d issued a read of a region whose producer has not retired", u);

    assert property (@(posedge clk) disable iff (!rst_n) issue[u] |-> !overwrite_hazard[u])
    else $error("snk_seq_chk: unit %0d issued a write over an earlier unretired access", u);

    // Queue bounds
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_push && (entry_uop.unit == unit_e'(u)) |-> !queue_full[u])
    else $error("snk_seq_chk: pending queue %0d overflow", u);

    assert property (@(posedge clk) disable iff (!rst_n) issue[u] |-> !queue_empty[u])
    else $error("snk_seq_chk: pending queue %0d underflow", u);

    assert property (@(posedge clk) disable iff (!rst_n) issue[u] |-> !inflight_full[u])
    else $error("snk_seq_chk: unit %0d has too many micro-ops in flight", u);

    // Issue slot
    assert property (@(posedge clk) disable iff (!rst_n) issue[u] |=> slot_valid[u] &&
        (slot_issue[u].tag == $past(
        head_tag[u]
    )) && (slot_issue[u].uop.unit == unit_e'(u)))
    else $error("snk_seq_chk: unit %0d slot does not hold the issued head", u);

    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid[u] && !unit_ready[u] |=> slot_valid[u] && $stable(
        slot_issue[u]
    ))
    else $error("snk_seq_chk: unit %0d slot changed before it was taken", u);

    assert property (@(posedge clk) disable iff (!rst_n) issue[u] |-> !flushing)
    else $error("snk_seq_chk: unit %0d issued during a flush", u);

    // One retire per issue, in issue order
    assert property (@(posedge clk) disable iff (!rst_n) unit_retire_valid[u] |->
        retire_known[u] && (unit_retire_tag[u] == retire_expected[u]))
    else
      $error(
          "snk_seq_chk: unit %0d retired tag %0h out of order or never issued",
          u,
          unit_retire_tag[u]
      );

    assert property (@(posedge clk) disable iff (!rst_n) retire_q[u] |-> !inflight_empty[u])
    else $error("snk_seq_chk: unit %0d retired more than it was issued", u);

    // Clock enable rule
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid[u] |-> unit_work[u])
    else $error("snk_seq_chk: unit %0d has work in its slot but no clock enable", u);
  end

  // A flush must end once the units are quiet. A micro-op stranded in an issue
  // slot that its unit refuses keeps the scoreboard from draining and hangs the job.
  assert property (@(posedge clk) disable iff (!rst_n)
      (flushing && unit_busy == '0) [* 8] |-> drained)
  else $error("snk_seq_chk: flush still held with every unit quiet");

  // The scoreboard is cleared only once nothing is outstanding
  assert property (@(posedge clk) disable iff (!rst_n) sb_clear |-> model_empty)
  else $error("snk_seq_chk: scoreboard cleared with micro-ops outstanding");

  // Idle and flushed state. The expander completes a job once it sees the core
  // idle, and a plain job stopped before its first micro-op completes with no
  // flush at all, so whatever is left here meets the next job's first micro-ops.
  assert property (@(posedge clk) disable iff (!rst_n) drained |-> model_empty && slot_valid == '0)
  else $error("snk_seq_chk: core idle with a micro-op outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) drained && !flushing |-> counts_balanced)
  else $error("snk_seq_chk: core idle with region accesses entered but never retired");

  assert property (@(posedge clk) disable iff (!rst_n) flushing && drained && !flush |=> !flushing)
  else $error("snk_seq_chk: flush still held after the core drained");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      flushing
  ) |-> counts_clear && region_live == '0 && !err_valid && model_empty)
  else $error("snk_seq_chk: flush ended with regions, counts or an error notice left");

  // A prime fetched or being read belongs to a queue head, so no queue that
  // empties keeps one for the next micro-op of its unit
  for (genvar u = 0; u < NumUnits; u++) begin : g_prime
    assert property (@(posedge clk) disable iff (!rst_n) prime_valid[u] |-> head_valid[u])
    else $error("snk_seq_chk: unit %0d holds a fetched prime with an empty queue", u);
  end

  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> head_valid[read_unit])
  else $error("snk_seq_chk: prime read for an empty queue");

  // A mover error must reach the notice while the core is still busy. The
  // expander ends a job that it sees idle before the notice, with no flush to
  // clear it, and the notice would then stop the next job in its setup.
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer_error != '0 |=> !drained || flushing)
  else $error("snk_seq_chk: mover error reported with the core idle");

  // Cover points of the test plan
  logic    [  NumUnits-1:0] war_hazard;
  logic    [NumRegions-1:0] rmw_regions;
  access_t                  entry_access;
  logic    [          31:0] cover_changes;

  // Heads that write a region an earlier micro-op still reads, and regions
  // that an outstanding micro-op both reads and writes, settled like the flags above
  always_ff @(negedge clk) begin
    logic [NumRegions-1:0] chained;
    if (cover_changes !== model_changes) begin
      cover_changes <= model_changes;
      chained = '0;
      foreach (outstanding[i]) chained |= outstanding[i].reads & outstanding[i].writes;
      rmw_regions <= chained;

      for (int u = 0; u < NumUnits; u++) begin
        war_hazard[u] <= 1'b0;
        if (pending_tags[u].size() != 0) begin
          logic [NumRegions-1:0] earlier_reads;
          earlier_reads = '0;
          foreach (outstanding[i]) begin
            if (outstanding[i].tag == pending_tags[u][0]) begin
              war_hazard[u] <= |(earlier_reads & outstanding[i].writes);
              break;
            end
            earlier_reads |= outstanding[i].reads;
          end
        end
      end
    end
  end

  assign entry_access = access_of(entry_tag, entry_uop);

  c_dr01_writer_waits_reader :
  cover property (@(posedge clk) disable iff (!rst_n) |(war_hazard & ~queue_empty & ~issue));

  c_dr02_ntt_gated_with_pending :
  cover property (@(posedge clk) disable iff (!rst_n) !queue_empty[UNIT_NTT] &&
      !unit_work[UNIT_NTT]);

  c_dr16_chained_accumulate :
  cover property (@(posedge clk) disable iff (!rst_n) entry_push &&
      |(entry_access.reads & entry_access.writes & rmw_regions));

  c_err_internal_raised :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid && !entry_known_unit && !flushing);

endmodule

bind snk_seq_dispatch snk_seq_chk #(
    .BANKS         (BANKS),
    .BANK_ROWS     (BANK_ROWS),
    .QUEUE_DEPTH   (QUEUE_DEPTH),
    .INFLIGHT_DEPTH(INFLIGHT_DEPTH)
) u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .uop_valid(seq.uop_valid),
    .uop_ready(seq.uop_ready),
    .uop(seq.uop),
    .flush(seq.flush),
    .entry_valid(entry_valid),
    .entry_known_unit(entry_known_unit),
    .entry_push(entry_push),
    .entry_tag(entry_tag),
    .entry_uop(entry_uop),
    .issue(issue),
    .slot_valid(slot_valid),
    .slot_issue(slot_issue),
    .unit_ready(unit_ready),
    .unit_work(unit_work),
    .unit_busy(unit_busy),
    .unit_retire_valid(unit_retire_valid),
    .unit_retire_tag({
      bconv_uop.retire_tag,
      lanes_uop.retire_tag,
      ntt_uop.retire_tag,
      store_uop.retire_tag,
      load_uop.retire_tag
    }),
    .retire_q(retire_q),
    .flushing(flushing),
    .sb_clear(sb_clear),
    .drained(drained),
    .err_valid(seq.err_valid),
    .transfer_error(transfer_error),
    .head_valid(head_valid),
    .prime_valid(prime_valid),
    .read_pending(read_pending),
    .read_unit(read_unit),
    .counts_balanced((u_scoreboard.writes_entered == u_scoreboard.writes_retired) &&
                     (u_scoreboard.reads_entered == u_scoreboard.reads_retired)),
    .counts_clear((u_scoreboard.writes_entered == '0) && (u_scoreboard.reads_entered == '0) &&
                  (u_scoreboard.writes_retired == '0) && (u_scoreboard.reads_retired == '0)),
    .region_live(region_live)
);
