// Proof harness for the region scoreboard. We watch one region, chosen freely
// and held for the whole run, and keep each unit's outstanding micro-ops in
// program order with their accesses to that region and their rank in the
// program order of all outstanding micro-ops (0 is the oldest). Every issue is
// checked against every older micro-op that has not retired.
module seq_scoreboard_fv #(
    parameter int unsigned NumRegions = 4,
    parameter int unsigned NumUnits = 2,
    parameter int unsigned NumSrc = 2,
    parameter int unsigned NumDst = 2,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned InflightDepth = 2,
    parameter int unsigned RegionW = 2,
    parameter int unsigned UnitW = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [RegionW-1:0] watch,

    input logic                             enter_valid,
    input logic [   UnitW-1:0]              enter_unit,
    input logic [  NumSrc-1:0]              enter_src_valid,
    input logic [  NumSrc-1:0]              enter_src_last,
    input logic [  NumSrc-1:0][RegionW-1:0] enter_src_region,
    input logic [  NumDst-1:0]              enter_dst_valid,
    input logic [  NumDst-1:0]              enter_dst_last,
    input logic [  NumDst-1:0][RegionW-1:0] enter_dst_region,
    input logic [NumUnits-1:0]              issue,
    input logic [NumUnits-1:0]              retire,
    input logic                             flush,
    input logic                             clear
);

  localparam int unsigned NumOperands = NumSrc + NumDst;
  localparam int unsigned PerUnit = QueueDepth + InflightDepth;
  localparam int unsigned NumSlots = NumUnits * PerUnit;
  localparam int unsigned ListCountW = $clog2(PerUnit + 1);
  localparam int unsigned CountW = $clog2(NumSlots + 1);

  logic                       enter_ready;
  logic [  NumUnits-1:0]      head_valid;
  logic [  NumUnits-1:0]      head_met;
  logic [  NumUnits-1:0]      head_ready;
  logic [  NumUnits-1:0]      inflight_any;
  logic                       pending_empty;
  logic [NumRegions-1:0]      region_live;
  logic [  NumUnits-1:0][0:0] head_payload;
  logic [  NumUnits-1:0][0:0] head_mask;
  logic [           0:0]      pending_mask;

  snk_seq_scoreboard #(
      .NUM_REGIONS   (NumRegions),
      .NUM_UNITS     (NumUnits),
      .NUM_SRC       (NumSrc),
      .NUM_DST       (NumDst),
      .QUEUE_DEPTH   (QueueDepth),
      .INFLIGHT_DEPTH(InflightDepth),
      .PAYLOAD_W     (1),
      .MASK_W        (1)
  ) u_scoreboard (
      .clk             (clk),
      .rst_n           (rst_n),
      .enter_valid     (enter_valid),
      .enter_ready     (enter_ready),
      .enter_unit      (enter_unit),
      .enter_src_valid (enter_src_valid),
      .enter_src_last  (enter_src_last),
      .enter_src_region(enter_src_region),
      .enter_dst_valid (enter_dst_valid),
      .enter_dst_last  (enter_dst_last),
      .enter_dst_region(enter_dst_region),
      .enter_payload   (1'b0),
      .enter_mask      (1'b0),
      .head_valid      (head_valid),
      .head_met        (head_met),
      .head_ready      (head_ready),
      .head_payload    (head_payload),
      .head_mask       (head_mask),
      .issue           (issue),
      .retire          (retire),
      .pending_mask    (pending_mask),
      .flush           (flush),
      .clear           (clear),
      .inflight_any    (inflight_any),
      .pending_empty   (pending_empty),
      .region_live     (region_live)
  );

  // Reset first, then the dispatcher's side of the contract
  logic               started = 1'b0;
  logic               dirty;
  logic [RegionW-1:0] watch_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch == watch_q);
    end
    for (int u = 0; u < NumUnits; u++) begin
      assume (!issue[u] || head_ready[u]);
      assume (!retire[u] || inflight_any[u]);
    end
    assume (!clear || (pending_empty && (inflight_any == '0) && (retire == '0)));
    assume (!enter_valid || !dirty);
  end

  // After a flush nothing enters until the counters are cleared
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      dirty <= 1'b0;
    end else if (flush) begin
      dirty <= 1'b1;
    end
  end

  // Outstanding micro-ops per unit in program order: rank and accesses of the
  // watched region
  localparam int unsigned RankW = $clog2(NumSlots + 1);

  logic [NumUnits-1:0][   PerUnit-1:0][RankW-1:0] list_rank;
  logic [NumUnits-1:0][   PerUnit-1:0]           list_reads;
  logic [NumUnits-1:0][   PerUnit-1:0]           list_writes;
  logic [NumUnits-1:0][ListCountW-1:0]           unit_count;
  logic [NumUnits-1:0][ListCountW-1:0]           unit_issued;

  logic                                          enter_fire;

  assign enter_fire = enter_valid && enter_ready;

  function automatic logic reads_watch(input logic [NumOperands-1:0] valid,
                                       input logic [NumOperands-1:0][RegionW-1:0] region,
                                       input logic [RegionW-1:0] watched);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < NumSrc; k++) begin
      hit |= valid[k] && (region[k] == watched);
    end
    return hit;
  endfunction

  function automatic logic writes_watch(input logic [NumOperands-1:0] valid,
                                        input logic [NumOperands-1:0][RegionW-1:0] region,
                                        input logic [RegionW-1:0] watched);
    logic hit;
    hit = 1'b0;
    for (int k = NumSrc; k < NumOperands; k++) begin
      hit |= valid[k] && (region[k] == watched);
    end
    return hit;
  endfunction

  // Ordering rules on every issue
  always_comb begin
    if (started && rst_n) begin
      for (int u = 0; u < NumUnits; u++) begin
        if (issue[u]) begin
          logic [RankW-1:0] mine;
          logic reads;
          logic writes;
          mine   = list_rank[u][unit_issued[u]];
          reads  = list_reads[u][unit_issued[u]];
          writes = list_writes[u][unit_issued[u]];
          assert (unit_issued[u] < unit_count[u]);
          for (int v = 0; v < NumUnits; v++) begin
            for (int i = 0; i < PerUnit; i++) begin
              if ((ListCountW'(i) < unit_count[v]) && (list_rank[v][i] < mine)) begin
                assert (!(list_writes[v][i] && reads));
                assert (!((list_reads[v][i] || list_writes[v][i]) && writes));
              end
            end
          end
        end
      end
    end
  end

  // List updates. Retire drops a unit's head and flush its pending entries,
  // and the ranks of what stays close up.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_count  <= '0;
      unit_issued <= '0;
    end else begin
      logic [NumUnits-1:0][PerUnit-1:0] stays;
      logic [NumUnits-1:0][PerUnit-1:0][RankW-1:0] rank_next;
      logic [RankW-1:0] remaining;

      remaining = '0;
      for (int u = 0; u < NumUnits; u++) begin
        for (int i = 0; i < PerUnit; i++) begin
          stays[u][i] = (ListCountW'(i) < unit_count[u]) && !(retire[u] && (i == 0)) &&
              !(flush && (ListCountW'(i) >= unit_issued[u]));
          remaining += RankW'(stays[u][i]);
        end
      end
      for (int u = 0; u < NumUnits; u++) begin
        for (int i = 0; i < PerUnit; i++) begin
          rank_next[u][i] = '0;
          for (int v = 0; v < NumUnits; v++) begin
            for (int j = 0; j < PerUnit; j++) begin
              rank_next[u][i] += RankW'(stays[v][j] && (list_rank[v][j] < list_rank[u][i]));
            end
          end
        end
      end

      for (int u = 0; u < NumUnits; u++) begin
        logic [ListCountW-1:0] count;
        logic [ListCountW-1:0] issued;
        count  = unit_count[u];
        issued = unit_issued[u];

        for (int i = 0; i < PerUnit; i++) begin
          list_rank[u][i] <= rank_next[u][i];
        end
        if (retire[u]) begin
          for (int i = 0; i < PerUnit - 1; i++) begin
            list_rank[u][i]   <= rank_next[u][i+1];
            list_reads[u][i]  <= list_reads[u][i+1];
            list_writes[u][i] <= list_writes[u][i+1];
          end
          count  = count - 1'b1;
          issued = issued - 1'b1;
        end
        if (issue[u]) begin
          issued = issued + 1'b1;
        end
        if (flush) begin
          count = issued;
        end
        if (enter_fire && (enter_unit == UnitW'(u))) begin
          list_rank[u][count] <= remaining;
          list_reads[u][count] <= reads_watch(
              {enter_dst_valid, enter_src_valid}, {enter_dst_region, enter_src_region}, watch
          );
          list_writes[u][count] <= writes_watch(
              {enter_dst_valid, enter_src_valid}, {enter_dst_region, enter_src_region}, watch
          );
          count = count + 1'b1;
        end
        unit_count[u]  <= count;
        unit_issued[u] <= issued;
      end
    end
  end

  // Invariants that tie the scoreboard's queues and counters to the lists, as
  // the basis of the induction run. They slow a bounded run, so they are
  // compiled only on request.
`ifdef SEQ_FV_INVARIANTS
  always_comb begin
    if (started && rst_n) begin
      logic [RankW-1:0] total;
      total = '0;
      for (int u = 0; u < NumUnits; u++) begin
        total += RankW'(unit_count[u]);
      end
      for (int u = 0; u < NumUnits; u++) begin
        assert (unit_count[u] <= PerUnit);
        assert (unit_issued[u] <= unit_count[u]);
        assert (u_scoreboard.inflight_count[u] == unit_issued[u]);
        assert (u_scoreboard.inflight_count[u] <= InflightDepth);
        assert (u_scoreboard.queue_count[u] <= QueueDepth);
        assert (u_scoreboard.queue_count[u] + unit_issued[u] == unit_count[u]);
        assert (u_scoreboard.queue_rd_ptr[u] < QueueDepth);
        assert (u_scoreboard.inflight_rd_ptr[u] < InflightDepth);
        assert ((u_scoreboard.queue_rd_ptr[u] + u_scoreboard.queue_count[u]) % QueueDepth ==
                u_scoreboard.queue_wr_ptr[u]);
        assert ((u_scoreboard.inflight_rd_ptr[u] + u_scoreboard.inflight_count[u]) % InflightDepth ==
                u_scoreboard.inflight_wr_ptr[u]);
        if (dirty) begin
          assert (u_scoreboard.queue_count[u] == 0);
        end

        // Ranks: below the number outstanding, rising along each list and
        // different between units
        for (int i = 0; i < PerUnit; i++) begin
          if (ListCountW'(i) < unit_count[u]) begin
            assert (list_rank[u][i] < total);
            if (ListCountW'(i + 1) < unit_count[u]) begin
              assert (list_rank[u][i] < list_rank[u][i+1]);
            end
            for (int v = u + 1; v < NumUnits; v++) begin
              for (int j = 0; j < PerUnit; j++) begin
                if (ListCountW'(j) < unit_count[v]) begin
                  assert (list_rank[v][j] != list_rank[u][i]);
                end
              end
            end
          end
        end

        // A registered check still holds for the watched operands of the head
        if (u_scoreboard.met_q[u]) begin
          for (int k = 0; k < NumOperands; k++) begin
            if (u_scoreboard.head_entry[u].access.valid[k] &&
                (u_scoreboard.head_entry[u].access.region[k] == watch)) begin
              assert (u_scoreboard.writes_retired[watch] == u_scoreboard.head_entry[u].need_writes[k]);
              if (k >= NumSrc) begin
                assert (u_scoreboard.reads_retired[watch] ==
                        u_scoreboard.head_entry[u].need_reads[k-NumSrc]);
              end
            end
          end
          assert (u_scoreboard.queue_count[u] != 0);
        end

        // Issued micro-ops: same accesses, and nothing older conflicts with them
        for (int i = 0; i < InflightDepth; i++) begin
          if (ListCountW'(i) < unit_issued[u]) begin
            int unsigned index;
            index = (u_scoreboard.inflight_rd_ptr[u] + i) % InflightDepth;
            assert (reads_watch(
                u_scoreboard.inflight_entry[u][index].valid,
                u_scoreboard.inflight_entry[u][index].region,
                watch
            ) == list_reads[u][i]);
            assert (writes_watch(
                u_scoreboard.inflight_entry[u][index].valid,
                u_scoreboard.inflight_entry[u][index].region,
                watch
            ) == list_writes[u][i]);
            for (int v = 0; v < NumUnits; v++) begin
              for (int j = 0; j < PerUnit; j++) begin
                if ((ListCountW'(j) < unit_count[v]) &&
                    (list_rank[v][j] < list_rank[u][i])) begin
                  assert (!(list_writes[v][j] && list_reads[u][i]));
                  assert (!((list_reads[v][j] || list_writes[v][j]) && list_writes[u][i]));
                end
              end
            end
          end
        end

        // Pending micro-ops: same accesses, and each recorded count is the
        // retired count plus the older outstanding accesses of the region
        for (int i = 0; i < QueueDepth; i++) begin
          if (i < u_scoreboard.queue_count[u]) begin
            int unsigned index;
            logic [ListCountW-1:0] position;
            logic [CountW-1:0] writers;
            logic [CountW-1:0] readers;
            position = unit_issued[u] + ListCountW'(i);
            index = (u_scoreboard.queue_rd_ptr[u] + i) % QueueDepth;
            assert (reads_watch(
                u_scoreboard.queue_entry[u][index].access.valid,
                u_scoreboard.queue_entry[u][index].access.region,
                watch
            ) == list_reads[u][position]);
            assert (writes_watch(
                u_scoreboard.queue_entry[u][index].access.valid,
                u_scoreboard.queue_entry[u][index].access.region,
                watch
            ) == list_writes[u][position]);
            writers = u_scoreboard.writes_retired[watch];
            readers = u_scoreboard.reads_retired[watch];
            for (int v = 0; v < NumUnits; v++) begin
              for (int j = 0; j < PerUnit; j++) begin
                if ((ListCountW'(j) < unit_count[v]) &&
                    (list_rank[v][j] < list_rank[u][position])) begin
                  writers += list_writes[v][j];
                  readers += list_reads[v][j] && !list_writes[v][j];
                end
              end
            end
            for (int k = 0; k < NumOperands; k++) begin
              if (u_scoreboard.queue_entry[u][index].access.valid[k] &&
                  (u_scoreboard.queue_entry[u][index].access.region[k] == watch)) begin
                assert (u_scoreboard.queue_entry[u][index].need_writes[k] == writers);
                if (k >= NumSrc) begin
                  assert (u_scoreboard.queue_entry[u][index].need_reads[k-NumSrc] == readers);
                end
              end
            end
          end
        end
      end

      // Counts of the watched region
      if (!dirty) begin
        logic [CountW-1:0] writers;
        logic [CountW-1:0] readers;
        writers = u_scoreboard.writes_retired[watch];
        readers = u_scoreboard.reads_retired[watch];
        for (int v = 0; v < NumUnits; v++) begin
          for (int j = 0; j < PerUnit; j++) begin
            if (ListCountW'(j) < unit_count[v]) begin
              writers += list_writes[v][j];
              readers += list_reads[v][j] && !list_writes[v][j];
            end
          end
        end
        assert (u_scoreboard.writes_entered[watch] == writers);
        assert (u_scoreboard.reads_entered[watch] == readers);
      end
    end
  end
`endif

endmodule
