// Shared parameters, micro-op and error types of the Snooker-FHE engine
package snk_pkg;

  // Build defaults
`ifdef SNK_REDUCED
  localparam int unsigned DefaultLanes = 8;
  localparam int unsigned DefaultBanks = 8;
  localparam int unsigned DefaultMaxLogN = 12;
  localparam int unsigned DefaultBankRows = 4096;
  localparam int unsigned MaxSpadRows = DefaultBanks * DefaultBankRows;
`else
  localparam int unsigned DefaultLanes = 64;
  localparam int unsigned DefaultBanks = 64;
  localparam int unsigned DefaultMaxLogN = 16;
  localparam int unsigned DefaultBankRows = 512;
  // The full build's 2^21 words held at the narrowest lane count
  localparam int unsigned MaxSpadRows = DefaultLanes * DefaultBanks * DefaultBankRows / 8;
`endif
  localparam int unsigned DefaultMaxLimbs = 32;

  // Arithmetic widths
  localparam int unsigned CoeffW = 36;
  localparam int unsigned MuW = 37;
  localparam int unsigned LogNW = 5;
  localparam int unsigned MaxPrimes = 64;
  localparam int unsigned PrimeIdxW = 6;
  localparam int unsigned GaloisW = 17;

  // Scratchpad addressing. Row fields are sized for the largest scratchpad of
  // the build, and each unit uses the low spad_row_bits() of them.
  localparam int unsigned SpadRowW = $clog2(MaxSpadRows);
  localparam int unsigned LimbRowW = 14;
  localparam int unsigned RegionW = 7;
  localparam int unsigned NumRegions = 1 << RegionW;
  localparam int unsigned WakeCycles = 16;

  // External buses
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 512;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned MaxReadBursts = 32;
  localparam int unsigned MaxWriteBursts = 16;
  localparam int unsigned DrainCycles = 1024;
  localparam int unsigned MinResetCycles = 8;
  localparam int unsigned ColdResetCycles = 32;

  // Control sizes
  localparam int unsigned JobQueueDepth = 16;
  localparam int unsigned JobIdW = 16;
  localparam int unsigned DescW = 512;
  localparam int unsigned TagW = 10;
  localparam int unsigned BlockCoeffs = 4096;
  localparam int unsigned MaxBconvSources = 32;

  // Execution units that take micro-ops
  typedef enum logic [2:0] {
    UNIT_DMA_RD = 3'd0,
    UNIT_DMA_WR = 3'd1,
    UNIT_NTT    = 3'd2,
    UNIT_LANES  = 3'd3,
    UNIT_BCONV  = 3'd4
  } unit_e;
  localparam int unsigned NumUnits = 5;

  // Clock-gated domains
  typedef enum logic [1:0] {
    GATE_NTT   = 2'd0,
    GATE_BCONV = 2'd1,
    GATE_LANES = 2'd2,
    GATE_DMA   = 2'd3
  } gate_e;
  localparam int unsigned NumGates = 4;

  // Mover operations
  localparam logic [3:0] DmaOpLoad = 4'd0;
  localparam logic [3:0] DmaOpStore = 4'd1;

  // NTT operations
  localparam logic [3:0] NttOpForward = 4'd0;
  localparam logic [3:0] NttOpInverse = 4'd1;

  // Lane operations; a is read through the automorphism
  typedef enum logic [3:0] {
    LOP_COPY    = 4'd0,   // d = sigma(a)
    LOP_ADD     = 4'd1,   // d = sigma(a) + b
    LOP_SUB     = 4'd2,   // d = sigma(a) - b
    LOP_MUL     = 4'd3,   // d = sigma(a) * b
    LOP_MAC     = 4'd4,   // d = c + sigma(a) * b
    LOP_MULC    = 4'd5,   // d = sigma(a) * k
    LOP_MACC    = 4'd6,   // d = c + sigma(a) * k
    LOP_SUBMULC = 4'd7,   // d = (sigma(a) - b) * k
    LOP_ADDC    = 4'd8,   // d = sigma(a) + k
    LOP_NEG     = 4'd9,   // d = -sigma(a)
    LOP_TENSOR0 = 4'd10,  // dst0 = a0 * b0 (d0), dst1 = a1 * b1 (d2); src a0, b0, a1, b1
    LOP_TENSOR1 = 4'd11   // dst0 = a0 * b1 + a1 * b0 (d1)
  } lane_op_e;

  // Base converter operations
  localparam logic [3:0] BconvOpConvert = 4'd0;
  localparam logic [3:0] BconvOpAccumulate = 4'd1;

  // One operand of a micro-op: a scoreboard region and its first scratchpad
  // row. A block operand is one block of BlockCoeffs at its row.
  typedef struct packed {
    logic                valid;
    logic                last_read;
    logic                block;
    logic [RegionW-1:0]  region;
    logic [SpadRowW-1:0] row;
  } operand_t;

  typedef struct packed {
    unit_e                unit;
    logic [3:0]           op;
    logic [PrimeIdxW-1:0] prime;
    logic [LogNW-1:0]     log_n;
    logic [LimbRowW-1:0]  first_row;
    logic [LimbRowW:0]    num_rows;
    operand_t [3:0]       src;
    operand_t [1:0]       dst;
    logic [GaloisW-1:0]   galois;
    logic [CoeffW-1:0]    imm;
    logic [5:0]           count;
    logic [AxiAddrW-1:0]  mem_addr;
  } uop_t;

  // Constants of one prime, as loaded from the context
  typedef struct packed {
    logic [CoeffW-1:0] q;
    logic [MuW-1:0]    mu;
    logic [CoeffW-1:0] psi;
    logic [CoeffW-1:0] psi_inv;
    logic [CoeffW-1:0] n_inv;
  } prime_t;

  // What a unit receives: the micro-op, its prime and its issue tag
  typedef struct packed {
    logic [TagW-1:0] tag;
    prime_t          prime;
    uop_t            uop;
  } issue_t;

  // Error codes of the completion record and the error register
  typedef enum logic [3:0] {
    ERR_NONE      = 4'd0,
    ERR_DESC      = 4'd1,
    ERR_ALIGN     = 4'd2,
    ERR_CAPACITY  = 4'd3,
    ERR_LEVEL     = 4'd4,
    ERR_KEYDIR    = 4'd5,
    ERR_AXI_RD    = 4'd6,
    ERR_AXI_WR    = 4'd7,
    ERR_ABORT     = 4'd8,
    ERR_CANCELLED = 4'd9,
    ERR_INTERNAL  = 4'd10
  } err_e;

  // Descriptor opcodes
  localparam logic [7:0] DescOpConv = 8'h01;
  localparam logic [7:0] DescOpRotSum = 8'h02;
  localparam logic [7:0] DescOpMul = 8'h03;

  // Descriptor fields, bit positions from the byte offsets of the interface document
  localparam int unsigned DescOpcode = 8 * 0;
  localparam int unsigned DescFlags = 8 * 1;
  localparam int unsigned DescReserved0 = 8 * 2;
  localparam int unsigned DescTag = 8 * 4;
  localparam int unsigned DescWsSize = 8 * 24;
  localparam int unsigned DescCtx = 8 * 28;
  localparam int unsigned DescKeydir = 8 * 33;
  localparam int unsigned DescCtIn = 8 * 38;
  localparam int unsigned DescCtOut = 8 * 43;
  localparam int unsigned DescWeight = 8 * 48;
  localparam int unsigned DescCtB = DescWeight;
  localparam int unsigned DescWsAddr = 8 * 53;
  localparam int unsigned DescMask = 8 * 58;
  localparam int unsigned DescReserved2 = 8 * 63;

  // Flag bits
  localparam int unsigned DescFlagIrq = DescFlags + 0;
  localparam int unsigned DescFlagDepthwise = DescFlags + 1;
  localparam int unsigned DescFlagRescale = DescFlags + 2;

  // CONV geometry
  localparam int unsigned DescHeight = 8 * 8;
  localparam int unsigned DescWidth = 8 * 10;
  localparam int unsigned DescChannelsIn = 8 * 12;
  localparam int unsigned DescChannelsOut = 8 * 14;
  localparam int unsigned DescGap = 8 * 16;
  localparam int unsigned DescKernel = 8 * 18;
  localparam int unsigned DescStride = 8 * 19;
  localparam int unsigned DescReserved1 = 8 * 20;

  // ROTSUM geometry
  localparam int unsigned DescRotations = 8 * 8;
  localparam int unsigned DescOutputs = 8 * 10;
  localparam int unsigned DescOutStride = 8 * 12;
  localparam int unsigned DescWStride = 8 * 16;

  // Completion record fields, bit positions from the byte offsets of the interface document
  localparam int unsigned RecTag = 8 * 0;
  localparam int unsigned RecStatus = 8 * 4;
  localparam int unsigned RecLevel = 8 * 5;
  localparam int unsigned RecValid = 8 * 6;
  localparam int unsigned RecReserved0 = 8 * 7;
  localparam int unsigned RecScale = 8 * 8;
  localparam int unsigned RecCycles = 8 * 16;
  localparam int unsigned RecIndex = 8 * 20;
  localparam int unsigned RecReserved1 = 8 * 22;

  // Header fields of memory objects, bit positions within the header beat
  localparam int unsigned CtLogN = 8 * 0;
  localparam int unsigned CtLevel = 8 * 1;
  localparam int unsigned CtScale = 8 * 8;
  localparam int unsigned PtLogN = 8 * 0;
  localparam int unsigned PtQLimbs = 8 * 1;
  localparam int unsigned PtPLimbs = 8 * 2;
  localparam int unsigned PtScale = 8 * 8;
  localparam int unsigned KeyGalois = 8 * 0;
  localparam int unsigned KeyFlags = 8 * 7;
  localparam int unsigned KeyFlagRelin = KeyFlags + 0;
  localparam int unsigned CtxLogN = 8 * 0;
  localparam int unsigned CtxTop = 8 * 1;
  localparam int unsigned CtxSpecial = 8 * 2;
  localparam int unsigned CtxDnum = 8 * 3;
  localparam int unsigned CtxAlpha = 8 * 4;

  // Context entries: a prime a beat, four level constants, and the conversion directory
  localparam int unsigned PrimeQ = 8 * 0;
  localparam int unsigned PrimeMu = 8 * 8;
  localparam int unsigned PrimePsi = 8 * 16;
  localparam int unsigned PrimePsiInv = 8 * 24;
  localparam int unsigned PrimeNInv = 8 * 32;
  localparam int unsigned PrimeLog2Q = 8 * 40;
  localparam int unsigned LevelEntryW = 8 * 32;
  localparam int unsigned LevelWordW = 8 * 8;
  localparam int unsigned ConvEntryW = 8 * 16;
  localparam int unsigned ConvAddr = 8 * 0;
  localparam int unsigned ConvWords = 8 * 8;

  // Key directory entry
  localparam int unsigned KeydirEntryW = 8 * 16;
  localparam int unsigned KeydirGalois = 8 * 0;
  localparam int unsigned KeydirFlags = 8 * 4;
  localparam int unsigned KeydirFlagRelin = KeydirFlags + 0;
  localparam int unsigned KeydirKey = 8 * 8;

  // Events counted by the command unit's performance counters
  typedef struct packed {
    logic                rd_beat;
    logic [NumGates-1:0] clk_en;
    logic [6:0]          awake_banks;
    logic [6:0]          dead_banks;
  } perf_t;

  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned spad_row_bits(input int unsigned banks,
                                                input int unsigned bank_rows);
    return clog2_min1(banks * bank_rows);
  endfunction

endpackage
