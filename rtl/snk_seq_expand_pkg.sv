// Types and constants shared by the expander and its sub-expanders
package snk_seq_expand_pkg;
  import snk_pkg::*;

  // Loop counts and slot indices
  localparam int unsigned CountW = 7;
  localparam int unsigned SlotW = 11;
  // Workspace limbs of a spilled call: n + 2*I*k up to 4,128 and 2*O*n outputs up to 4,096
  localparam int unsigned WsLimbW = 13;
  localparam int unsigned MaxDigits = 4;
  localparam int unsigned MaxRotations = 64;
  localparam int unsigned MaxOutputs = 64;
  localparam int unsigned RingWeightSlots = 4;
  localparam int unsigned RingSetMax = 2 * MaxDigits + RingWeightSlots;
  localparam int unsigned LogScaleW = 48;

  // Scratchpad pools of the plan
  localparam int unsigned PoolIdxW = 4;
  localparam logic [PoolIdxW-1:0] PoolTmp = 4'd0;
  localparam logic [PoolIdxW-1:0] PoolScratch = 4'd1;
  localparam logic [PoolIdxW-1:0] PoolC0 = 4'd2;
  localparam logic [PoolIdxW-1:0] PoolC1 = 4'd3;
  localparam logic [PoolIdxW-1:0] PoolCoef = 4'd4;
  localparam logic [PoolIdxW-1:0] PoolTable = 4'd5;
  localparam logic [PoolIdxW-1:0] PoolDigit = 4'd6;
  localparam logic [PoolIdxW-1:0] PoolRing = 4'd7;
  localparam logic [PoolIdxW-1:0] PoolTemp = 4'd8;
  localparam logic [PoolIdxW-1:0] PoolAccQ = 4'd9;
  localparam logic [PoolIdxW-1:0] PoolAccP = 4'd10;
  localparam logic [PoolIdxW-1:0] PoolOut = 4'd11;
  localparam logic [PoolIdxW-1:0] PoolNttOut = 4'd12;
  localparam logic [PoolIdxW-1:0] PoolStore = 4'd13;
  localparam logic [PoolIdxW-1:0] PoolRcoef = 4'd14;
  localparam logic [PoolIdxW-1:0] PoolModDown = 4'd15;
  localparam int unsigned NumPools = 16;

  // Conversion table slots: ModUp per digit, then ModDown, then rescale
  localparam int unsigned NumTables = MaxDigits + 2;
  localparam int unsigned TableModDown = MaxDigits;
  localparam int unsigned TableRescale = MaxDigits + 1;
  localparam int unsigned TableEntries = 8;

  // Scoreboard regions
  localparam logic [RegionW-1:0] RegC0 = 6'd0;
  localparam logic [RegionW-1:0] RegC1 = 6'd1;
  localparam logic [RegionW-1:0] RegCoef = 6'd2;
  localparam logic [RegionW-1:0] RegTable = 6'd3;
  localparam logic [RegionW-1:0] RegTmp = 6'd4;  // two, one a slot
  localparam logic [RegionW-1:0] RegScratch = 6'd6;
  localparam logic [RegionW-1:0] RegNttOut = 6'd7;  // two
  localparam logic [RegionW-1:0] RegRcoef = 6'd9;
  localparam logic [RegionW-1:0] RegStore = 6'd10;  // two
  localparam logic [RegionW-1:0] RegDigit = 6'd12;  // buffer * MaxDigits + digit
  localparam logic [RegionW-1:0] RegRing = 6'd20;  // set * RingSetMax + slot
  localparam logic [RegionW-1:0] RegWsKernel = 6'd44;
  localparam logic [RegionW-1:0] RegWsSum = 6'd45;
  localparam logic [RegionW-1:0] RegWsPlaced = 6'd46;
  localparam logic [RegionW-1:0] RegWsLayer = 6'd47;  // two, z and its next value
  localparam logic [RegionW-1:0] RegWsCoef = 6'd49;
  localparam logic [RegionW-1:0] RegWsAccP = 6'd50;
  localparam logic [RegionW-1:0] RegWsOut = 6'd51;
  localparam logic [RegionW-1:0] RegTemp = 6'd52;  // set * 2 + polynomial
  localparam logic [RegionW-1:0] RegAccQ = 6'd56;  // buffer * 2 + polynomial
  localparam logic [RegionW-1:0] RegAccP = 6'd60;
  localparam logic [RegionW-1:0] RegOut = 6'd61;
  localparam logic [RegionW-1:0] RegRescaleTable = 6'd62;
  localparam logic [RegionW-1:0] RegModDown = 6'd63;

  // Steps of the key-switch limb loop
  typedef enum logic [3:0] {
    KsIdle,
    KsLoadTable,
    KsLoadCt,
    KsPrep,
    KsDigit,
    KsRotStart,
    KsRot,
    KsModDownPrep,
    KsFinish,
    KsWeight,
    KsSpill
  } ks_state_e;


  // Scalar constant that the emit stage puts into imm
  typedef enum logic [2:0] {
    ConstNone   = 3'd0,
    ConstHatInv = 3'd1,  // digit or special-basis hat inverse of the prime
    ConstPMod   = 3'd2,  // P mod q_j
    ConstPInv   = 3'd3,  // P^-1 mod q_j
    ConstQlInv  = 3'd4   // q_l^-1 mod q_j
  } const_sel_e;

  localparam int unsigned ConstFields = 4;
  localparam int unsigned ConstW = ConstFields * CoeffW;

  // One micro-op on its way from a sub-expander to the stream
  typedef struct packed {
    uop_t                 uop;
    const_sel_e           sel;
    logic [PrimeIdxW-1:0] idx;
  } emit_t;

  // Workspace extent named by a call's load or store
  typedef struct packed {
    logic               valid;
    logic               last_read;
    logic [RegionW-1:0] region;
  } ws_ref_t;

  // One rotation sum of a layer, as the walker hands it to the setup
  typedef struct packed {
    logic [CountW-1:0]   rotations;
    logic [CountW-1:0]   outputs;
    logic [CountW-1:0]   level;
    logic                unit_weight;
    logic                identity;
    logic                rescale;
    logic [15:0]         dir_base;
    logic [AxiAddrW-1:0] ct_in_addr;
    logic [AxiAddrW-1:0] ct_out_addr;
    logic [AxiAddrW-1:0] out_stride;
    logic [AxiAddrW-1:0] weight_addr;
    logic [AxiAddrW-1:0] weight_stride;
    ws_ref_t             ws_in;
    ws_ref_t             ws_out;
  } call_t;

  typedef enum logic [1:0] {
    CallRotSum,
    CallAdd,
    CallEnd
  } call_kind_e;

  // Job shape and addresses, fixed at job start
  typedef struct packed {
    logic [LogNW-1:0]                      log_n;
    logic [LogNW-1:0]                      log_slot_rows;
    logic [LogNW-1:0]                      log_blocks;
    logic [LogNW-1:0]                      log_block_rows;
    logic [CountW-1:0]                     level;
    logic [CountW-1:0]                     num_q;
    logic [CountW-1:0]                     num_q_top;
    logic [CountW-1:0]                     num_special;
    logic [CountW-1:0]                     digits;
    logic [CountW-1:0]                     alpha;
    logic [CountW-1:0]                     last_digit;
    logic [CountW-1:0]                     rotations;
    logic [CountW-1:0]                     outputs;
    logic [CountW-1:0]                     inner_outputs;
    logic                                  after;
    logic [MaxRotations-1:0]               keyed_mask;
    logic [CountW-1:0]                     ring_set_slots;
    logic                                  rescale;
    logic                                  unit_weight;
    ws_ref_t                               ws_in;
    ws_ref_t                               ws_out;
    logic                                  has_keyed;
    logic [CountW-1:0]                     first_keyed;
    logic [CountW-1:0]                     last_keyed;
    logic [TableEntries-1:0][AxiAddrW-1:0] table_addr;
    logic [TableEntries-1:0][LimbRowW-1:0] table_rows;
    logic                                  tables_small;
    logic [AxiAddrW-1:0]                   ct_in_addr;
    logic [AxiAddrW-1:0]                   ct_out_addr;
    logic [AxiAddrW-1:0]                   weight_addr;
    logic [AxiAddrW-1:0]                   limb_bytes;
    logic [AxiAddrW-1:0]                   key_stride;
    logic [AxiAddrW-1:0]                   key_special_offset;
    logic [AxiAddrW-1:0]                   weight_rot_stride;
    logic [AxiAddrW-1:0]                   weight_out_stride;
    logic [AxiAddrW-1:0]                   out_poly_bytes;
    logic [AxiAddrW-1:0]                   out_stride;
    logic [LogNW-1:0]                      log_table_rows;
    logic                                  spill;
    logic                                  spill_out;
    logic [AxiAddrW-1:0]                   spill_addr;
    logic [AxiAddrW-1:0]                   out_spill_addr;
  } job_cfg_t;

  // Limb of a spilled pool in the workspace
  function automatic logic [AxiAddrW-1:0] spill_limb_addr(input logic [AxiAddrW-1:0] base,
                                                          input logic [LogNW-1:0] log_n,
                                                          input logic [WsLimbW-1:0] limb);
    return base + ((AxiAddrW'(limb) * AxiAddrW'(9)) << (log_n - 1'b1));
  endfunction

  // Key directory entry as held in the directory RAM
  typedef struct packed {
    logic [GaloisW-1:0]  galois;
    logic [AxiAddrW-1:0] key_addr;
  } dir_entry_t;

  localparam int unsigned DirW = $bits(dir_entry_t);
  localparam int unsigned DirIdxW = $clog2(MaxRotations);

  localparam int unsigned LogBlockCoeffs = 12;
  localparam int unsigned BlockBytes = BlockCoeffs * CoeffW / 8;
  localparam int unsigned HeaderBytes = BeatBytes;

  // Conversion tables share one slot when each fits an eighth of it
  localparam int unsigned LogTablesPerSlot = 3;

  function automatic operand_t operand(input logic [RegionW-1:0] region,
                                       input logic [SpadRowW-1:0] row, input logic last_read);
    operand_t value;
    value.valid = 1'b1;
    value.last_read = last_read;
    value.region = region;
    value.row = row;
    return value;
  endfunction

  // A workspace extent carries the row of a pool that the call keeps awake anyway
  function automatic operand_t ws_operand(input ws_ref_t ref_value, input logic [SpadRowW-1:0] row);
    operand_t value;
    value = '0;
    if (ref_value.valid) begin
      value = operand(ref_value.region, row, ref_value.last_read);
    end
    return value;
  endfunction

endpackage
