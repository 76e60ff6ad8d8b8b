// Multiply-add lanes. Every lane operation is mapped onto (x * y + z) mod q.
// SUBMULC needs (a - b) mod q first, which three stages form in 18-bit halves so
// that no stage holds a full carry chain. The other operations pass through the
// same stages to keep one latency.
module snk_lanes_datapath
  import snk_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned RowDataW = LANES * CoeffW
) (
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input lane_op_e                in_op,
    input logic     [  CoeffW-1:0] in_q,
    input logic     [     MuW-1:0] in_mu,
    input logic     [  CoeffW-1:0] in_k,
    input logic     [RowDataW-1:0] in_a,
    input logic     [RowDataW-1:0] in_b,
    input logic     [RowDataW-1:0] in_c,
    input logic     [  SIDE_W-1:0] in_side,

    output logic                out_valid,
    output logic [RowDataW-1:0] out_data,
    output logic [  SIDE_W-1:0] out_side
);

  typedef logic [CoeffW-1:0] coeff_t;

  localparam int unsigned HalfW = CoeffW / 2;

  typedef logic [HalfW-1:0] half_t;

  // Stage 1: operand selection and the low half of a - b
  logic                s1_valid;
  logic                s1_difference;
  coeff_t              s1_q;
  logic   [   MuW-1:0] s1_mu;
  logic   [SIDE_W-1:0] s1_side;
  coeff_t              s1_x          [LANES];
  coeff_t              s1_y          [LANES];
  coeff_t              s1_z          [LANES];
  logic   [   HalfW:0] s1_low        [LANES];
  half_t               s1_a_high     [LANES];
  half_t               s1_b_high     [LANES];
  coeff_t              q_minus_one;

  // q is odd, so q - 1 needs no carry
  assign q_minus_one = {in_q[CoeffW-1:1], 1'b0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_difference <= (in_op == LOP_SUBMULC);
    s1_q          <= in_q;
    s1_mu         <= in_mu;
    s1_side       <= in_side;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      s1_low[lane] <= {1'b0, in_a[lane*CoeffW+:HalfW]} - {1'b0, in_b[lane*CoeffW+:HalfW]};
      s1_a_high[lane] <= in_a[lane*CoeffW+HalfW+:HalfW];
      s1_b_high[lane] <= in_b[lane*CoeffW+HalfW+:HalfW];
      s1_x[lane] <= (in_op == LOP_SUB) ? in_b[lane*CoeffW+:CoeffW] : in_a[lane*CoeffW+:CoeffW];
      if (in_op inside {LOP_MUL, LOP_MAC}) begin
        s1_y[lane] <= in_b[lane*CoeffW+:CoeffW];
      end else if (in_op inside {LOP_SUB, LOP_NEG}) begin
        s1_y[lane] <= q_minus_one;
      end else if (in_op inside {LOP_MULC, LOP_MACC, LOP_SUBMULC}) begin
        s1_y[lane] <= in_k;
      end else begin
        s1_y[lane] <= coeff_t'(1'b1);
      end
      if (in_op == LOP_ADD) begin
        s1_z[lane] <= in_b[lane*CoeffW+:CoeffW];
      end else if (in_op == LOP_SUB) begin
        s1_z[lane] <= in_a[lane*CoeffW+:CoeffW];
      end else if (in_op inside {LOP_MAC, LOP_MACC}) begin
        s1_z[lane] <= in_c[lane*CoeffW+:CoeffW];
      end else if (in_op == LOP_ADDC) begin
        s1_z[lane] <= in_k;
      end else begin
        s1_z[lane] <= '0;
      end
    end
  end

  // Stage 2: high half of a - b, low half of a - b + q
  logic                s2_valid;
  logic                s2_difference;
  coeff_t              s2_q;
  logic   [   MuW-1:0] s2_mu;
  logic   [SIDE_W-1:0] s2_side;
  coeff_t              s2_x          [LANES];
  coeff_t              s2_y          [LANES];
  coeff_t              s2_z          [LANES];
  logic   [   HalfW:0] s2_high       [LANES];
  half_t               s2_low        [LANES];
  logic   [   HalfW:0] s2_low_wrap   [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_difference <= s1_difference;
    s2_q          <= s1_q;
    s2_mu         <= s1_mu;
    s2_side       <= s1_side;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      s2_high[lane] <= {1'b0, s1_a_high[lane]} - {1'b0, s1_b_high[lane]} -
          (HalfW + 1)'(s1_low[lane][HalfW]);
      s2_low[lane] <= s1_low[lane][HalfW-1:0];
      s2_low_wrap[lane] <= {1'b0, s1_low[lane][HalfW-1:0]} + {1'b0, s1_q[HalfW-1:0]};
      s2_x[lane] <= s1_x[lane];
      s2_y[lane] <= s1_y[lane];
      s2_z[lane] <= s1_z[lane];
    end
  end

  // Stage 3: a - b brought back into [0, q) when it borrowed
  localparam int unsigned GroupLanes = (LANES < 8) ? LANES : 8;
  localparam int unsigned Groups = LANES / GroupLanes;

  logic                s3_valid;
  coeff_t              s3_q     [Groups];
  logic   [   MuW-1:0] s3_mu    [Groups];
  logic   [SIDE_W-1:0] s3_side;
  coeff_t              s3_x     [ LANES];
  coeff_t              s3_y     [ LANES];
  coeff_t              s3_z     [ LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  // q and mu go to the multipliers from one copy per group of eight lanes, so
  // that no register drives all of them. Synthesis joins registers that always
  // hold equal values, so while the stage is idle each copy loads the operand
  // of its group's first lane instead.
  for (genvar group = 0; group < Groups; group++) begin : g_group
    coeff_t idle_bits;

    assign idle_bits = s2_x[group*GroupLanes];

    always_ff @(posedge clk) begin
      if (s2_valid) begin
        s3_q[group]  <= s2_q;
        s3_mu[group] <= s2_mu;
      end else begin
        s3_q[group]  <= idle_bits;
        s3_mu[group] <= {idle_bits[0], idle_bits};
      end
    end
  end

  always_ff @(posedge clk) begin
    s3_side <= s2_side;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!s2_difference) begin
        s3_x[lane] <= s2_x[lane];
      end else if (s2_high[lane][HalfW]) begin
        s3_x[lane] <= {
          s2_high[lane][HalfW-1:0] + s2_q[CoeffW-1:HalfW] + half_t'(s2_low_wrap[lane][HalfW]),
          s2_low_wrap[lane][HalfW-1:0]
        };
      end else begin
        s3_x[lane] <= {s2_high[lane][HalfW-1:0], s2_low[lane]};
      end
      s3_y[lane] <= s2_y[lane];
      s3_z[lane] <= s2_z[lane];
    end
  end

  // Multipliers; lane 0 carries the row's side band
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    if (lane == 0) begin : g_lead
      snk_modmul #(
          .SIDE_W(SIDE_W)
      ) u_modmul (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (s3_valid),
          .in_a      (s3_x[lane]),
          .in_b      (s3_y[lane]),
          .in_c      (s3_z[lane]),
          .in_q      (s3_q[lane/GroupLanes]),
          .in_mu     (s3_mu[lane/GroupLanes]),
          .in_side   (s3_side),
          .out_valid (out_valid),
          .out_result(out_data[lane*CoeffW+:CoeffW]),
          .out_side  (out_side)
      );
    end else begin : g_follow
      logic unused_valid;
      logic unused_side;

      snk_modmul #(
          .SIDE_W(1)
      ) u_modmul (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (s3_valid),
          .in_a      (s3_x[lane]),
          .in_b      (s3_y[lane]),
          .in_c      (s3_z[lane]),
          .in_q      (s3_q[lane/GroupLanes]),
          .in_mu     (s3_mu[lane/GroupLanes]),
          .in_side   (1'b0),
          .out_valid (unused_valid),
          .out_result(out_data[lane*CoeffW+:CoeffW]),
          .out_side  (unused_side)
      );
    end
  end

endmodule
