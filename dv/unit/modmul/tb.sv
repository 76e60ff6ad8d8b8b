// Unit test of the modular multiplier against 128-bit arithmetic
module tb;

  localparam int unsigned SideW = 16;
  localparam int unsigned NumOps = 200000;
  localparam int unsigned NumPrimes = 14;
  localparam logic [127:0] Two72 = 128'd1 << 72;
  localparam logic [35:0] AllOnes = '1;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic [     35:0] in_a;
  logic [     35:0] in_b;
  logic [     35:0] in_c;
  logic [     35:0] in_q;
  logic [     36:0] in_mu;
  logic [SideW-1:0] in_side;
  logic             out_valid;
  logic [     35:0] out_result;
  logic [SideW-1:0] out_side;

  snk_modmul #(
      .SIDE_W(SideW)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_a),
      .in_b      (in_b),
      .in_c      (in_c),
      .in_q      (in_q),
      .in_mu     (in_mu),
      .in_side   (in_side),
      .out_valid (out_valid),
      .out_result(out_result),
      .out_side  (out_side)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference arithmetic
  function automatic logic [127:0] mulmod(input logic [127:0] x, input logic [127:0] y,
                                          input logic [127:0] m);
    return (x * y) % m;
  endfunction

  function automatic logic [127:0] powmod(input logic [127:0] base, input logic [127:0] exponent,
                                          input logic [127:0] m);
    logic [127:0] result;
    logic [127:0] square;
    logic [ 39:0] bits;
    result = 1;
    square = base % m;
    bits   = exponent[39:0];
    // A loop of unknown length, so Verilator does not unroll 40 wide products
    while (bits != 0) begin
      if (bits[0]) result = mulmod(result, square, m);
      square = mulmod(square, square, m);
      bits   = bits >> 1;
    end
    return result;
  endfunction

  // Miller-Rabin with bases that are exact below 3.4e14
  function automatic bit is_prime(input logic [127:0] n);
    int unsigned bases[7] = '{2, 3, 5, 7, 11, 13, 17};
    logic [127:0] d;
    logic [127:0] x;
    int s;
    bit witness;
    if (n < 2 || n[0] == 1'b0) return n == 2;
    d = n - 1;
    s = 0;
    while (d[0] == 1'b0) begin
      d = d >> 1;
      s++;
    end
    foreach (bases[k]) begin
      x = powmod(128'(bases[k]), d, n);
      if (x == 1 || x == n - 1) continue;
      witness = 1'b1;
      for (int r = 1; r < s; r++) begin
        x = mulmod(x, x, n);
        if (x == n - 1) begin
          witness = 1'b0;
          break;
        end
      end
      if (witness) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [35:0] next_prime(input logic [127:0] start, input logic [127:0] step,
                                             input bit down);
    logic [127:0] n;
    n = start;
    while (!is_prime(n)) n = down ? n - step : n + step;
    return n[35:0];
  endfunction

  // Moduli: both ends of the range, NTT-friendly ones and random ones
  logic [35:0] primes[NumPrimes];

  initial begin
    logic [127:0] start;
    primes[0] = next_prime((128'd1 << 35) + 1, 2, 1'b0);
    primes[1] = next_prime(128'(primes[0]) + 2, 2, 1'b0);
    primes[2] = next_prime(128'(primes[1]) + 2, 2, 1'b0);
    primes[3] = next_prime((128'd1 << 36) - 1, 2, 1'b1);
    primes[4] = next_prime(128'(primes[3]) - 2, 2, 1'b1);
    primes[5] = next_prime(128'(primes[4]) - 2, 2, 1'b1);
    primes[6] = next_prime((128'd1 << 35) + (128'd1 << 17) + 1, 128'd1 << 17, 1'b0);
    primes[7] = next_prime((128'd1 << 36) - (128'd1 << 17) + 1, 128'd1 << 17, 1'b1);
    for (int i = 8; i < NumPrimes; i++) begin
      start = (128'd1 << 35) + 128'({$urandom(), $urandom()} & 64'h7_FFFF_FFFF);
      start[0] = 1'b1;
      primes[i] = next_prime(start, 2, 1'b0);
    end
  end

  function automatic logic [35:0] pick_operand(input logic [35:0] q);
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return 36'd1;
      2: return q - 1;
      3: return q;
      4: return AllOnes;
      5: return AllOnes - 36'($urandom_range(3));
      default: return 36'({$urandom(), $urandom()});
    endcase
  endfunction

  function automatic logic [35:0] pick_addend(input logic [35:0] q);
    logic [63:0] wide;
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return q - 1;
      default: begin
        wide = {$urandom(), $urandom()};
        return 36'(wide % 64'(q));
      end
    endcase
  endfunction

  // Expected results in issue order
  typedef struct {
    logic [35:0]      result;
    logic [SideW-1:0] side;
  } expect_t;

  expect_t     expected[$];
  int unsigned checked;
  int unsigned errors;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("modmul: result with nothing outstanding");
        errors++;
      end else begin
        expect_t head;
        head = expected.pop_front();
        if (out_result !== head.result || out_side !== head.side) begin
          if (errors < 10) begin
            $error("modmul: got %h side %h, expected %h side %h", out_result, out_side,
                   head.result, head.side);
          end
          errors++;
        end
        checked++;
      end
    end
  end

  task automatic drive_one(input bit valid);
    logic    [ 35:0] q;
    logic    [127:0] wide;
    expect_t         item;
    q = primes[$urandom_range(NumPrimes-1)];
    in_valid <= valid;
    in_q     <= q;
    in_mu    <= 37'(Two72 / 128'(q));
    in_a     <= pick_operand(q);
    in_b     <= pick_operand(q);
    in_c     <= pick_addend(q);
    in_side  <= SideW'($urandom());
    @(posedge clk);
    if (valid && rst_n) begin
      wide        = 128'(in_a) * 128'(in_b) + 128'(in_c);
      item.result = 36'(wide % 128'(in_q));
      item.side   = in_side;
      expected.push_back(item);
    end
  endtask

  initial begin
    int unsigned issued;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_a     = '0;
    in_b     = '0;
    in_c     = '0;
    in_q     = 36'h8_0000_0001;
    in_mu    = '0;
    in_side  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Back-to-back and gapped traffic
    issued = 0;
    while (issued < NumOps) begin
      drive_one(issued < NumOps / 2 || $urandom_range(3) != 0);
      issued++;

      // Reset in mid-traffic, then an operation in the first cycle after it
      if (issued == NumOps / 3) begin
        rst_n <= 1'b0;
        drive_one(1'b1);
        expected.delete();
        drive_one(1'b1);
        repeat (3) drive_one(1'b1);
        rst_n <= 1'b1;
        drive_one(1'b1);
      end
    end

    in_valid <= 1'b0;
    repeat (12) @(posedge clk);

    if (expected.size() != 0) begin
      $error("modmul: %0d results missing", expected.size());
      errors++;
    end
    if (checked < NumOps * 3 / 4) begin
      $error("modmul: only %0d results checked", checked);
      errors++;
    end
    $display("modmul: %0d results checked, %0d errors", checked, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
