// Assertions on the expander's stream, control reads and job handshake
module snk_expand_chk
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes
) (
    input logic clk,
    input logic rst_n,

    input logic                job_ready,
    input logic                job_done_valid,
    input logic                job_running,
    input logic                rd_req_valid,
    input logic                rd_req_ready,
    input logic [AxiAddrW-1:0] rd_req_addr,
    input logic [        11:0] rd_req_beats,
    input logic                uop_valid,
    input logic                uop_ready,
    input uop_t                uop,
    input logic                flush,
    input logic                idle,

    // Layer calls and the workspace
    input logic [AxiAddrW-1:0] ws_addr,
    input logic [        31:0] ws_size,
    input logic                call_start,
    input logic                add_start,
    input logic                expect_request,
    input logic                expect_valid
);

  logic in_workspace;
  logic ws_region_store;
  logic ws_region_load;

  assign in_workspace = uop.mem_addr >= ws_addr && uop.mem_addr < ws_addr + AxiAddrW'(ws_size);
  assign ws_region_store = uop.dst[0].valid && ((uop.dst[0].region >= RegWsKernel &&
      uop.dst[0].region <= RegWsLayer + 1'b1) || uop.dst[0].region == RegWsCoef ||
      uop.dst[0].region == RegWsAccP || uop.dst[0].region == RegWsOut);
  assign ws_region_load = uop.src[0].valid && ((uop.src[0].region >= RegWsKernel &&
      uop.src[0].region <= RegWsLayer + 1'b1) || uop.src[0].region == RegWsCoef ||
      uop.src[0].region == RegWsAccP || uop.src[0].region == RegWsOut);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Stream handshake; a flush may drop the offered micro-op
  assert property (uop_valid && !uop_ready |=> flush || (uop_valid && $stable(uop)))
  else $error("micro-op changed or dropped before it was taken");

  assert property (flush |-> !uop_valid)
  else $error("micro-op offered during a flush");

  // Control reads
  assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_beats
  ))
  else $error("control read changed before it was taken");

  assert property (rd_req_valid |-> rd_req_addr[5:0] == '0 && rd_req_beats != '0)
  else $error("control read misaligned or empty");

  // Job hand-over and completion
  assert property (job_ready |-> !job_running)
  else $error("job taken while one is running");

  assert property (job_done_valid |=> !job_done_valid)
  else $error("completion longer than one cycle");

  assert property (job_done_valid |-> idle)
  else $error("job completed with micro-ops in flight");

  // Micro-op shape
  assert property (uop_valid |-> uop.num_rows != '0)
  else $error("micro-op without rows");

  // Every micro-op names one of the five units
  assert property (uop_valid |-> uop.unit <= UNIT_BCONV)
  else $error("micro-op names no unit");

  assert property (uop_valid && uop.unit == UNIT_NTT |-> uop.src[0].valid && uop.dst[0].valid &&
                   uop.dst[1].valid && uop.src[0].row != uop.dst[0].row &&
                   uop.dst[0].row != uop.dst[1].row)
  else $error("NTT micro-op not out of place");

  assert property (uop_valid && (uop.unit == UNIT_DMA_RD || uop.unit == UNIT_DMA_WR) |->
                   uop.mem_addr[5:0] == '0)
  else $error("mover micro-op misaligned");

  // Stream only inside a job
  assert property (uop_valid || flush || job_done_valid |-> job_running)
  else $error("micro-op, flush or completion outside a job");

  // Operand shapes the units rely on
  assert property (uop_valid |-> 32'(uop.first_row) + 32'(uop.num_rows) <=
                   ((32'd1 << uop.log_n) / LANES))
  else $error("row range outside the limb");

  assert property (uop_valid && (uop.unit == UNIT_DMA_RD || uop.unit == UNIT_DMA_WR) |->
                   ((32'(uop.num_rows) * LANES) % 128) == 0)
  else $error("mover micro-op not a whole number of 128-coefficient groups");

  assert property (uop_valid && uop.unit == UNIT_LANES |-> uop.src[0].valid && uop.dst[0].valid)
  else $error("lane micro-op without source or destination");

  assert property (uop_valid && uop.unit == UNIT_BCONV |-> uop.count != '0 && uop.src[0].valid &&
                   uop.src[1].valid && uop.dst[0].valid)
  else $error("conversion micro-op without sources, table or destination");

  // A workspace store names its extent as destination and a workspace load as source
  assert property (uop_valid && uop.unit == UNIT_DMA_WR && in_workspace |-> ws_region_store)
  else $error("workspace store without its region");

  assert property (uop_valid && uop.unit == UNIT_DMA_RD && in_workspace |-> ws_region_load)
  else $error("workspace load without its region");

  // Calls of a layer start on an idle core, and each entry gets one answer
  assert property (call_start || add_start |-> idle && !uop_valid)
  else $error("layer call started with micro-ops in flight");

  assert property (expect_valid |-> expect_request)
  else $error("Galois element answered without a request");

  // Modes worth seeing
  cover property (flush);
  cover property (add_start);
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.src[0].valid &&
                  uop.src[0].region == RegWsPlaced);
  cover property (uop_valid && uop_ready && uop.unit == UNIT_BCONV && uop.count == 6'd1);
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.src[0].valid &&
                  uop.src[0].region == RegWsAccP);
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.src[0].valid &&
                  uop.src[0].region == RegWsCoef);
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.src[0].valid &&
                  uop.src[0].region == RegWsOut);
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.first_row != '0);
  cover property (uop_valid && uop_ready && uop.unit == UNIT_LANES && uop.galois != GaloisW'(1) &&
                  uop.first_row != '0);
  cover property (uop_valid && uop.unit == UNIT_LANES && uop.galois != GaloisW'(1));

endmodule

bind snk_seq_expand snk_expand_chk #(
    .LANES(LANES)
) u_expand_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_ready     (job.ready),
    .job_done_valid(job.done_valid),
    .job_running   (job.running),
    .rd_req_valid  (rd.req_valid),
    .rd_req_ready  (rd.req_ready),
    .rd_req_addr   (rd.req_addr),
    .rd_req_beats  (rd.req_beats),
    .uop_valid     (seq.uop_valid),
    .uop_ready     (seq.uop_ready),
    .uop           (seq.uop),
    .flush         (seq.flush),
    .idle          (seq.idle),
    .ws_addr       (desc[463:424]),
    .ws_size       (desc[223:192]),
    .call_start    (call_start),
    .add_start     (add_start),
    .expect_request(expect_request),
    .expect_valid  (expect_valid)
);
