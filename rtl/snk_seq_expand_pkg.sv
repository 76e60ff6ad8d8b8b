// Types and constants shared by the expander and its sub-expanders
package snk_seq_expand_pkg;
  import snk_pkg::*;

  // Loop counts and slot indices
  localparam int unsigned CountW = 7;
  localparam int unsigned SlotW = 11;
  // Workspace limbs of a call: about 8,500 streamed, with 2*J*k and 2*O*n up to 4,096 each
  localparam int unsigned WsLimbW = 14;
  localparam int unsigned MaxDigits = 4;
  localparam int unsigned MaxRotations = 64;
  localparam int unsigned MaxOutputs = 64;
  localparam int unsigned RingWeightSlots = 4;
  localparam int unsigned RingSetMax = 2 * MaxDigits + RingWeightSlots;
  localparam int unsigned LogScaleW = 48;

  // Scratchpad pools of the plan
  localparam int unsigned PoolIdxW = 5;
  localparam logic [PoolIdxW-1:0] PoolTmp = 5'd0;
  localparam logic [PoolIdxW-1:0] PoolScratch = 5'd1;
  localparam logic [PoolIdxW-1:0] PoolC0 = 5'd2;
  localparam logic [PoolIdxW-1:0] PoolC1 = 5'd3;
  localparam logic [PoolIdxW-1:0] PoolCoef = 5'd4;
  localparam logic [PoolIdxW-1:0] PoolTable = 5'd5;
  localparam logic [PoolIdxW-1:0] PoolDigit = 5'd6;
  localparam logic [PoolIdxW-1:0] PoolRing = 5'd7;
  localparam logic [PoolIdxW-1:0] PoolTemp = 5'd8;
  localparam logic [PoolIdxW-1:0] PoolAccQ = 5'd9;
  localparam logic [PoolIdxW-1:0] PoolAccP = 5'd10;
  localparam logic [PoolIdxW-1:0] PoolOut = 5'd11;
  localparam logic [PoolIdxW-1:0] PoolNttOut = 5'd12;
  localparam logic [PoolIdxW-1:0] PoolStore = 5'd13;
  localparam logic [PoolIdxW-1:0] PoolRcoef = 5'd14;
  localparam logic [PoolIdxW-1:0] PoolModDown = 5'd15;
  localparam logic [PoolIdxW-1:0] PoolSource = 5'd16;
  localparam logic [PoolIdxW-1:0] PoolPartialUp = 5'd17;
  localparam logic [PoolIdxW-1:0] PoolPartialDown = 5'd18;
  localparam logic [PoolIdxW-1:0] PoolD1 = 5'd19;
  localparam int unsigned NumPools = 20;
  // The resident and spilled walks place the first 16
  localparam int unsigned NumResidentPools = 16;

  // Conversion table slots: ModUp per digit, then ModDown, then rescale
  localparam int unsigned NumTables = MaxDigits + 2;
  localparam int unsigned TableModDown = MaxDigits;
  localparam int unsigned TableRescale = MaxDigits + 1;
  localparam int unsigned TableEntries = 8;

  // Scoreboard regions
  localparam logic [RegionW-1:0] RegC0 = 7'd0;
  localparam logic [RegionW-1:0] RegC1 = 7'd1;
  localparam logic [RegionW-1:0] RegCoef = 7'd2;
  localparam logic [RegionW-1:0] RegTable = 7'd3;
  localparam logic [RegionW-1:0] RegTmp = 7'd4;  // two, one a slot
  localparam logic [RegionW-1:0] RegScratch = 7'd6;
  localparam logic [RegionW-1:0] RegNttOut = 7'd7;  // two
  localparam logic [RegionW-1:0] RegRcoef = 7'd9;
  localparam logic [RegionW-1:0] RegStore = 7'd10;  // two
  localparam logic [RegionW-1:0] RegDigit = 7'd12;  // buffer * MaxDigits + digit
  localparam logic [RegionW-1:0] RegRing = 7'd20;  // set * RingSetMax + slot
  localparam logic [RegionW-1:0] RegWsKernel = 7'd44;
  localparam logic [RegionW-1:0] RegWsSum = 7'd45;
  localparam logic [RegionW-1:0] RegWsPlaced = 7'd46;
  localparam logic [RegionW-1:0] RegWsLayer = 7'd47;  // two, z and its next value
  localparam logic [RegionW-1:0] RegWsCoef = 7'd49;
  localparam logic [RegionW-1:0] RegWsAccP = 7'd50;
  localparam logic [RegionW-1:0] RegWsOut = 7'd51;
  localparam logic [RegionW-1:0] RegTemp = 7'd52;  // set * 2 + polynomial
  localparam logic [RegionW-1:0] RegAccQ = 7'd56;  // buffer * 2 + polynomial
  localparam logic [RegionW-1:0] RegAccP = 7'd60;
  localparam logic [RegionW-1:0] RegOut = 7'd61;
  localparam logic [RegionW-1:0] RegRescaleTable = 7'd62;
  localparam logic [RegionW-1:0] RegModDown = 7'd63;

  // Regions of the streamed placement
  localparam logic [RegionW-1:0] RegSource = 7'd64;  // two, one a slot
  localparam logic [RegionW-1:0] RegPartialUp = 7'd66;
  localparam logic [RegionW-1:0] RegPartialDown = 7'd67;
  localparam logic [RegionW-1:0] RegWsDigit = 7'd68;
  localparam logic [RegionW-1:0] RegWsCopy = 7'd69;
  localparam logic [RegionW-1:0] RegWsSumNext = 7'd70;

  // Regions of a MUL job
  localparam logic [RegionW-1:0] RegD1 = 7'd71;
  localparam logic [RegionW-1:0] RegWsMul = 7'd72;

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


  // Steps of the streamed key-switch loop
  typedef enum logic [4:0] {
    StIdle,
    StGroupFind,
    StTable,
    StPrep,
    StCopy,
    StGroup,
    StDigit,
    StInputs,
    StPass,
    StRotFetch,
    StRotSetup,
    StRotKey,
    StRotWeight,
    StRotChain,
    StRotC0,
    StRotAcc,
    StRotZero,
    StSpecialEnd,
    StFinish,
    StWeight,
    StNext
  } stream_state_e;

  // Job control of the expander
  typedef enum logic [3:0] {
    ExIdle,
    ExSetup,
    ExPlan,
    ExMul,
    ExKs,
    ExRescale,
    ExLayer,
    ExCall,
    ExCallSetup,
    ExAdd,
    ExCallDrain,
    ExDrain,
    ExStop,
    ExStopWait,
    ExDone
  } ex_state_e;

  // Control-read walk of the expander's setup
  typedef enum logic [4:0] {
    SuIdle,
    SuCheck,
    SuCtxReq,
    SuCtxRsp,
    SuCtReq,
    SuCtRsp,
    SuCtBReq,
    SuCtBRsp,
    SuPrimeReq,
    SuPrimeRsp,
    SuLevel,
    SuDirFill,
    SuDirReq,
    SuDirRsp,
    SuExpect,
    SuKeyFetch,
    SuKeyCheck,
    SuKeyReq,
    SuKeyRsp,
    SuWeightReq,
    SuWeightRsp,
    SuConvStart,
    SuConvReq,
    SuConvRsp,
    SuConstReq,
    SuConstRsp,
    SuSizes,
    SuDone
  } su_state_e;

  // Loop counters of the streamed key switch, as its micro-op builder reads them
  typedef struct packed {
    stream_state_e state;
    logic [CountW-1:0] index;
    logic [CountW-1:0] digit;
    logic [CountW-1:0] acc;
    logic [CountW-1:0] target;
    logic poly;
    logic [2:0] step;
    logic source_select;
    logic store_select;
    logic [CountW-1:0] group;
    logic [CountW-1:0] group_first;
    logic [CountW-1:0] first_keyed_group;
    logic [CountW-1:0] last_keyed_group;
    logic [CountW-1:0] position;
    logic [CountW-1:0] run_first;
    logic [CountW-1:0] own_digit;
    logic [CountW-1:0] digit_position;
    logic [CountW-1:0] digit_own;
    logic position_count;
    logic passes_done;
    logic [CountW-1:0] rotation;
    logic [LogNW+3:0] block;
    logic set;
    logic [GaloisW-1:0] galois;
    logic [AxiAddrW-1:0] key_addr;
    logic [AxiAddrW-1:0] weight_addr;
    logic [AxiAddrW-1:0] load_addr;
    logic [AxiAddrW-1:0] input_limb_offset;
    logic [AxiAddrW-1:0] input_c1_addr;
    logic [AxiAddrW-1:0] input_d1_addr;
    logic [AxiAddrW-1:0] out_offset;
  } stream_loop_t;

  // Loop predicates that the builder gives back to the streamed key switch
  typedef struct packed {
    logic special;
    logic [CountW-1:0] limb;
    logic last_position;
    logic last_group;
    logic weight_loop;
    logic direct;
    logic [CountW-1:0] group_count;
    logic group_keyed;
    logic acc_plain;
    logic make_digits;
    logic park_digits;
    logic [CountW-1:0] run_count;
    logic digit_owned;
    logic [CountW-1:0] digit_size;
    logic last_block;
    logic last_rotation;
    logic keyed;
    logic last_acc;
    logic entering_q;
    logic lookahead;
    logic next_digits;
    logic next_special;
    logic [LogNW+3:0] num_blocks;
  } stream_flags_t;

  // Address times a loop count, by shift and add
  function automatic logic [AxiAddrW-1:0] addr_times(input logic [AxiAddrW-1:0] value,
                                                     input logic [CountW-1:0] count);
    logic [AxiAddrW-1:0] sum;
    sum = '0;
    for (int i = 0; i < CountW; i++) begin
      if (count[i]) sum = sum + (value << i);
    end
    return sum;
  endfunction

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

  // One micro-op on its way from a sub-expander to the stream. The emit stage
  // adds mem_offset to uop.mem_addr, so that a long address sum of a
  // sub-expander is split over two cycles.
  typedef struct packed {
    uop_t                 uop;
    const_sel_e           sel;
    logic [PrimeIdxW-1:0] idx;
    logic [AxiAddrW-1:0]  mem_offset;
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
    ws_ref_t             ws_out_streamed;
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
    ws_ref_t                               ws_out_streamed;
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
    logic                                  stream;
    logic [CountW-1:0]                     group_size;
    logic [CountW-1:0]                     groups;
    logic [CountW-1:0]                     down_targets;
    logic                                  second_buffer;
    logic                                  copy_input;
    logic [AxiAddrW-1:0]                   ws_acc_addr;
    logic [AxiAddrW-1:0]                   ws_digit_addr;
    logic [AxiAddrW-1:0]                   ws_copy_addr;
    logic                                  mul;
    logic                                  square;
    logic [AxiAddrW-1:0]                   ct_b_addr;
    logic [AxiAddrW-1:0]                   a_poly_bytes;
    logic [AxiAddrW-1:0]                   b_poly_bytes;
    logic [AxiAddrW-1:0]                   ws_mul_addr;
  } job_cfg_t;

  // Limb of a spilled pool in the workspace
  function automatic logic [AxiAddrW-1:0] spill_limb_offset(input logic [LogNW-1:0] log_n,
                                                            input logic [WsLimbW-1:0] limb);
    return (AxiAddrW'(limb) * AxiAddrW'(9)) << (log_n - 1'b1);
  endfunction

  function automatic logic [AxiAddrW-1:0] spill_limb_addr(input logic [AxiAddrW-1:0] base,
                                                          input logic [LogNW-1:0] log_n,
                                                          input logic [WsLimbW-1:0] limb);
    return base + spill_limb_offset(log_n, limb);
  endfunction

  // Outputs pool index: polynomials 0 and 1 of each output in turn, n limbs each
  function automatic logic [WsLimbW-1:0] output_limb(
      input logic [CountW-1:0] output_index, input logic poly, input logic [CountW-1:0] num_q,
      input logic [CountW-1:0] limb);
    return (WsLimbW'(output_index) * 2 + WsLimbW'(poly)) * WsLimbW'(num_q) + WsLimbW'(limb);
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
    value = '0;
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
