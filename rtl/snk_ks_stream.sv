// Streamed key-switch expander. Only the working set of the current limb sits
// in the scratchpad: c1 goes to coefficient form once into the workspace, each
// digit limb is accumulated one source limb at a time through the source ring,
// and the special accumulators go out to the workspace and come back through
// ModDown passes of T_d targets. The accumulators run in groups of J, and keys
// and weights arrive block by block through the block ring.
module snk_ks_stream
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
  import snk_ks_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Each step uses only part of the job shape
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [SpadRowW-1:0] base_row[NumPools],

    input  logic start,
    output logic done,

    output logic                     dir_read,
    output logic       [DirIdxW-1:0] dir_index,
    input  dir_entry_t               dir_entry,

    output logic  emit_valid,
    input  logic  emit_ready,
    output emit_t emit
);

  stream_state_e                state;
  logic          [  CountW-1:0] index;
  logic          [  CountW-1:0] digit;
  logic          [  CountW-1:0] acc;
  logic          [  CountW-1:0] target;
  logic                         poly;
  logic          [         2:0] step;
  logic                         source_select;
  logic                         store_select;
  logic          [AxiAddrW-1:0] load_addr;
  logic          [AxiAddrW-1:0] input_c1_addr;
  logic          [AxiAddrW-1:0] input_d1_addr;
  logic          [AxiAddrW-1:0] out_offset;

  // Group, position and pass
  logic          [  CountW-1:0] group;
  logic          [  CountW-1:0] group_first;
  logic          [  CountW-1:0] first_keyed_group;
  logic          [  CountW-1:0] last_keyed_group;
  logic          [  CountW-1:0] position;
  logic          [  CountW-1:0] run_first;
  logic          [  CountW-1:0] own_digit;
  logic          [  CountW-1:0] digit_position;
  logic          [  CountW-1:0] digit_own;
  logic                         position_count;
  logic                         passes_done;
  logic          [AxiAddrW-1:0] key_limb_offset;
  logic          [AxiAddrW-1:0] weight_limb_offset;
  logic          [AxiAddrW-1:0] input_limb_offset;
  logic          [AxiAddrW-1:0] group_weight_base;
  logic          [AxiAddrW-1:0] group_rot_offset;
  logic                         run_start;
  logic                         digit_advance;

  // Rotation loop
  logic          [  CountW-1:0] rotation;
  logic          [   LogNW+3:0] block;
  logic                         set;
  logic          [ GaloisW-1:0] galois;
  logic          [AxiAddrW-1:0] key_addr;
  logic          [AxiAddrW-1:0] weight_addr;

  // Micro-ops of the loop, and its predicates
  stream_loop_t                 loop;
  stream_flags_t                flags;

  assign loop.state = state;
  assign loop.index = index;
  assign loop.digit = digit;
  assign loop.acc = acc;
  assign loop.target = target;
  assign loop.poly = poly;
  assign loop.step = step;
  assign loop.source_select = source_select;
  assign loop.store_select = store_select;
  assign loop.group = group;
  assign loop.group_first = group_first;
  assign loop.first_keyed_group = first_keyed_group;
  assign loop.last_keyed_group = last_keyed_group;
  assign loop.position = position;
  assign loop.run_first = run_first;
  assign loop.own_digit = own_digit;
  assign loop.digit_position = digit_position;
  assign loop.digit_own = digit_own;
  assign loop.position_count = position_count;
  assign loop.passes_done = passes_done;
  assign loop.rotation = rotation;
  assign loop.block = block;
  assign loop.set = set;
  assign loop.galois = galois;
  assign loop.key_addr = key_addr;
  assign loop.weight_addr = weight_addr;
  assign loop.load_addr = load_addr;
  assign loop.input_limb_offset = input_limb_offset;
  assign loop.input_c1_addr = input_c1_addr;
  assign loop.input_d1_addr = input_d1_addr;
  assign loop.out_offset = out_offset;

  stream_decode_t decode;

  // Bases of c1 and d1 in the input, a cycle behind the call fields. The
  // tensor object of a MUL is placed before the MUL's pre-pass starts, and no
  // input load comes before the third cycle after start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_c1_addr <= '0;
      input_d1_addr <= '0;
    end else begin
      input_c1_addr <= decode.input_base + cfg.out_poly_bytes;
      input_d1_addr <= decode.input_base + (cfg.out_poly_bytes << 1);
    end
  end

  // Offset of the current output, a cycle behind its index. Its store comes
  // at least two cycles after the index moves, in StFinish as in StWeight.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_offset <= '0;
    end else begin
      out_offset <= decode.out_offset;
    end
  end

  snk_ks_stream_decode u_decode (
      .cfg     (cfg),
      .base_row(base_row),
      .loop    (loop),
      .flags   (flags),
      .decode  (decode)
  );

  snk_ks_stream_uop u_uop (
      .cfg       (cfg),
      .loop      (loop),
      .decode    (decode),
      .base_row  (base_row),
      .emit_valid(emit_valid),
      .emit      (emit)
  );

  // Loop control, and the group and position control that it steps

  snk_ks_stream_loop u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .cfg               (cfg),
      .start             (start),
      .done              (done),
      .dir_read          (dir_read),
      .dir_index         (dir_index),
      .dir_entry         (dir_entry),
      .emit_valid        (emit_valid),
      .emit_ready        (emit_ready),
      .flags             (flags),
      .run_start         (run_start),
      .digit_advance     (digit_advance),
      .group             (group),
      .group_first       (group_first),
      .run_first         (run_first),
      .key_limb_offset   (key_limb_offset),
      .weight_limb_offset(weight_limb_offset),
      .input_limb_offset (input_limb_offset),
      .group_weight_base (group_weight_base),
      .group_rot_offset  (group_rot_offset),
      .state             (state),
      .index             (index),
      .digit             (digit),
      .acc               (acc),
      .target            (target),
      .poly              (poly),
      .step              (step),
      .source_select     (source_select),
      .store_select      (store_select),
      .rotation          (rotation),
      .block             (block),
      .set               (set),
      .galois            (galois),
      .key_addr          (key_addr),
      .weight_addr       (weight_addr),
      .load_addr         (load_addr)
  );


  snk_ks_stream_group u_group (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .cfg               (cfg),
      .flags             (flags),
      .state             (state),
      .start             (start),
      .digit_advance     (digit_advance),
      .run_start         (run_start),
      .group             (group),
      .group_first       (group_first),
      .first_keyed_group (first_keyed_group),
      .last_keyed_group  (last_keyed_group),
      .position          (position),
      .run_first         (run_first),
      .own_digit         (own_digit),
      .digit_position    (digit_position),
      .digit_own         (digit_own),
      .position_count    (position_count),
      .passes_done       (passes_done),
      .key_limb_offset   (key_limb_offset),
      .weight_limb_offset(weight_limb_offset),
      .input_limb_offset (input_limb_offset),
      .group_weight_base (group_weight_base),
      .group_rot_offset  (group_rot_offset)
  );

endmodule
