// Job sizes of the setup. Once the walk has read the constants we count the
// digits and the limbs of the short final digit, one digit a cycle, then fill
// the byte sizes and form R times the weight stride by shift and add over the
// bits of R. The sizes replace their fields of the walk's job shape.
module snk_seq_expand_sizes
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  start,
    output logic                  done,
    input  logic     [CountW-1:0] num_primes,
    input  logic     [CountW-1:0] a_limbs,
    input  logic     [CountW-1:0] b_limbs,
    input  job_cfg_t              walk_cfg,
    output job_cfg_t              cfg
);

  typedef enum logic [1:0] {
    SzIdle,
    SzDigits,
    SzBytes
  } sz_state_e;

  sz_state_e                state;
  logic      [  CountW-1:0] count;
  logic      [  CountW-1:0] remaining;
  logic      [  CountW-1:0] digits;
  logic      [  CountW-1:0] last_digit;
  logic      [  CountW-1:0] ring_set_slots;
  logic      [AxiAddrW-1:0] limb_bytes;
  logic      [AxiAddrW-1:0] key_stride;
  logic      [AxiAddrW-1:0] key_special_offset;
  logic      [AxiAddrW-1:0] out_poly_bytes;
  logic      [AxiAddrW-1:0] a_poly_bytes;
  logic      [AxiAddrW-1:0] b_poly_bytes;
  logic      [AxiAddrW-1:0] weight_out_stride;

  // Bytes of whole limbs at N * 4.5 bytes a limb
  function automatic logic [AxiAddrW-1:0] limbs_bytes(input logic [9:0] limbs,
                                                      input logic [LogNW-1:0] log_n);
    return (AxiAddrW'(limbs) * AxiAddrW'(9)) << (log_n - 1'b1);
  endfunction

  // R in a power-of-two vector for the shift and add
  logic [7:0] rotation_bits;

  assign rotation_bits = 8'(walk_cfg.rotations);
  assign done = (state == SzBytes) && count == CountW'(CountW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SzIdle;
      count <= '0;
      remaining <= '0;
      digits <= '0;
      last_digit <= '0;
      ring_set_slots <= '0;
      limb_bytes <= '0;
      key_stride <= '0;
      key_special_offset <= '0;
      out_poly_bytes <= '0;
      a_poly_bytes <= '0;
      b_poly_bytes <= '0;
      weight_out_stride <= '0;
    end else begin
      case (state)
        SzIdle: begin
          if (start) begin
            remaining <= walk_cfg.num_q;
            digits <= '0;
            state <= SzDigits;
          end
        end

        // Digit count and the size of the short final digit
        SzDigits: begin
          digits <= digits + 1'b1;
          if (remaining > walk_cfg.alpha) begin
            remaining <= remaining - walk_cfg.alpha;
          end else begin
            last_digit <= remaining;
            count <= '0;
            state <= SzBytes;
          end
        end

        // Byte sizes, and R times the weight stride by shift and add
        SzBytes: begin
          count <= count + 1'b1;
          if (count == '0) begin
            limb_bytes <= AxiAddrW'(9) << (walk_cfg.log_n - 1'b1);
            ring_set_slots <= (digits << 1) +
                ((walk_cfg.after || walk_cfg.unit_weight) ? '0 : walk_cfg.outputs);
            key_stride <= limbs_bytes(10'(num_primes), walk_cfg.log_n);
            key_special_offset <= limbs_bytes(10'(walk_cfg.num_q_top), walk_cfg.log_n);
            out_poly_bytes <= limbs_bytes(10'(walk_cfg.num_q), walk_cfg.log_n);
            a_poly_bytes <= limbs_bytes(10'(a_limbs), walk_cfg.log_n);
            b_poly_bytes <= limbs_bytes(10'(b_limbs), walk_cfg.log_n);
            weight_out_stride <= '0;
          end else if (rotation_bits[count[2:0]-1'b1]) begin
            weight_out_stride <= weight_out_stride +
                (walk_cfg.weight_rot_stride << (count[2:0] - 1'b1));
          end

          if (done) begin
            state <= SzIdle;
          end
        end

        default: state <= SzIdle;
      endcase
    end
  end

  always_comb begin
    cfg = walk_cfg;
    cfg.digits = digits;
    cfg.last_digit = last_digit;
    cfg.ring_set_slots = ring_set_slots;
    cfg.limb_bytes = limb_bytes;
    cfg.key_stride = key_stride;
    cfg.key_special_offset = key_special_offset;
    cfg.out_poly_bytes = out_poly_bytes;
    cfg.a_poly_bytes = a_poly_bytes;
    cfg.b_poly_bytes = b_poly_bytes;
    cfg.weight_out_stride = weight_out_stride;
  end

endmodule
