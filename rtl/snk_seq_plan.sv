// Scratchpad plan of one job. We walk a fixed list of pools, one a cycle, and
// give each pool a run of consecutive limb slots, so every base is a slot index
// shifted by log2 of the slot's row count. Bank groups are split so that every
// transform reads one group and writes two others (destination and scratch).
// When the resident plan ends past the scratchpad we walk again with the c1
// coefficient pool and the special accumulators cut to staging slots, whose
// limbs then live in the workspace, and once more with the outputs that wait
// for the rescale spilled as well. The plan fails only if the last walk fails.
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

    // Job shape, stable from start to done
    input logic              start,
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
    input logic              allow_spill,

    output logic                done,
    output logic                fits,
    output logic                spill,
    output logic                spill_out,
    output logic [SpadRowW-1:0] base_row[NumPools]
);

  localparam int unsigned LogLanes = $clog2(LANES);
  localparam int unsigned LogBankRows = $clog2(BANK_ROWS);
  localparam int unsigned TotalRows = BANKS * BANK_ROWS;

  // Every scratchpad row must be reachable through an operand row
  if (TotalRows > (1 << SpadRowW)) begin : g_rows_check
    $error("snk_seq_plan: %0d scratchpad rows exceed the operand row field", TotalRows);
  end
  localparam int unsigned PoolW = PoolIdxW;

  // Slot counts are kept wide enough that no walk wraps. The largest pools
  // (2·O·n outputs, 2·I·k special accumulators) reach 4,096 slots each.
  localparam int unsigned PlanW = SlotW + 3;

  typedef enum logic [1:0] {
    PlanIdle,
    PlanWalk,
    PlanCheck
  } plan_state_e;

  plan_state_e             state;
  logic        [PoolW-1:0] walk;
  logic        [PoolW-1:0] pool;
  logic        [PlanW-1:0] cursor;
  logic        [PlanW-1:0] pool_size;
  logic                    align_before;
  logic        [LogNW-1:0] log_slot_rows;
  logic        [LogNW-1:0] log_slots_per_bank;
  logic        [PlanW-1:0] bank_mask;
  logic        [PlanW-1:0] start_slot;
  logic        [PlanW-1:0] end_slot;
  logic        [  SlotW:0] total_slots;
  logic        [PlanW-1:0] source_end;
  logic        [PlanW-1:0] pool_slots;
  logic        [PlanW-1:0] spill_acc_slots;
  logic                    shares_source_bank;

  // Slot geometry
  assign log_slot_rows = log_n - LogNW'(LogLanes);
  assign log_slots_per_bank = (log_slot_rows >= LogNW'(LogBankRows)) ? '0 :
      LogNW'(LogBankRows) - log_slot_rows;
  assign bank_mask = (PlanW'(1) << log_slots_per_bank) - PlanW'(1);
  assign total_slots = (SlotW + 1)'(TotalRows >> log_slot_rows);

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
        5'd0:  pool = PoolTmp;
        5'd1:  pool = PoolOut;
        5'd2:  pool = PoolC0;
        5'd3:  pool = PoolC1;
        5'd4:  pool = PoolTable;
        5'd5:  pool = PoolRing;
        5'd6:  pool = PoolTemp;
        5'd7:  pool = PoolAccQ;
        5'd8:  pool = PoolStore;
        5'd9:  pool = PoolModDown;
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
  end

  assign shares_source_bank = (cursor & ~bank_mask) == ((source_end - PlanW'(1)) & ~bank_mask);

  // Pool sizes in slots
  always_comb begin
    pool_size = '0;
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
      PoolOut: pool_size = !rescale ? '0 : spill_out ? PlanW'(1) :
          (PlanW'(outputs) * PlanW'(num_q)) << 1;
      PoolNttOut, PoolStore: pool_size = PlanW'(2);
      PoolRcoef: pool_size = rescale ? PlanW'(1) : '0;
      default: pool_size = '0;
    endcase
  end

  // Spilled, one special limb of every accumulator stays, or the k limbs of one conversion
  assign pool_slots = (PlanW'(inner_outputs) * PlanW'(num_special)) << 1;
  assign spill_acc_slots = ((PlanW'(inner_outputs) << 1) > PlanW'(num_special)) ?
      PlanW'(inner_outputs) << 1 : PlanW'(num_special);

  assign start_slot = align_before ? ((cursor + bank_mask) & ~bank_mask) : cursor;
  assign end_slot   = start_slot + pool_size;


  // Pool walk, resident first and then spilled further until it fits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PlanIdle;
      walk <= '0;
      cursor <= '0;
      source_end <= '0;
      done <= 1'b0;
      fits <= 1'b0;
      spill <= 1'b0;
      spill_out <= 1'b0;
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
          end
        end
        PlanWalk: begin
          cursor <= end_slot;
          if (walk == PoolW'(1)) begin
            source_end <= end_slot;
          end
          if (walk == PoolW'(NumResidentPools - 1)) begin
            state <= PlanCheck;
          end else begin
            walk <= walk + 1'b1;
          end
        end
        PlanCheck: begin
          if (cursor <= PlanW'(total_slots)) begin
            done  <= 1'b1;
            fits  <= 1'b1;
            state <= PlanIdle;
          end else if (allow_spill && (!spill || (rescale && !spill_out))) begin
            spill <= 1'b1;
            spill_out <= spill;
            walk <= '0;
            cursor <= '0;
            state <= PlanWalk;
          end else begin
            done  <= 1'b1;
            state <= PlanIdle;
          end
        end
        default: state <= PlanIdle;
      endcase
      if (done) begin
        done <= 1'b0;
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
    end
  end

endmodule
