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

  // Regions of the layer's extents and of the spilled and streamed pools
  function automatic logic ws_region(input logic [RegionW-1:0] region);
    return (region >= RegWsKernel && region <= RegWsLayer + 1'b1) || region == RegWsCoef ||
        region == RegWsAccP || region == RegWsOut || region == RegWsDigit ||
        region == RegWsCopy || region == RegWsSumNext || region == RegWsMul;
  endfunction

  logic in_workspace;
  logic ws_region_store;
  logic ws_region_load;

  assign in_workspace = uop.mem_addr >= ws_addr && uop.mem_addr < ws_addr + AxiAddrW'(ws_size);
  assign ws_region_store = uop.dst[0].valid && ws_region(uop.dst[0].region);
  assign ws_region_load = uop.src[0].valid && ws_region(uop.src[0].region);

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

  // The overlap scan comes out of reset idle and reports only on a call it was started for
  logic scan_started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_started <= 1'b0;
    end else if (snk_seq_expand.plan_start) begin
      scan_started <= 1'b1;
    end
  end

  assert property (!scan_started |-> !snk_seq_expand.overlap_done &&
                   !snk_seq_expand.input_meets && !snk_seq_expand.input_meets_elsewhere)
  else $error("overlap scan reports before its first start");

  // Machines of a job: none runs on past the job's done, each starts only from
  // idle, and each done meets the state that waits for it
  logic plan_idle;
  logic scan_idle;
  logic geometry_idle;
  logic power_idle;
  logic setup_idle;
  logic sizes_idle;

  // Idle is the first state of each machine. It is named by first() on the
  // state itself, because Verilator faults on another module's enum constants.
  assign plan_idle = snk_seq_expand.u_plan.state == snk_seq_expand.u_plan.state.first() &&
      !snk_seq_expand.plan_done;
  assign scan_idle = !snk_seq_expand.u_overlap.busy;
  assign geometry_idle =
      snk_seq_expand.u_layer.geo_state == snk_seq_expand.u_layer.geo_state.first() &&
      !snk_seq_expand.walk_ready;
  assign power_idle = snk_seq_expand.u_layer.pow_state == snk_seq_expand.u_layer.pow_state.first();
  assign setup_idle = snk_seq_expand.u_setup.state == SuIdle && !snk_seq_expand.setup_done;
  assign sizes_idle =
      snk_seq_expand.u_setup.u_sizes.state == snk_seq_expand.u_setup.u_sizes.state.first();

  assert property (job_done_valid |-> plan_idle && scan_idle)
  else $error("plan walk or overlap scan running at job done");

  assert property (job_done_valid |-> geometry_idle && power_idle)
  else $error("layer geometry or Galois power running at job done");

  assert property (job_done_valid |-> setup_idle && sizes_idle)
  else $error("setup walk running at job done");

  assert property (snk_seq_expand.plan_start |-> plan_idle && scan_idle)
  else $error("plan started while a walk or scan runs");

  assert property (snk_seq_expand.walk_start |-> geometry_idle)
  else $error("layer geometry started while it runs");

  assert property (snk_seq_expand.setup_start || call_start |-> setup_idle)
  else $error("setup started while it runs");

  assert property (snk_seq_expand.u_setup.sizes_start |-> sizes_idle)
  else $error("job sizes started while they run");

  // The power machine runs only while the setup waits for its answer
  assert property (!expect_request |-> power_idle)
  else $error("Galois power running without a request");

  assert property (snk_seq_expand.plan_done |-> snk_seq_expand.state == ExPlan)
  else $error("plan done outside ExPlan");

  assert property (snk_seq_expand.walk_ready |-> snk_seq_expand.state == ExLayer)
  else $error("layer geometry ready outside ExLayer");

  assert property (snk_seq_expand.setup_done |->
                   snk_seq_expand.state == ExSetup || snk_seq_expand.state == ExCallSetup)
  else $error("setup done outside a setup state");

  // The plan proof's properties and the handshake it assumes
  logic [12:0] plan_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || snk_seq_expand.plan_start) begin
      plan_cycles <= '0;
    end else if (!plan_idle && plan_cycles != '1) begin
      plan_cycles <= plan_cycles + 1'b1;
    end
  end

  assert property (snk_seq_expand.stop_pending |=> plan_idle && scan_idle)
  else $error("plan walk or overlap scan running the cycle after a stop");

  assert property (snk_seq_expand.u_overlap.busy |-> !snk_seq_expand.overlap_done)
  else $error("overlap scan done while it runs");

  assert property (snk_seq_expand.plan_start |-> !snk_seq_expand.stop_pending)
  else $error("plan started with a stop");

  assert property (!plan_idle |-> plan_cycles <= 13'd4809)
  else $error("plan walk longer than 4,809 cycles");

  assert property (snk_seq_expand.state == ExPlan && $past(snk_seq_expand.state) == ExPlan |->
                   $stable(snk_seq_expand.cfg) && $stable(snk_seq_expand.packed_tables))
  else $error("call shape changed during the plan walk");

  // A unit error is cleared only by a flush, so no job may end with it raised
  assert property (job_done_valid |-> !snk_seq_expand.seq.err_valid)
  else $error("job done with a unit error still raised");

  assert property (!(snk_seq_expand.setup_dir_en && snk_seq_expand.ks_dir_read))
  else $error("setup and key switch meet on the key directory");

  // Modes worth seeing
  c_mode_flush :
  cover property (flush);
  c_mode_layer_add :
  cover property (add_start);
  c_mode_reload_placed :
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.src[0].valid &&
                  uop.src[0].region == RegWsPlaced);
  c_mode_bconv_single :
  cover property (uop_valid && uop_ready && uop.unit == UNIT_BCONV && uop.count == 6'd1);
  c_mode_reload_acc_p :
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.src[0].valid &&
                  uop.src[0].region == RegWsAccP);
  c_mode_reload_coef :
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.src[0].valid &&
                  uop.src[0].region == RegWsCoef);
  c_mode_reload_out :
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.src[0].valid &&
                  uop.src[0].region == RegWsOut);
  c_mode_load_offset_rows :
  cover property (uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && uop.first_row != '0);
  c_mode_rotate_offset_rows :
  cover property (uop_valid && uop_ready && uop.unit == UNIT_LANES && uop.galois != GaloisW'(1) &&
                  uop.first_row != '0);
  c_mode_rotate :
  cover property (uop_valid && uop.unit == UNIT_LANES && uop.galois != GaloisW'(1));

  // Cover points of the test plan

  // Shape of each key-switch call as it starts, read from the expander itself
  job_cfg_t ks_cfg;
  logic     ks_start;
  logic     unkeyed_rotation;
  logic     lanes_taken;
  logic     ws_load;
  logic     digits_ahead;
  err_e     done_err;

  assign ks_cfg = snk_seq_expand.run_cfg;
  assign ks_start = snk_seq_expand.u_call.ks_start;
  assign unkeyed_rotation = |(((MaxRotations'(1) << ks_cfg.rotations) - 1'b1) & ~ks_cfg.keyed_mask);
  assign lanes_taken = uop_valid && uop_ready && uop.unit == UNIT_LANES;
  assign ws_load = uop_valid && uop_ready && uop.unit == UNIT_DMA_RD && in_workspace &&
      ws_region_load;
  assign digits_ahead = snk_seq_expand.u_call.u_ks.state == KsRotStart &&
      snk_seq_expand.u_call.u_ks.digit_position == snk_seq_expand.u_call.u_ks.position + 1'b1;
  assign done_err = snk_seq_expand.job.done_err;

  // The one call of a MUL
  assert property (ks_start && ks_cfg.mul |-> ks_cfg.rotations == CountW'(1) &&
                   ks_cfg.outputs == CountW'(1) && ks_cfg.inner_outputs == CountW'(1) &&
                   ks_cfg.unit_weight && !ks_cfg.after && ks_cfg.has_keyed &&
                   ks_cfg.keyed_mask == MaxRotations'(1) && ks_cfg.first_keyed == '0 &&
                   ks_cfg.last_keyed == '0 && ks_cfg.num_q == ks_cfg.level + 1'b1 &&
                   !ks_cfg.copy_input)
  else $error("MUL call with the wrong shape");

  assert property (ks_start && ks_cfg.mul && ks_cfg.square |->
                   ks_cfg.ct_b_addr == ks_cfg.ct_in_addr &&
                   ks_cfg.a_poly_bytes == ks_cfg.b_poly_bytes)
  else $error("square with two inputs");

  assert property (ks_start && ks_cfg.mul |-> ks_cfg.a_poly_bytes >= ks_cfg.out_poly_bytes &&
                   ks_cfg.b_poly_bytes >= ks_cfg.out_poly_bytes)
  else $error("MUL above the level of an input");

  assert property (snk_seq_expand.u_call.mul_start |-> ks_cfg.mul && ks_cfg.stream)
  else $error("tensor pre-pass outside a streamed MUL");

  assert property (ks_start && ks_cfg.mul && ks_cfg.stream |->
                   ks_cfg.ws_mul_addr >= ws_addr && 64'(ks_cfg.ws_mul_addr) +
                   64'(ks_cfg.limb_bytes) * 64'(3 * int'(ks_cfg.num_q)) <=
                   64'(ws_addr) + 64'(ws_size))
  else $error("tensor object outside the workspace");

  c_mul_square :
  cover property (ks_start && ks_cfg.mul && ks_cfg.square);

  c_mul_levels_differ :
  cover property (ks_start && ks_cfg.mul && ks_cfg.a_poly_bytes != ks_cfg.b_poly_bytes);

  c_mul_streamed :
  cover property (ks_start && ks_cfg.mul && ks_cfg.stream);

  // Corner cases of the specification
  c_rot_zero :
  cover property (ks_start && unkeyed_rotation);

  c_rot_slots_minus_one :
  cover property (lanes_taken && ((32'(uop.galois) * 32'd5) & ((32'd2 << uop.log_n) - 1)) == 32'd1);

  c_rot_conjugation :
  cover property (lanes_taken && 32'(uop.galois) == (32'd2 << uop.log_n) - 1);

  c_short_final_digit :
  cover property (ks_start && ks_cfg.has_keyed && ks_cfg.digits > 1 &&
                  ks_cfg.last_digit < ks_cfg.alpha);

  c_limbs32_n4096 :
  cover property (ks_start && ks_cfg.log_n == LogNW'(12) && 32'(ks_cfg.num_q) == 32);

  // Design review cases
  c_dr04_next_digits_ahead :
  cover property (digits_ahead);

  c_dr05_rot_zero_with_keys :
  cover property (ks_start && ks_cfg.has_keyed && unkeyed_rotation);

  c_dr06_weights_before_moddown :
  cover property (ks_start && ks_cfg.has_keyed && !ks_cfg.after && ks_cfg.outputs > 1);

  c_dr06_weights_after_moddown :
  cover property (ks_start && ks_cfg.has_keyed && ks_cfg.after);

  c_dr07_extra_special_prime :
  cover property (ks_start && ks_cfg.has_keyed && ks_cfg.num_special > ks_cfg.alpha);

  c_dr12_workspace_reload :
  cover property (ws_load);

  // Codes raised by the sequencer itself
  c_err_desc_raised :
  cover property (job_done_valid && done_err == ERR_DESC);

  c_err_capacity_raised :
  cover property (job_done_valid && done_err == ERR_CAPACITY);

  c_err_level_raised :
  cover property (job_done_valid && done_err == ERR_LEVEL);

  c_err_keydir_raised :
  cover property (job_done_valid && done_err == ERR_KEYDIR);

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
    .ws_addr       (desc[DescWsAddr+:AxiAddrW]),
    .ws_size       (desc[DescWsSize+:32]),
    .call_start    (call_start),
    .add_start     (u_call.add_start),
    .expect_request(expect_request),
    .expect_valid  (expect_valid)
);
