// Assertions on the automorphism unit, bound into every instance
module snk_auto_chk
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned INFLIGHT = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                    req_valid,
    input logic                    req_ready,
    input logic [    SpadRowW-1:0] req_base,
    input logic [    LimbRowW-1:0] req_index,
    input logic [     GaloisW-1:0] req_galois,
    input logic [       LogNW-1:0] req_log_n,
    input logic                    rsp_valid,
    input logic [LANES*CoeffW-1:0] rsp_data,

    input logic                    spad_req_valid,
    input logic                    spad_req_ready,
    input logic [    SpadRowW-1:0] spad_req_row,
    input logic                    spad_req_pair,
    input logic                    spad_rsp_valid,
    input logic [LANES*CoeffW-1:0] spad_rsp_data,

    input logic [$clog2(INFLIGHT+1)-1:0] inflight,

    input logic                      s1_valid,
    input logic                      s2_valid,
    input logic                      s3_valid,
    input logic                      s4_valid,
    input logic [$clog2(INFLIGHT):0] write_ptr,
    input logic [$clog2(INFLIGHT):0] issue_ptr,
    input logic [$clog2(INFLIGHT):0] read_ptr,
    input logic                      r1_valid,
    input logic                      r2_valid,
    input logic                      r3_valid
);

  localparam int unsigned LaneW = $clog2(LANES);

  typedef struct {
    logic [SpadRowW-1:0] row;
    int unsigned         source_lane[LANES];
  } expect_t;

  typedef struct {
    logic [LANES*CoeffW-1:0] data;
    int unsigned             source_lane[LANES];
  } fetched_t;

  expect_t  issued   [$];
  expect_t  requested[$];
  fetched_t fetched  [$];

  function automatic int unsigned reverse(int unsigned value, int unsigned width);
    int unsigned result = 0;
    for (int unsigned b = 0; b < width; b++) begin
      result |= ((value >> b) & 1) << (width - 1 - b);
    end
    return result;
  endfunction

  // Supported requests
  a_ring_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> 32'(req_log_n) >= 2 * LaneW && 32'(req_log_n) <= MAX_LOG_N);

  a_galois_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_galois[0] && (32'(req_galois) < (2 << req_log_n)));

  a_index_in_limb :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> 32'(req_index) < (1 << (32'(req_log_n) - LaneW)));

  // Nothing is taken in while in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready);

  // Handshakes and the in-flight bound
  a_spad_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_req_valid && !spad_req_ready |=> spad_req_valid && $stable(
      spad_req_row
  ));

  a_whole_rows :
  assert property (@(posedge clk) disable iff (!rst_n) spad_req_valid |-> !spad_req_pair);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight) <= INFLIGHT);

  a_no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n) spad_rsp_valid |-> inflight != '0);

  // Every value inside belongs to a request taken and not yet answered. The
  // unit has no busy of its own and runs on the lanes' clock, which may stop
  // once the lanes have no read open, so its stages and ring must add up to
  // that count.
  localparam int unsigned PtrW = $clog2(INFLIGHT);

  int unsigned          held;
  logic        [PtrW:0] ring_entries;
  logic        [PtrW:0] ring_unissued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + 32'(req_valid && req_ready) - 32'(rsp_valid);
    end
  end

  assign ring_entries  = write_ptr - read_ptr;
  assign ring_unissued = write_ptr - issue_ptr;

  a_stages_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(inflight) == 32'(s1_valid) + 32'(s2_valid) + 32'(s3_valid) + 32'(s4_valid) +
        32'(ring_entries) && ring_unissued <= ring_entries);

  a_held_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    held == 32'(inflight) + 32'(r1_valid) + 32'(r2_valid) + 32'(r3_valid));

  // Element by element from the definition: destination j takes source j' with
  // 2 brev(j') + 1 = (2 brev(j) + 1) g mod 2N. Every lane of a destination row
  // must name the same source row.
  always @(posedge clk) begin
    if (!rst_n) begin
      issued.delete();
      requested.delete();
      fetched.delete();
    end else begin
      if (req_valid && req_ready) begin
        automatic expect_t     entry;
        automatic int unsigned log_n = 32'(req_log_n);
        automatic int unsigned two_n = 2 << log_n;
        automatic int unsigned source_row = 0;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          automatic int unsigned j = 32'(req_index) * LANES + lane;
          automatic
          longint unsigned
          power = (longint'(2 * reverse(
              j, log_n
          ) + 1) * longint'(req_galois)) % two_n;
          automatic int unsigned source = reverse(32'((power - 1) / 2), log_n);
          if (lane == 0) begin
            source_row = source / LANES;
          end
          a_one_source_row :
          assert (source / LANES == source_row)
          else
            $error(
                "auto: row %0d g %0d draws on rows %0d and %0d",
                req_index,
                req_galois,
                source_row,
                source / LANES
            );
          entry.source_lane[lane] = source % LANES;
        end
        entry.row = req_base + SpadRowW'(source_row);
        issued.push_back(entry);
      end

      if (spad_req_valid && spad_req_ready) begin
        a_request_expected :
        assert (issued.size() != 0)
        else $error("auto: scratchpad read with no request behind it");
        if (issued.size() != 0) begin
          a_source_row :
          assert (spad_req_row == issued[0].row)
          else $error("auto: read row %0d, expected %0d", spad_req_row, issued[0].row);
          requested.push_back(issued.pop_front());
        end
      end

      if (spad_rsp_valid && requested.size() != 0) begin
        automatic fetched_t entry;
        entry.data = spad_rsp_data;
        entry.source_lane = requested[0].source_lane;
        void'(requested.pop_front());
        fetched.push_back(entry);
      end

      if (rsp_valid) begin
        a_response_expected :
        assert (fetched.size() != 0)
        else $error("auto: response with nothing fetched");
        if (fetched.size() != 0) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            a_lane_permutation :
            assert (rsp_data[lane*CoeffW+:CoeffW] ==
                    fetched[0].data[fetched[0].source_lane[lane]*CoeffW+:CoeffW])
            else $error("auto: lane %0d holds the wrong source lane", lane);
          end
          void'(fetched.pop_front());
        end
      end
    end
  end

endmodule

bind snk_auto snk_auto_chk #(
    .LANES    (LANES),
    .MAX_LOG_N(MAX_LOG_N),
    .INFLIGHT (INFLIGHT)
) u_auto_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (lanes_rd.req_valid),
    .req_ready     (lanes_rd.req_ready),
    .req_base      (lanes_rd.req_base),
    .req_index     (lanes_rd.req_index),
    .req_galois    (lanes_rd.req_galois),
    .req_log_n     (lanes_rd.req_log_n),
    .rsp_valid     (lanes_rd.rsp_valid),
    .rsp_data      (lanes_rd.rsp_data),
    .spad_req_valid(spad_rd.req_valid),
    .spad_req_ready(spad_rd.req_ready),
    .spad_req_row  (spad_rd.req_row),
    .spad_req_pair (spad_rd.req_pair),
    .spad_rsp_valid(spad_rd.rsp_valid),
    .spad_rsp_data (spad_rd.rsp_data),
    .inflight      (inflight),
    .s1_valid      (s1_valid),
    .s2_valid      (s2_valid),
    .s3_valid      (s3_valid),
    .s4_valid      (s4_valid),
    .write_ptr     (write_ptr),
    .issue_ptr     (issue_ptr),
    .read_ptr      (read_ptr),
    .r1_valid      (r1_valid),
    .r2_valid      (r2_valid),
    .r3_valid      (r3_valid)
);
