// Scratchpad plan of one call. We walk a fixed list of pools, one a cycle, and
// give each pool a run of whole limb slots in three bank groups (transform
// sources, destinations, scratch). The resident walk comes first, then for a
// keyed call the spilled ones, and last the streamed walk, which searches the
// group size J and then spends the slots left on the extras in a fixed order.
module snk_seq_plan
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned BANKS = DefaultBanks,
    parameter int unsigned BANK_ROWS = DefaultBankRows
) (
    input logic clk,
    input logic rst_n,

    // Call shape, stable from start to done
    input logic              start,
    input logic              stop,
    input logic [ LogNW-1:0] log_n,
    input logic [CountW-1:0] num_q,
    input logic [CountW-1:0] num_special,
    input logic [CountW-1:0] alpha,
    input logic [CountW-1:0] digits,
    input logic [CountW-1:0] outputs,
    input logic [CountW-1:0] inner_outputs,
    input logic              after,
    input logic              unit_weight,
    input logic [CountW-1:0] ring_set_slots,
    input logic              rescale,
    input logic              packed_tables,
    input logic              keyed,
    input logic              allow_spill,
    input logic              overlap_done,
    input logic              input_meets,
    input logic              input_meets_elsewhere,
    input logic              mul,

    output logic                done,
    output logic                fits,
    output logic                spill,
    output logic                spill_out,
    output logic                stream,
    output logic [  CountW-1:0] group_size,
    output logic [  CountW-1:0] groups,
    output logic [  CountW-1:0] down_targets,
    output logic                second_buffer,
    output logic                copy_input,
    output logic [ WsLimbW-1:0] stream_limbs,
    output logic [ WsLimbW-1:0] acc_offset,
    output logic [ WsLimbW-1:0] out_offset,
    output logic [ WsLimbW-1:0] digit_offset,
    // The input copy, or the tensor product of a MUL, which never copies its input
    output logic [ WsLimbW-1:0] copy_offset,
    output logic [SpadRowW-1:0] base_row     [NumPools]
);

  localparam int unsigned LogLanes = $clog2(LANES);
  localparam int unsigned LogBankRows = $clog2(BANK_ROWS);
  localparam int unsigned TotalRows = BANKS * BANK_ROWS;

  // Every scratchpad row must be reachable through an operand row
  if (TotalRows > (1 << SpadRowW)) begin : g_rows_check
    $error("snk_seq_plan: %0d scratchpad rows exceed the operand row field", TotalRows);
  end
  localparam int unsigned PoolW = PoolIdxW;
  localparam int unsigned WalkSteps = NumResidentPools;

  // Slot counts are kept wide enough that no walk wraps. The largest pools
  // (2·O·n outputs, 2·I·k special accumulators) reach 4,096 slots each.
  localparam int unsigned PlanW = SlotW + 3;

  typedef enum logic [3:0] {
    PlanIdle,
    PlanWalk,
    PlanCheck,
    PlanGroups,
    PlanSize,
    PlanExtra,
    PlanProducts,
    PlanLimbs,
    PlanDone
  } plan_state_e;

  // Walk in progress: resident, spilled, spilled with the outputs, or streamed
  typedef enum logic [2:0] {
    TryResident,
    TrySpill,
    TrySpillOut,
    TrySearch,
    TryExtra,
    TryFinal
  } plan_try_e;

  plan_state_e               state;
  plan_try_e                 try_kind;
  logic        [  PoolW-1:0] walk;
  logic        [  PoolW-1:0] pool;
  logic        [  PlanW-1:0] cursor;
  logic        [  PlanW-1:0] pool_size;
  logic                      align_before;
  logic        [  LogNW-1:0] log_slot_rows;
  logic        [  LogNW-1:0] log_slots_per_bank;
  logic        [  LogNW-1:0] log_blocks;
  logic        [  PlanW-1:0] bank_mask;
  logic        [  PlanW-1:0] start_slot;
  logic        [  PlanW-1:0] end_slot;
  logic        [    SlotW:0] total_slots;
  logic        [  PlanW-1:0] source_end;
  logic        [  PlanW-1:0] pool_slots;
  logic        [  PlanW-1:0] spill_acc_slots;
  logic                      shares_source_bank;
  logic                      ring_fits;
  logic        [  PlanW-1:0] d1_size;
  logic        [  PlanW-1:0] d1_slot;

  // Streamed trial and the best configuration that fits
  logic        [ CountW-1:0] trial_size;
  logic        [ CountW-1:0] trial_targets;
  logic                      trial_buffer;
  logic        [ CountW-1:0] size_max;
  logic        [ CountW-1:0] best_targets;
  logic                      best_buffer;
  logic        [ CountW-1:0] extra;
  logic        [ CountW-1:0] count;
  logic        [  PlanW-1:0] covered;
  logic        [ CountW-1:0] block_set;
  logic        [  PlanW-1:0] ring_slots;
  logic        [  PlanW-1:0] down_slots;
  logic                      walk_fits;
  logic                      extra_valid;
  logic        [ CountW-1:0] extra_targets;
  logic                      extra_buffer;

  // Workspace products of the streamed call
  logic        [WsLimbW-1:0] acc_limbs;
  logic        [WsLimbW-1:0] out_limbs;
  logic        [WsLimbW-1:0] digit_limbs;
  logic        [WsLimbW-1:0] own_limbs;

  // Slot geometry
  assign log_slot_rows = log_n - LogNW'(LogLanes);
  assign log_slots_per_bank = (log_slot_rows >= LogNW'(LogBankRows)) ? '0 :
      LogNW'(LogBankRows) - log_slot_rows;
  assign log_blocks = log_n - LogNW'(LogBlockCoeffs);
  assign bank_mask = (PlanW'(1) << log_slots_per_bank) - PlanW'(1);
  assign total_slots = (SlotW + 1)'(TotalRows >> log_slot_rows);
  assign ring_fits = ring_set_slots <= CountW'(RingSetMax);

  // One set of the block ring holds the keys and the weights of a group
  assign block_set = (keyed ? digits << 1 : '0) +
      (after ? CountW'(1) : unit_weight ? '0 : trial_size);
  assign ring_slots = ((PlanW'(block_set) << 1) + (PlanW'(1) << log_blocks) - PlanW'(1)) >>
      log_blocks;
  assign down_slots = (PlanW'(trial_size) * PlanW'(trial_targets)) << 1;

  // The NTT sources share their bank group only with pools that no transform
  // touches. The NTT destinations follow in groups of their own, and the NTT
  // scratch comes last in a group of its own.
  always_comb begin
    align_before = 1'b0;
    case (walk)
      5'd0:  pool = PoolTmp;
      5'd1:  pool = PoolC0;
      5'd2:  pool = PoolC1;
      5'd3:  pool = PoolTable;
      5'd4:  pool = PoolRing;
      5'd5:  pool = PoolTemp;
      5'd6:  pool = PoolAccQ;
      5'd7:  pool = PoolOut;
      5'd8:  pool = PoolStore;
      5'd9:  pool = PoolModDown;
      5'd10: begin
        pool = PoolCoef;
        align_before = 1'b1;
      end
      5'd11: pool = PoolDigit;
      5'd12: pool = PoolAccP;
      5'd13: pool = PoolNttOut;
      5'd14: pool = PoolRcoef;
      default: begin
        pool = PoolScratch;
        align_before = 1'b1;
      end
    endcase

    // Spilled, the staging pools are no transform operand and join the first
    // group, and the scratch closes that group once it is clear of the sources
    if (spill) begin
      align_before = 1'b0;
      case (walk)
        5'd0: pool = PoolTmp;
        5'd1: pool = PoolOut;
        5'd2: pool = PoolC0;
        5'd3: pool = PoolC1;
        5'd4: pool = PoolTable;
        5'd5: pool = PoolRing;
        5'd6: pool = PoolTemp;
        5'd7: pool = PoolAccQ;
        5'd8: pool = PoolStore;
        5'd9: pool = PoolModDown;
        5'd10: pool = PoolCoef;
        5'd11: pool = PoolAccP;
        5'd12: begin
          pool = PoolScratch;
          align_before = shares_source_bank;
        end
        5'd13: begin
          pool = PoolDigit;
          align_before = 1'b1;
        end
        5'd14: pool = PoolNttOut;
        default: pool = PoolRcoef;
      endcase
    end

    // Streamed, both partial-sum pools are transform sources
    if (stream) begin
      align_before = 1'b0;
      case (walk)
        5'd0:  pool = PoolTmp;
        5'd1:  pool = PoolOut;
        5'd2:  pool = PoolC0;
        5'd3:  pool = PoolC1;
        5'd4:  pool = PoolTable;
        5'd5:  pool = PoolSource;
        5'd6:  pool = PoolPartialUp;
        5'd7:  pool = PoolPartialDown;
        5'd8:  pool = PoolRing;
        5'd9:  pool = PoolTemp;
        5'd10: pool = PoolAccQ;
        5'd11: pool = PoolStore;
        5'd12: begin
          pool = PoolDigit;
          align_before = 1'b1;
        end
        5'd13: pool = PoolNttOut;
        5'd14: pool = PoolRcoef;
        default: begin
          pool = PoolScratch;
          align_before = 1'b1;
        end
      endcase
    end
  end

  assign shares_source_bank = (cursor & ~bank_mask) == ((source_end - PlanW'(1)) & ~bank_mask);

  // Pool sizes in slots
  always_comb begin
    pool_size = '0;
    if (stream) begin
      case (pool)
        PoolTmp, PoolC0, PoolNttOut, PoolScratch: pool_size = PlanW'(1);
        PoolOut, PoolRcoef: pool_size = PlanW'(rescale);
        PoolC1: pool_size = PlanW'(!keyed);
        PoolTable:
        pool_size = !(keyed || rescale) ? '0 : packed_tables ? PlanW'(1) : PlanW'(NumTables);
        PoolSource: pool_size = keyed ? PlanW'(2) : '0;
        PoolPartialUp: pool_size = PlanW'(keyed);
        PoolPartialDown: pool_size = keyed ? down_slots : '0;
        PoolRing: pool_size = ring_slots;
        // A limb of one block puts both ring sets in the same rows, so the
        // weight products keep a slot for each set and polynomial
        PoolTemp:
        pool_size = (after || unit_weight) ? '0 : (log_blocks == '0) ? PlanW'(4) : PlanW'(2);
        PoolAccQ: pool_size = PlanW'(trial_size) << 1;
        PoolStore: pool_size = PlanW'(2);
        PoolDigit: pool_size = !keyed ? '0 : PlanW'(digits) << trial_buffer;
        default: pool_size = '0;
      endcase
    end else begin
      case (pool)
        PoolTmp: pool_size = PlanW'(2);
        PoolScratch: pool_size = PlanW'(1);
        PoolC0, PoolC1: pool_size = PlanW'(num_q);
        PoolCoef: pool_size = spill ? PlanW'(alpha) : PlanW'(num_q);
        PoolTable: pool_size = packed_tables ? PlanW'(1) : PlanW'(NumTables);
        PoolDigit: pool_size = PlanW'(digits) << 1;
        PoolRing: pool_size = PlanW'(ring_set_slots) << 1;
        PoolTemp: pool_size = (after || unit_weight) ? '0 : PlanW'(4);
        // Spilled, the Q accumulators lose their second buffer, so a limb's
        // rotations wait for the previous limb's finish
        PoolAccQ: pool_size = PlanW'(inner_outputs) << (spill ? 1 : 2);
        PoolAccP: pool_size = spill ? spill_acc_slots : pool_slots;
        PoolModDown: pool_size = after ? PlanW'(inner_outputs) << 1 : '0;
        PoolOut:
        pool_size = !rescale ? '0 : spill_out ? PlanW'(1) : (PlanW'(outputs) * PlanW'(num_q)) << 1;
        PoolNttOut, PoolStore: pool_size = PlanW'(2);
        PoolRcoef: pool_size = rescale ? PlanW'(1) : '0;
        default: pool_size = '0;
      endcase
    end
  end

  // Spilled, one special limb of every accumulator stays, or the k limbs of one conversion
  assign pool_slots = (PlanW'(inner_outputs) * PlanW'(num_special)) << 1;
  assign spill_acc_slots = ((PlanW'(inner_outputs) << 1) > PlanW'(num_special)) ?
      PlanW'(inner_outputs) << 1 : PlanW'(num_special);

  // The d1 pool of a MUL follows c1 within the same walk step, so the walks
  // of other calls keep their cycle counts
  assign d1_size = !mul ? '0 : stream ? PlanW'(1) : PlanW'(num_q);
  assign d1_slot = start_slot + pool_size;

  assign start_slot = align_before ? ((cursor + bank_mask) & ~bank_mask) : cursor;
  assign end_slot = start_slot + pool_size + ((pool == PoolC1) ? d1_size : '0);

  assign walk_fits = (cursor <= PlanW'(total_slots)) && (!stream || block_set <= CountW'(RingSetMax));

  // Workspace limbs of the call's own pools: c1 coefficients, special
  // accumulators, outputs and parked digits
  assign own_limbs = (keyed ? WsLimbW'(num_q) + acc_limbs : '0) +
      ((rescale || (after && groups != CountW'(1))) ? out_limbs : '0) +
      ((keyed && groups != CountW'(1)) ? digit_limbs : '0);

  // Extras in their order: a second ModDown target, the second digit buffer,
  // then one more target at a time up to n
  always_comb begin
    extra_targets = best_targets;
    extra_buffer  = best_buffer;
    extra_valid   = 1'b0;
    if (extra == '0) begin
      extra_targets = CountW'(2);
      extra_valid   = num_q >= CountW'(2);
    end else if (extra == CountW'(1)) begin
      extra_buffer = 1'b1;
      extra_valid  = 1'b1;
    end else begin
      extra_targets = extra + 1'b1;
      extra_valid   = extra < num_q;
    end
  end

  // Pool walks, resident first and then spilled and streamed until one fits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PlanIdle;
      try_kind <= TryResident;
      walk <= '0;
      cursor <= '0;
      source_end <= '0;
      done <= 1'b0;
      fits <= 1'b0;
      spill <= 1'b0;
      spill_out <= 1'b0;
      stream <= 1'b0;
      trial_size <= '0;
      trial_targets <= '0;
      trial_buffer <= 1'b0;
      size_max <= '0;
      best_targets <= '0;
      best_buffer <= 1'b0;
      extra <= '0;
      count <= '0;
      covered <= '0;
      group_size <= '0;
      groups <= '0;
      down_targets <= '0;
      second_buffer <= 1'b0;
      copy_input <= 1'b0;
      acc_limbs <= '0;
      out_limbs <= '0;
      digit_limbs <= '0;
      stream_limbs <= '0;
      acc_offset <= '0;
      out_offset <= '0;
      digit_offset <= '0;
      copy_offset <= '0;
    end else begin
      case (state)
        PlanIdle: begin
          if (start) begin
            state <= PlanWalk;
            walk <= '0;
            cursor <= '0;
            done <= 1'b0;
            fits <= 1'b0;
            spill <= 1'b0;
            spill_out <= 1'b0;
            // A ring set of more than RingSetMax entries goes straight to the streamed walk
            stream <= !ring_fits;
            try_kind <= ring_fits ? TryResident : TrySearch;
            trial_size <= CountW'(1);
            trial_targets <= CountW'(1);
            trial_buffer <= 1'b0;
            size_max <= '0;
            groups <= '0;
            group_size <= '0;
            down_targets <= '0;
            second_buffer <= 1'b0;
            copy_input <= 1'b0;
            stream_limbs <= '0;
          end
        end

        PlanWalk: begin
          cursor <= end_slot;
          if (walk == PoolW'(1)) begin
            source_end <= end_slot;
          end
          if (walk == PoolW'(WalkSteps - 1)) begin
            state <= PlanCheck;
          end else begin
            walk <= walk + 1'b1;
          end
        end

        PlanCheck: begin
          walk   <= '0;
          cursor <= '0;
          state  <= PlanWalk;
          case (try_kind)
            TryResident, TrySpill, TrySpillOut: begin
              if (walk_fits) begin
                done  <= 1'b1;
                fits  <= 1'b1;
                state <= PlanIdle;
              end else if (try_kind == TryResident && allow_spill) begin
                try_kind <= TrySpill;
                spill <= 1'b1;
              end else if (try_kind == TrySpill && rescale) begin
                try_kind  <= TrySpillOut;
                spill_out <= 1'b1;
              end else begin
                try_kind <= TrySearch;
                spill <= 1'b0;
                spill_out <= 1'b0;
                stream <= 1'b1;
              end
            end

            // J from 1 upwards, one buffer and one target, while it fits. The
            // slot count and the ring set only grow with J.
            TrySearch: begin
              if (walk_fits) begin
                size_max <= trial_size;
              end
              if (walk_fits && trial_size != inner_outputs) begin
                trial_size <= trial_size + 1'b1;
              end else if (walk_fits || trial_size != CountW'(1)) begin
                count   <= CountW'(1);
                covered <= walk_fits ? PlanW'(trial_size) : PlanW'(trial_size - 1'b1);
                state   <= PlanGroups;
              end else begin
                done  <= 1'b1;
                state <= PlanIdle;
              end
            end

            TryExtra: begin
              if (walk_fits) begin
                best_targets <= trial_targets;
                best_buffer <= trial_buffer;
                extra <= extra + 1'b1;
                state <= PlanExtra;
              end else begin
                trial_targets <= best_targets;
                trial_buffer <= best_buffer;
                try_kind <= TryFinal;
              end
            end

            default: begin
              group_size <= trial_size;
              down_targets <= trial_targets;
              second_buffer <= trial_buffer;
              state <= PlanProducts;
            end
          endcase
        end

        // H = ceil(I/J_max) by repeated addition
        PlanGroups: begin
          if (covered >= PlanW'(inner_outputs)) begin
            groups  <= count;
            count   <= CountW'(1);
            covered <= PlanW'(count);
            state   <= PlanSize;
          end else begin
            count   <= count + 1'b1;
            covered <= covered + PlanW'(size_max);
          end
        end

        // J = ceil(I/H), so the groups are balanced
        PlanSize: begin
          if (covered >= PlanW'(inner_outputs)) begin
            trial_size <= count;
            trial_targets <= CountW'(1);
            trial_buffer <= 1'b0;
            best_targets <= CountW'(1);
            best_buffer <= 1'b0;
            extra <= '0;
            state <= PlanExtra;
          end else begin
            count   <= count + 1'b1;
            covered <= covered + PlanW'(groups);
          end
        end

        // A call without keys has no digits or ModDown targets to spend on
        PlanExtra: begin
          walk   <= '0;
          cursor <= '0;
          state  <= PlanWalk;
          if (!keyed || (!extra_valid && extra != '0)) begin
            trial_targets <= best_targets;
            trial_buffer <= best_buffer;
            try_kind <= TryFinal;
          end else if (!extra_valid) begin
            extra <= extra + 1'b1;
            state <= PlanExtra;
          end else begin
            trial_targets <= extra_targets;
            trial_buffer <= extra_buffer;
            try_kind <= TryExtra;
          end
        end

        // Workspace limbs of the streamed call. With RESCALE only the rescale
        // writes outputs, after the last group has read the whole input.
        PlanProducts: begin
          copy_input <= !rescale && !mul &&
              ((after || groups == CountW'(1)) ? input_meets_elsewhere : input_meets);
          acc_limbs <= (WsLimbW'(group_size) * WsLimbW'(num_special)) << 1;
          out_limbs <= (WsLimbW'(outputs) * WsLimbW'(num_q)) << 1;
          digit_limbs <= WsLimbW'(digits) * WsLimbW'(num_special) +
              WsLimbW'(digits - 1'b1) * WsLimbW'(num_q);
          if (overlap_done) begin
            state <= PlanLimbs;
          end
        end

        // Pools back to back: the call's own, then the input copy or the tensor
        // product of a MUL
        PlanLimbs: begin
          acc_offset <= keyed ? WsLimbW'(num_q) : '0;
          out_offset <= keyed ? WsLimbW'(num_q) + acc_limbs : '0;
          digit_offset <= (keyed ? WsLimbW'(num_q) + acc_limbs : '0) +
              ((rescale || (after && groups != CountW'(1))) ? out_limbs : '0);
          copy_offset <= own_limbs;
          stream_limbs <= own_limbs + (copy_input ? WsLimbW'(num_q) << 1 : '0) +
              (mul ? (WsLimbW'(num_q) << 1) + WsLimbW'(num_q) : '0);
          state <= PlanDone;
        end

        // The expander turns the limbs into bytes before it reads the result
        PlanDone: begin
          done  <= 1'b1;
          fits  <= 1'b1;
          state <= PlanIdle;
        end

        default: state <= PlanIdle;
      endcase
      if (done) begin
        done <= 1'b0;
      end

      // A stopped call leaves no walk behind for the next call's start to meet
      if (stop) begin
        state <= PlanIdle;
        done  <= 1'b0;
      end
    end
  end

  // Pool bases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumPools; i++) begin
        base_row[i] <= '0;
      end
    end else if (state == PlanWalk) begin
      base_row[pool] <= SpadRowW'(start_slot) << log_slot_rows;
      if (pool == PoolC1) begin
        base_row[PoolD1] <= SpadRowW'(d1_slot) << log_slot_rows;
      end
    end
  end

endmodule
