// Centred fast base conversion onto one target prime t. Each micro-op first
// loads its table rows, then reads the S source rows of every output row one
// after another. Every lane forms (v_i * c_i - [v_i centred negative] * M) mod t
// in one multiply-add and sums the S products in a one-cycle modular accumulator.
// An accumulating micro-op reads the partial-sum row and then the row of its one
// source i, and the partial sum passes the multiplier as a term times 1.
module snk_bconv
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned OUT_DEPTH = 32,
    parameter int unsigned READ_DEPTH = 32
) (
    input logic                    clk,
    input logic                    rst_n,
          snk_uop_if.unit          uop,
          snk_spad_rd_if.requester spad_rd,
          snk_spad_wr_if.requester spad_wr
);

  localparam int unsigned LaneW = $clog2(LANES);
  localparam int unsigned SourceW = $clog2(MaxBconvSources);
  localparam int unsigned RowDataW = LANES * CoeffW;
  localparam int unsigned OutCountW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ReadCountW = $clog2(READ_DEPTH + 1);

  typedef logic [CoeffW-1:0] coeff_t;

  typedef enum logic [1:0] {
    STATE_IDLE   = 2'd0,
    STATE_MODULI = 2'd1,
    STATE_GROUP  = 2'd2,
    STATE_SOURCE = 2'd3
  } state_e;

  typedef enum logic [1:0] {
    READ_MODULI = 2'd0,
    READ_GROUP  = 2'd1,
    READ_SOURCE = 2'd2
  } read_kind_e;

  typedef struct packed {
    logic                bank;
    read_kind_e          kind;
    logic [5:0]          chunk;
    logic [SourceW-1:0]  source;
    logic                partial;
    logic                first_source;
    logic                last_source;
    logic                last_row;
    logic [LimbRowW-1:0] index;
  } read_t;

  typedef struct packed {
    coeff_t              inverse_t;
    logic                first;
    logic                last;
    logic [SpadRowW-1:0] row;
    logic                last_row;
    logic [TagW-1:0]     tag;
  } side_t;

  typedef struct packed {
    logic [SpadRowW-1:0] row;
    logic                last_row;
    logic [TagW-1:0]     tag;
  } write_t;

  localparam int unsigned ReadW = $bits(read_t);
  localparam int unsigned SideW = $bits(side_t);
  localparam int unsigned WriteW = $bits(write_t);
  localparam int unsigned OutW = RowDataW + WriteW;

  // Context of the two micro-ops that may hold table banks, for the responses
  logic                    fill_bank;
  logic                    read_bank;
  logic                    bank_busy         [2];
  logic   [      TagW-1:0] bank_tag          [2];
  coeff_t                  bank_modulus      [2];
  logic   [       MuW-1:0] bank_mu           [2];
  logic   [  SpadRowW-1:0] bank_dst          [2];
  logic   [     LaneW-1:0] bank_offset       [2];

  // Reader context. The source step is the distance from one read of an
  // output row to the next: a limb slot, or from the partial sum to the source.
  state_e                  state;
  logic   [  SpadRowW-1:0] table_row;
  logic   [  SpadRowW-1:0] source_step;
  logic                    accumulate;
  logic                    has_partial;
  logic   [   SourceW-1:0] source_index;
  logic   [   SourceW-1:0] last_source;
  logic   [           5:0] moduli_last;
  logic   [  SpadRowW-1:0] group_row;
  logic   [           5:0] group_last;

  // Reader position
  logic   [           5:0] chunk;
  logic   [   SourceW-1:0] source;
  logic   [    LimbRowW:0] rows_left;
  logic   [  LimbRowW-1:0] row_index;
  logic   [  SpadRowW-1:0] row_base;
  logic   [  SpadRowW-1:0] source_addr;

  logic   [ OutCountW-1:0] rows_inflight;
  logic   [ReadCountW-1:0] reads_outstanding;
  logic                    accept;
  logic                    read_fire;
  logic                    row_start;
  logic                    write_fire;

  // Micro-op accept
  logic   [     SourceW:0] source_count;
  logic   [          15:0] group_offset;
  logic                    accept_accumulate;
  logic                    accept_partial;
  logic   [  SpadRowW-1:0] first_base;

  assign uop.ready = rst_n && (state == STATE_IDLE) && !bank_busy[fill_bank];
  assign accept = uop.valid && uop.ready;
  assign source_count = uop.issue.uop.count;
  assign group_offset = uop.issue.uop.imm[15:0];
  assign accept_accumulate = (uop.issue.uop.op == BconvOpAccumulate);
  assign accept_partial = accept_accumulate && uop.issue.uop.src[2].valid;
  assign first_base = (accept_partial ? uop.issue.uop.src[2].row : uop.issue.uop.src[0].row) +
      SpadRowW'(uop.issue.uop.first_row);

  always_ff @(posedge clk) begin
    if (accept) begin
      bank_tag[fill_bank] <= uop.issue.tag;
      bank_modulus[fill_bank] <= uop.issue.prime.q;
      bank_mu[fill_bank] <= uop.issue.prime.mu;
      bank_dst[fill_bank] <= uop.issue.uop.dst[0].row;
      bank_offset[fill_bank] <= group_offset[LaneW-1:0];
      read_bank <= fill_bank;
      table_row <= uop.issue.uop.src[1].row;
      accumulate <= accept_accumulate;
      has_partial <= accept_partial;
      source_index <= uop.issue.uop.imm[16+:SourceW];
      if (accept_partial) begin
        source_step <= uop.issue.uop.src[0].row - uop.issue.uop.src[2].row;
      end else begin
        source_step <= SpadRowW'(1'b1) << (uop.issue.uop.log_n - LogNW'(LaneW));
      end
      if (accept_accumulate) begin
        last_source <= SourceW'(accept_partial);
      end else begin
        last_source <= SourceW'(source_count - 1'b1);
      end
      moduli_last <= 6'((32'(source_count) - 1) >> LaneW);
      group_row   <= uop.issue.uop.src[1].row + SpadRowW'(group_offset >> LaneW);
      group_last  <= 6'((32'(group_offset[LaneW-1:0]) + 32'(source_count)) >> LaneW);
    end
  end

  // Read sequence: moduli rows, group rows, then S source rows per output row
  logic last_chunk_moduli;
  logic last_chunk_group;
  logic source_wrap;
  logic reader_last;

  assign last_chunk_moduli = (chunk == moduli_last);
  assign last_chunk_group = (chunk == group_last);
  assign source_wrap = (source == last_source);
  assign reader_last = source_wrap && (rows_left == (LimbRowW + 1)'(1'b1));
  assign row_start = (state == STATE_SOURCE) && (source == '0);

  assign spad_rd.req_valid = (state != STATE_IDLE) && (32'(reads_outstanding) < READ_DEPTH) &&
      (!row_start || 32'(rows_inflight) < OUT_DEPTH);
  assign spad_rd.req_pair = 1'b0;
  assign spad_rd.req_row_b = '0;
  assign spad_rd.req_half = 1'b0;
  assign read_fire = spad_rd.req_valid && spad_rd.req_ready;

  always_comb begin
    if (state == STATE_MODULI) begin
      spad_rd.req_row = table_row + SpadRowW'(chunk);
    end else if (state == STATE_GROUP) begin
      spad_rd.req_row = group_row + SpadRowW'(chunk);
    end else begin
      spad_rd.req_row = source_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else if (accept) begin
      state <= STATE_MODULI;
    end else if (read_fire) begin
      if (state == STATE_MODULI && last_chunk_moduli) begin
        state <= STATE_GROUP;
      end else if (state == STATE_GROUP && last_chunk_group) begin
        state <= STATE_SOURCE;
      end else if (state == STATE_SOURCE && reader_last) begin
        state <= STATE_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      chunk       <= '0;
      source      <= '0;
      rows_left   <= uop.issue.uop.num_rows;
      row_index   <= uop.issue.uop.first_row;
      row_base    <= first_base;
      source_addr <= first_base;
    end else if (read_fire) begin
      if (state != STATE_SOURCE) begin
        chunk <= ((state == STATE_MODULI) && last_chunk_moduli) ? '0 : chunk + 1'b1;
      end else if (source_wrap) begin
        source      <= '0;
        rows_left   <= rows_left - 1'b1;
        row_index   <= row_index + 1'b1;
        row_base    <= row_base + 1'b1;
        source_addr <= row_base + 1'b1;
      end else begin
        source      <= source + 1'b1;
        source_addr <= source_addr + source_step;
      end
    end
  end

  // Reads in flight, in request order
  read_t read_entry;
  read_t read_head;
  logic  read_empty;
  logic  read_full;

  always_comb begin
    if (state == STATE_MODULI) begin
      read_entry.kind = READ_MODULI;
    end else if (state == STATE_GROUP) begin
      read_entry.kind = READ_GROUP;
    end else begin
      read_entry.kind = READ_SOURCE;
    end
    read_entry.bank         = read_bank;
    read_entry.chunk        = chunk;
    read_entry.source       = accumulate ? source_index : source;
    read_entry.partial      = has_partial && (source == '0);
    read_entry.first_source = (source == '0);
    read_entry.last_source  = source_wrap;
    read_entry.last_row     = reader_last;
    read_entry.index        = row_index;
  end

  snk_lanes_queue #(
      .WIDTH(ReadW),
      .DEPTH(READ_DEPTH)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_fire),
      .push_data(read_entry),
      .pop      (spad_rd.rsp_valid),
      .head     (read_head),
      .empty    (read_empty),
      .full     (read_full),
      .count    (reads_outstanding)
  );

  // A bank is held from its micro-op's accept to the response of its last read
  logic last_response;

  assign last_response = spad_rd.rsp_valid && read_head.kind == READ_SOURCE && read_head.last_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_bank <= 1'b0;
    end else if (accept) begin
      fill_bank <= !fill_bank;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_busy
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_busy[bank] <= 1'b0;
      end else if (accept && fill_bank == bank[0]) begin
        bank_busy[bank] <= 1'b1;
      end else if (last_response && read_head.bank == bank[0]) begin
        bank_busy[bank] <= 1'b0;
      end
    end
  end

  // Table registers
  coeff_t select_half;
  coeff_t select_coeff;
  coeff_t product_mod_t;

  snk_bconv_table #(
      .LANES(LANES)
  ) u_table (
      .clk          (clk),
      .load_valid   (spad_rd.rsp_valid && read_head.kind != READ_SOURCE),
      .load_bank    (read_head.bank),
      .load_group   (read_head.kind == READ_GROUP),
      .load_chunk   (read_head.chunk),
      .load_offset  (bank_offset[read_head.bank]),
      .load_data    (spad_rd.rsp_data),
      .select_bank  (read_head.bank),
      .select_index (read_head.source),
      .select_half  (select_half),
      .select_coeff (select_coeff),
      .product_mod_t(product_mod_t)
  );

  // Stage 1: source row with its constants. A partial sum takes multiplier 1
  // and no centring addend.
  logic                  x1_valid;
  logic   [RowDataW-1:0] x1_data;
  coeff_t                x1_half;
  coeff_t                x1_coeff;
  coeff_t                x1_product_m;
  logic   [     MuW-1:0] x1_mu;
  coeff_t                x1_modulus;
  side_t                 x1_side;
  logic                  source_rsp;
  coeff_t                head_modulus;

  assign source_rsp   = spad_rd.rsp_valid && read_head.kind == READ_SOURCE;
  assign head_modulus = bank_modulus[read_head.bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x1_valid <= 1'b0;
    end else begin
      x1_valid <= source_rsp;
    end
  end

  always_ff @(posedge clk) begin
    if (source_rsp) begin
      x1_data           <= spad_rd.rsp_data;
      x1_half           <= select_half;
      x1_coeff          <= read_head.partial ? coeff_t'(1) : select_coeff;
      x1_product_m      <= read_head.partial ? '0 : product_mod_t;
      x1_mu             <= bank_mu[read_head.bank];
      x1_modulus        <= head_modulus;
      x1_side.inverse_t <= ~head_modulus;
      x1_side.first     <= read_head.first_source;
      x1_side.last      <= read_head.last_source;
      x1_side.row       <= bank_dst[read_head.bank] + SpadRowW'(read_head.index);
      x1_side.last_row  <= read_head.last_row;
      x1_side.tag       <= bank_tag[read_head.bank];
    end
  end

  // Stage 2: centred sign folds -M into the addend
  localparam int unsigned GroupLanes = (LANES < 8) ? LANES : 8;
  localparam int unsigned Groups = LANES / GroupLanes;

  logic             x2_valid;
  coeff_t           x2_coeff  [Groups];
  logic   [MuW-1:0] x2_mu     [Groups];
  coeff_t           x2_modulus[Groups];
  coeff_t           x2_data   [ LANES];
  coeff_t           x2_addend [ LANES];
  side_t            x2_side;
  coeff_t           minus_m;

  assign minus_m = (x1_product_m == '0) ? '0 : x1_modulus - x1_product_m;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x2_valid <= 1'b0;
    end else begin
      x2_valid <= x1_valid;
    end
  end

  // The operands that every multiplier shares are registered once per group of
  // eight lanes, so that their fan-out is split ahead of the clock edge.
  // Synthesis joins registers that always hold equal values, so while the stage
  // is idle each copy loads bits of its own lanes instead, and no two copies
  // are equal.
  for (genvar group = 0; group < Groups; group++) begin : g_group
    logic [MuW-1:0] idle_bits;

    assign idle_bits = x1_data[group*GroupLanes*CoeffW+:MuW];

    always_ff @(posedge clk) begin
      if (x1_valid) begin
        x2_coeff[group]   <= x1_coeff;
        x2_mu[group]      <= x1_mu;
        x2_modulus[group] <= x1_modulus;
      end else begin
        x2_coeff[group]   <= idle_bits[CoeffW-1:0];
        x2_mu[group]      <= idle_bits;
        x2_modulus[group] <= idle_bits[CoeffW-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    x2_side <= x1_side;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      x2_data[lane]   <= x1_data[lane*CoeffW+:CoeffW];
      x2_addend[lane] <= (x1_data[lane*CoeffW+:CoeffW] > x1_half) ? minus_m : '0;
    end
  end

  // Multipliers; lane 0 carries the side band
  logic               product_valid;
  coeff_t             product           [LANES];
  logic   [SideW-1:0] product_side_bits;
  side_t              product_side;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    if (lane == 0) begin : g_lead
      snk_modmul #(
          .SIDE_W(SideW)
      ) u_modmul (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (x2_valid),
          .in_a      (x2_data[lane]),
          .in_b      (x2_coeff[lane/GroupLanes]),
          .in_c      (x2_addend[lane]),
          .in_q      (x2_modulus[lane/GroupLanes]),
          .in_mu     (x2_mu[lane/GroupLanes]),
          .in_side   (x2_side),
          .out_valid (product_valid),
          .out_result(product[lane]),
          .out_side  (product_side_bits)
      );
    end else begin : g_follow
      logic unused_valid;
      logic unused_side;

      snk_modmul #(
          .SIDE_W(1)
      ) u_modmul (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (x2_valid),
          .in_a      (x2_data[lane]),
          .in_b      (x2_coeff[lane/GroupLanes]),
          .in_c      (x2_addend[lane]),
          .in_q      (x2_modulus[lane/GroupLanes]),
          .in_mu     (x2_mu[lane/GroupLanes]),
          .in_side   (1'b0),
          .out_valid (unused_valid),
          .out_result(product[lane]),
          .out_side  (unused_side)
      );
    end
  end

  assign product_side = product_side_bits;

  // Two stages after the multipliers form p and p - t, the latter from ~t and
  // a carry in. The sum is split at bit 18 so that neither stage carries a
  // constant fanned out to every lane through a 38-bit adder.
  localparam int unsigned SplitW = CoeffW / 2;
  localparam int unsigned ShortW = CoeffW + 2;

  logic                     y0_valid;
  logic                     y0_first;
  logic                     y0_last;
  write_t                   y0_fields;
  logic   [CoeffW-1:SplitW] y0_inverse_t;
  coeff_t                   y0_product   [LANES];
  logic   [       SplitW:0] y0_short_low [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      y0_valid <= 1'b0;
    end else begin
      y0_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    y0_first           <= product_side.first;
    y0_last            <= product_side.last;
    y0_fields.row      <= product_side.row;
    y0_fields.last_row <= product_side.last_row;
    y0_fields.tag      <= product_side.tag;
    y0_inverse_t       <= product_side.inverse_t[CoeffW-1:SplitW];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      y0_product[lane] <= product[lane];
      y0_short_low[lane] <= {1'b0, product[lane][SplitW-1:0]} +
          {1'b0, product_side.inverse_t[SplitW-1:0]} + (SplitW + 1)'(1'b1);
    end
  end

  logic                y1_valid;
  logic                y1_first;
  logic                y1_last;
  write_t              y1_fields;
  coeff_t              y1_product[LANES];
  logic   [ShortW-1:0] y1_short  [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      y1_valid <= 1'b0;
    end else begin
      y1_valid <= y0_valid;
    end
  end

  always_ff @(posedge clk) begin
    y1_first  <= y0_first;
    y1_last   <= y0_last;
    y1_fields <= y0_fields;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      y1_product[lane] <= y0_product[lane];
      y1_short[lane] <= {
        {2'b0, y0_product[lane][CoeffW-1:SplitW]} + {2'b11, y0_inverse_t[CoeffW-1:SplitW]} +
            (ShortW - SplitW)'(y0_short_low[lane][SplitW]),
        y0_short_low[lane][SplitW-1:0]
      };
    end
  end

  // Modular accumulation over the sources of one output row: a + p or a + p - t,
  // both two-input sums formed side by side. We register both sums and choose
  // between them as the next cycle reads a, because a choice that waits for
  // the sign of a + p - t would follow its carry chain with a second one.
  coeff_t              accum_sum    [LANES];
  logic   [ShortW-1:0] accum_reduced[LANES];
  coeff_t              accum        [LANES];

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      accum[lane] = accum_reduced[lane][CoeffW+1] ? accum_sum[lane]
          : accum_reduced[lane][CoeffW-1:0];
    end
  end

  // A first source enters as a sum with a negative reduced candidate
  always_ff @(posedge clk) begin
    if (y1_valid) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (y1_first) begin
          accum_sum[lane]     <= y1_product[lane];
          accum_reduced[lane] <= '1;
        end else begin
          accum_sum[lane]     <= accum[lane] + y1_product[lane];
          accum_reduced[lane] <= {2'b0, accum[lane]} + y1_short[lane];
        end
      end
    end
  end

  // Output queue and writes. A finished row is pushed a cycle later from the
  // accumulator register, to keep the accumulate loop off the RAM inputs.
  write_t                             out_entry;
  logic                               out_push;
  logic   [                 OutW-1:0] out_head;
  write_t                             out_fields;
  logic                               out_empty;
  logic                               out_full;
  logic   [$clog2(OUT_DEPTH + 6)-1:0] out_count;
  logic   [             RowDataW-1:0] accum_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_push <= 1'b0;
    end else begin
      out_push <= y1_valid && y1_last;
    end
  end

  always_ff @(posedge clk) begin
    if (y1_valid && y1_last) begin
      out_entry <= y1_fields;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      accum_row[lane*CoeffW+:CoeffW] = accum[lane];
    end
  end

  snk_lanes_row_queue #(
      .WIDTH(OutW),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data({out_entry, accum_row}),
      .pop      (write_fire),
      .head     (out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign out_fields = out_head[OutW-1-:WriteW];
  assign spad_wr.req_valid = !out_empty;
  assign spad_wr.req_row = out_fields.row;
  assign spad_wr.req_pair = 1'b0;
  assign spad_wr.req_row_b = '0;
  assign spad_wr.req_half = 1'b0;
  assign spad_wr.req_data = out_head[RowDataW-1:0];
  assign write_fire = spad_wr.req_valid && spad_wr.req_ready;

  // Rows from their first source read to their write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_inflight <= '0;
    end else begin
      rows_inflight <= rows_inflight + OutCountW'(read_fire && row_start) - OutCountW'(write_fire);
    end
  end

  // Retire after the last write of a micro-op
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uop.retire_valid <= 1'b0;
      uop.retire_tag   <= '0;
    end else begin
      uop.retire_valid <= write_fire && out_fields.last_row;
      if (write_fire && out_fields.last_row) begin
        uop.retire_tag <= out_fields.tag;
      end
    end
  end

  assign uop.retire_err = ERR_NONE;
  assign uop.busy = (state != STATE_IDLE) || (reads_outstanding != '0) ||
      (rows_inflight != '0) || uop.retire_valid;

  // The job flush needs nothing here: a micro-op always runs to its end
  logic unused_ok;
  assign unused_ok = ^{uop.flush, read_empty, read_full, out_full, out_count};

endmodule
