// Twiddle generator of the NTT unit. On a prime switch it squares the root
// down to the table F[b] = root^(2^(log_n-1-b)) and builds the lane factors
// LF[u], the product of F[b] over the set bits b of u. The bases of a pass
// then form the geometric sequence F[s] * F[s-1]^k, which eight interleaved
// chains through one multiplier produce at one value a cycle, each seeded by
// a short per-pass program.
module snk_ntt_twiddle
  import snk_ntt_pkg::*;
#(
    parameter int unsigned LANES = snk_pkg::DefaultLanes,
    parameter int unsigned MAX_LOG_N = snk_pkg::DefaultMaxLogN,
    parameter int unsigned BASE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Start of a micro-op. Setup rebuilds the tables for a new prime, and
    // stop abandons the rest of the micro-op.
    input logic             start,
    input logic             setup,
    input logic             stop,
    input logic [PassW-1:0] log_n,
    input logic             inverse,
    input logic [     35:0] root,
    input logic [     35:0] n_inv,
    input logic [     35:0] q,
    input logic [     36:0] mu,

    output logic [LANES/2-1:0][35:0] lane_factor,

    // Pass bases in order, one per group
    output logic              base_valid,
    output logic [      35:0] base_data,
    input  logic              base_pop,
    output logic [CountW-1:0] base_count,

    output logic idle
);

  localparam int unsigned CoeffW = 36;
  localparam int unsigned LogLanes = $clog2(LANES);
  localparam int unsigned Factors = LANES / 2;
  // One chain per stage of the chain multiplier
  localparam int unsigned Chains = 8;
  localparam int unsigned LogChains = 3;
  localparam int unsigned SeedBase = MAX_LOG_N + Factors;
  localparam int unsigned Regs = SeedBase + 2 * Chains;
  localparam int unsigned OneId = Regs;
  localparam int unsigned NinvId = Regs + 1;
  localparam int unsigned IdW = $clog2(Regs + 2);
  localparam int unsigned RegIdW = $clog2(Regs);
  localparam int unsigned IndexW = RowIdxW;
  localparam logic [PassW-1:0] LogLanesP = PassW'(LogLanes);

  // Table registers hold F, the lane factors and two banks of chain seeds
  logic [CoeffW-1:0] regs      [Regs];
  logic [  Regs-1:0] reg_ready;

  function automatic logic [RegIdW-1:0] f_id(input logic [PassW-1:0] b);
    return RegIdW'(b);
  endfunction

  function automatic logic [RegIdW-1:0] factor_id(input int unsigned u);
    return RegIdW'(MAX_LOG_N + u);
  endfunction

  function automatic logic [RegIdW-1:0] seed_id(input logic tag, input logic [LogChains-1:0] c);
    return RegIdW'(SeedBase) + RegIdW'({tag, c});
  endfunction

  for (genvar u = 0; u < Factors; u++) begin : g_factor
    assign lane_factor[u] = regs[MAX_LOG_N+u];
  end

  // Table program, squaring the root, then lane factors and seeds pass by pass
  typedef enum logic [1:0] {
    ProgIdle,
    ProgChain,
    ProgFactor,
    ProgSeed
  } prog_e;

  prog_e                 prog_state;
  logic  [    PassW-1:0] chain_index;
  logic  [    PassW-1:0] factor_round;
  logic  [   IndexW-1:0] factor_index;
  logic  [    PassW-1:0] seed_pass;
  logic  [          1:0] seed_round;
  logic  [LogChains-1:0] seed_index;
  logic  [    PassW-1:0] inject_pass;

  // The seed pass is decoded into a register as the pass starts, which keeps
  // the decode out of the multiplier's operand select. Not every field of a
  // decoded pass is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  pass_t                 seed_info;
  pass_t                 inject_info;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                  op_valid;
  logic  [   RegIdW-1:0] op_dst;
  logic  [      IdW-1:0] op_a;
  logic  [      IdW-1:0] op_b;
  logic                  op_fire;
  logic  [   IndexW-1:0] factor_low;
  logic  [   IndexW-1:0] factor_bit;

  always_comb begin
    factor_low = factor_index << (factor_round + 1'b1);
    factor_bit = IndexW'(1'b1) << factor_round;
    op_valid   = 1'b0;
    op_dst     = '0;
    op_a       = '0;
    op_b       = '0;
    case (prog_state)
      ProgChain: begin
        op_valid = 1'b1;
        op_dst   = f_id(chain_index - 1'b1);
        op_a     = IdW'(f_id(chain_index));
        op_b     = IdW'(f_id(chain_index));
      end
      ProgFactor: begin
        op_valid = 1'b1;
        op_dst   = factor_id(32'(factor_low | factor_bit));
        op_a     = IdW'(factor_id(32'(factor_low)));
        op_b     = IdW'(f_id(factor_round));
      end
      ProgSeed: begin
        // Seeds of a pass reuse the bank of the pass two back
        op_valid = seed_pass <= inject_pass + 1'b1;
        if (seed_round == 2'd0) begin
          op_dst = seed_id(seed_pass[0], '0);
          op_a   = IdW'(seed_info.last ? f_id('0) : f_id(seed_info.stage));
          op_b   = seed_info.last ? IdW'(NinvId) : IdW'(OneId);
        end else begin
          op_dst = seed_id(seed_pass[0], seed_index | (LogChains'(1'b1) << (seed_round - 1'b1)));
          op_a   = IdW'(seed_id(seed_pass[0], seed_index));
          op_b   = IdW'(f_id(seed_info.stage - PassW'(seed_round)));
        end
      end
      ProgIdle: ;
      default:  ;
    endcase
  end

  // Operand ids above the registers name the constants one and 1/N
  logic              table_valid;
  logic [CoeffW-1:0] table_result;
  logic [RegIdW-1:0] table_dst;
  logic [CoeffW-1:0] operand_a;
  logic [CoeffW-1:0] operand_b;
  logic              ready_a;
  logic              ready_b;

  always_comb begin
    operand_a = (op_a == IdW'(NinvId)) ? n_inv : CoeffW'(1);
    operand_b = (op_b == IdW'(NinvId)) ? n_inv : CoeffW'(1);
    ready_a   = 1'b1;
    ready_b   = 1'b1;
    for (int unsigned i = 0; i < Regs; i++) begin
      if (op_a == IdW'(i)) begin
        operand_a = regs[i];
        ready_a   = reg_ready[i];
      end
      if (op_b == IdW'(i)) begin
        operand_b = regs[i];
        ready_b   = reg_ready[i];
      end
    end

    // Take a result straight from the multiplier, one cycle ahead of the table
    if (table_valid && op_a == IdW'(table_dst)) begin
      operand_a = table_result;
      ready_a   = 1'b1;
    end
    if (table_valid && op_b == IdW'(table_dst)) begin
      operand_b = table_result;
      ready_b   = 1'b1;
    end
  end

  assign op_fire = op_valid && ready_a && ready_b;

  logic seed_pass_done;
  logic [LogChains-1:0] round_last;

  assign round_last = (LogChains'(1'b1) << (seed_round - 1'b1)) - 1'b1;
  assign seed_pass_done = (seed_round == 2'd0) ? (seed_info.log_bases == '0)
      : (seed_index == round_last)
        && ((seed_round == 2'd3) || (PassW'(seed_round) == seed_info.log_bases));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prog_state   <= ProgIdle;
      chain_index  <= '0;
      factor_round <= '0;
      factor_index <= '0;
      seed_pass    <= '0;
      seed_round   <= '0;
      seed_index   <= '0;
      seed_info    <= '0;
    end else if (start) begin
      seed_info    <= decode_pass('0, log_n, LogLanesP, inverse);
      prog_state   <= setup ? ProgChain : ProgSeed;
      chain_index  <= log_n - 1'b1;
      factor_round <= LogLanesP - 5'd2;
      factor_index <= '0;
      seed_pass    <= '0;
      seed_round   <= '0;
      seed_index   <= '0;
    end else if (stop) begin
      prog_state <= ProgIdle;
    end else if (op_fire) begin
      case (prog_state)
        ProgChain: begin
          // Each lane-factor round runs in the gap after the square that
          // follows the root power it needs
          chain_index <= chain_index - 1'b1;
          if (chain_index <= LogLanesP - 5'd2) begin
            prog_state   <= ProgFactor;
            factor_round <= chain_index;
          end
        end
        ProgFactor: begin
          if (factor_index == (IndexW'(1'b1) << (LogLanesP - 5'd2 - factor_round)) - 1'b1) begin
            factor_index <= '0;
            if (chain_index != '0) begin
              prog_state <= ProgChain;
            end else if (factor_round != '0) begin
              factor_round <= factor_round - 1'b1;
            end else begin
              prog_state <= ProgSeed;
            end
          end else begin
            factor_index <= factor_index + 1'b1;
          end
        end
        ProgSeed: begin
          if (seed_pass_done) begin
            seed_round <= '0;
            seed_index <= '0;
            seed_pass  <= seed_pass + 1'b1;
            seed_info  <= decode_pass(seed_pass + 1'b1, log_n, LogLanesP, inverse);
            if (seed_pass == log_n - 1'b1) begin
              prog_state <= ProgIdle;
            end
          end else if (seed_round == 2'd0 || seed_index == round_last) begin
            seed_round <= seed_round + 1'b1;
            seed_index <= '0;
          end else begin
            seed_index <= seed_index + 1'b1;
          end
        end
        ProgIdle: ;
        default:  ;
      endcase
    end
  end

  // Table multiplier

  snk_modmul #(
      .SIDE_W(RegIdW)
  ) u_table_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (op_fire),
      .in_a      (operand_a),
      .in_b      (operand_b),
      .in_c      ('0),
      .in_q      (q),
      .in_mu     (mu),
      .in_side   (op_dst),
      .out_valid (table_valid),
      .out_result(table_result),
      .out_side  (table_dst)
  );

  // Seed injection into the chains
  logic [LogChains-1:0] inject_index;
  logic [LogChains-1:0] inject_last;
  logic                 inject_fire;
  logic [    PassW-1:0] gen_pass;
  logic                 reinject;

  assign inject_info = decode_pass(inject_pass, log_n, LogLanesP, inverse);
  assign inject_last = (inject_info.log_bases >= PassW'(LogChains)) ? '1
      : (LogChains'(1'b1) << inject_info.log_bases) - 1'b1;
  // Chain c always sits in ring slot c, so bases leave in index order
  logic [LogChains-1:0] ring_slot;

  // The pass counters restart with start, a cycle after log_n takes the new
  // size. A seed that a stopped micro-op left ready must not enter the ring in
  // that cycle, so no seed is injected while start is high.
  assign inject_fire = !start && (inject_pass < log_n) && (inject_pass <= gen_pass + 1'b1)
      && reg_ready[seed_id(
      inject_pass[0], inject_index
  )] && !reinject && (ring_slot == inject_index);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      ring_slot <= '0;
    end else if (gen_pass < log_n) begin
      ring_slot <= ring_slot + 1'b1;
    end
  end

  // Table register writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_ready <= '0;
    end else begin
      if (start) begin
        for (int unsigned i = 0; i < Regs; i++) begin
          if (setup || i >= SeedBase) begin
            reg_ready[i] <= 1'b0;
          end
        end
        if (setup) begin
          reg_ready[f_id(log_n-1'b1)] <= 1'b1;
          reg_ready[factor_id(0)]     <= 1'b1;
        end
      end
      if (table_valid) begin
        reg_ready[table_dst] <= 1'b1;
      end
      if (op_fire) begin
        reg_ready[op_dst] <= 1'b0;
      end
      if (inject_fire && inject_index == inject_last) begin
        for (int unsigned c = 0; c < Chains; c++) begin
          reg_ready[seed_id(inject_pass[0], LogChains'(c))] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start && setup) begin
      regs[f_id(log_n-1'b1)] <= root;
      regs[factor_id(0)]     <= CoeffW'(1);
    end
    if (table_valid) begin
      regs[table_dst] <= table_result;
    end
  end

  // Every chain value re-enters times F[s-4], or times one while it waits
  logic [CoeffW-1:0] chain_step     [2];
  logic [ PassW-1:0] chain_log      [2];
  logic [IndexW-1:0] gen_next;
  logic              loop_in_valid;
  logic [CoeffW-1:0] loop_in_value;
  logic [CoeffW-1:0] loop_in_factor;
  logic [  IndexW:0] loop_in_side;
  logic              loop_valid;
  logic [CoeffW-1:0] loop_value;
  logic [  IndexW:0] loop_side;
  logic              exit_tag;
  logic [IndexW-1:0] exit_index;
  logic [  IndexW:0] exit_after;
  logic              base_full;
  logic              push;
  logic              advance;

  assign exit_tag = loop_side[IndexW];
  assign exit_index = loop_side[IndexW-1:0];
  assign exit_after = {1'b0, exit_index} + (IndexW + 1)'(Chains);
  assign push       = loop_valid && (gen_pass < log_n) && (exit_tag == gen_pass[0])
      && (exit_index == gen_next) && !base_full;
  assign advance = (exit_after >> chain_log[exit_tag]) == '0;
  assign reinject = loop_valid && (gen_pass < log_n) && (!push || advance);

  always_comb begin
    loop_in_valid  = reinject || inject_fire;
    loop_in_value  = loop_value;
    loop_in_factor = CoeffW'(1);
    loop_in_side   = loop_side;
    if (reinject) begin
      if (push) begin
        loop_in_factor = chain_step[exit_tag];
        loop_in_side   = {exit_tag, exit_after[IndexW-1:0]};
      end
    end else begin
      loop_in_value = regs[seed_id(inject_pass[0], inject_index)];
      loop_in_side  = {inject_pass[0], IndexW'(inject_index)};
    end
  end

  snk_modmul #(
      .SIDE_W(IndexW + 1)
  ) u_chain_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (loop_in_valid),
      .in_a      (loop_in_value),
      .in_b      (loop_in_factor),
      .in_c      ('0),
      .in_q      (q),
      .in_mu     (mu),
      .in_side   (loop_in_side),
      .out_valid (loop_valid),
      .out_result(loop_value),
      .out_side  (loop_side)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_pass  <= '1;
      inject_index <= '0;
      gen_pass     <= '1;
      gen_next     <= '0;
      base_count   <= '0;
    end else if (start) begin
      inject_pass  <= '0;
      inject_index <= '0;
      gen_pass     <= '0;
      gen_next     <= '0;
      base_count   <= '0;
    end else if (stop) begin
      inject_pass <= log_n;
      gen_pass    <= log_n;
    end else begin
      if (inject_fire) begin
        if (inject_index == inject_last) begin
          inject_index <= '0;
          inject_pass  <= inject_pass + 1'b1;
        end else begin
          inject_index <= inject_index + 1'b1;
        end
      end
      if (push) begin
        base_count <= base_count + 1'b1;
        if (gen_next == (IndexW'(1'b1) << chain_log[gen_pass[0]]) - 1'b1) begin
          gen_next <= '0;
          gen_pass <= gen_pass + 1'b1;
        end else begin
          gen_next <= gen_next + 1'b1;
        end
      end
    end
  end

  // Chain constants latched with the first seed of each pass
  always_ff @(posedge clk) begin
    if (inject_fire && inject_index == '0) begin
      chain_log[inject_pass[0]]  <= inject_info.log_bases;
      chain_step[inject_pass[0]] <= regs[f_id(inject_info.stage-5'd4)];
    end
  end

  // Operations in flight in both multipliers, so that a stopped micro-op
  // leaves none behind. The chain ring has gaps when fewer than eight chains
  // run, so loop_valid alone can be low while values are still inside.
  logic [3:0] table_busy;
  logic [3:0] chain_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_busy <= '0;
      chain_busy <= '0;
    end else begin
      table_busy <= table_busy + 4'(op_fire) - 4'(table_valid);
      chain_busy <= chain_busy + 4'(loop_in_valid) - 4'(loop_valid);
    end
  end

  // Bases in pass order
  logic [$clog2(BASE_DEPTH+1)-1:0] base_fill;

  snk_ntt_buffer #(
      .WIDTH(CoeffW),
      .DEPTH(BASE_DEPTH)
  ) u_bases (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (stop),
      .push      (push),
      .push_data (loop_value),
      .pop       (base_pop),
      .head_valid(base_valid),
      .head_data (base_data),
      .full      (base_full),
      .count     (base_fill)
  );

  assign idle = (prog_state == ProgIdle) && (inject_pass >= log_n) && (gen_pass >= log_n)
      && (chain_busy == '0) && (base_fill == '0) && (table_busy == '0);

endmodule
