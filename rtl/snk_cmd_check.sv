// Descriptor check of the command unit in two stages. The first stage takes
// field facts (powers of two and their logs, reserved bytes, alignment bits)
// from the incoming beat, and the second combines them into one completion
// code, DESC ahead of ALIGN. The payload travels alongside unchanged.
module snk_cmd_check
  import snk_pkg::*;
#(
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned PAYLOAD_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 in_valid,
    input logic [    DescW-1:0] in_desc,
    input logic [PAYLOAD_W-1:0] in_payload,

    output logic                 out_valid,
    output err_e                 out_code,
    output logic [PAYLOAD_W-1:0] out_payload
);

  localparam int unsigned LogW = 5;
  localparam logic [LogW-1:0] MaxLogSlots = LogW'(MAX_LOG_N - 1);
  localparam logic [LogW-1:0] MaxLogGap = LogW'(7);
  localparam logic [15:0] MaxRotations = 16'd64;
  localparam logic [15:0] MaxOutputs = 16'd64;
  localparam int unsigned NumAddrs = 7;

  // Flag bits and the flags each opcode takes
  localparam int unsigned FlagDepthwise = 1;
  localparam logic [7:0] ConvFlags = 8'h03;
  localparam logic [7:0] RotsumFlags = 8'h05;
  localparam logic [7:0] MulFlags = 8'h05;
  localparam int unsigned GeometryBits = 8 * 16;

  localparam int unsigned AddrBits = 40;

  function automatic logic [LogW-1:0] log2_onehot(input logic [15:0] value);
    logic [LogW-1:0] result;
    result = '0;
    for (int unsigned bit_index = 0; bit_index < 16; bit_index++) begin
      if (value[bit_index]) begin
        result = result | LogW'(bit_index);
      end
    end
    return result;
  endfunction

  // Field extraction
  logic [ 7:0] opcode;
  logic [ 7:0] flags;
  logic [15:0] height;
  logic [15:0] width;
  logic [15:0] channels_in;
  logic [15:0] channels_out;
  logic [15:0] gap;
  logic [ 7:0] kernel;
  logic [ 7:0] stride;
  logic [15:0] rotations;
  logic [15:0] outputs;
  logic [ 5:0] out_stride;
  logic [ 5:0] weight_stride;

  assign opcode = in_desc[DescOpcode+:8];
  assign flags = in_desc[DescFlags+:8];
  assign height = in_desc[DescHeight+:16];
  assign width = in_desc[DescWidth+:16];
  assign channels_in = in_desc[DescChannelsIn+:16];
  assign channels_out = in_desc[DescChannelsOut+:16];
  assign gap = in_desc[DescGap+:16];
  assign kernel = in_desc[DescKernel+:8];
  assign stride = in_desc[DescStride+:8];
  assign rotations = in_desc[DescRotations+:16];
  assign outputs = in_desc[DescOutputs+:16];
  assign out_stride = in_desc[DescOutStride+:6];
  assign weight_stride = in_desc[DescWStride+:6];

  // Stage one facts
  typedef struct packed {
    logic            is_conv;
    logic            is_rotsum;
    logic            is_mul;
    logic            conv_flags_bad;
    logic            rotsum_flags_bad;
    logic            mul_flags_bad;
    logic            geometry_set;
    logic            reserved_bad;
    logic            mask_set;
    logic            dims_pow2;
    logic [LogW-1:0] log_height;
    logic [LogW-1:0] log_width;
    logic [LogW-1:0] log_in;
    logic [LogW-1:0] log_out;
    logic [LogW-1:0] log_gap;
    logic            kernel_ok;
    logic            stride_ok;
    logic            log_stride;
    logic            depthwise;
    logic            channels_equal;
    logic            rotations_ok;
    logic            outputs_ok;
    logic            addr_unaligned;
    logic            strides_unaligned;
  } facts_t;

  facts_t facts_d;
  facts_t facts_q;
  logic [NumAddrs-1:0] addr_low_bits;

  always_comb begin
    for (int unsigned index = 0; index < NumAddrs; index++) begin
      addr_low_bits[index] = |in_desc[DescCtx+index*AddrBits+:6];
    end
  end

  always_comb begin
    facts_d.is_conv = opcode == DescOpConv;
    facts_d.is_rotsum = opcode == DescOpRotSum;
    facts_d.is_mul = opcode == DescOpMul;
    facts_d.conv_flags_bad = (flags & ~ConvFlags) != '0;
    facts_d.rotsum_flags_bad = (flags & ~RotsumFlags) != '0;
    facts_d.mul_flags_bad = (flags & ~MulFlags) != '0;
    facts_d.geometry_set = in_desc[DescHeight+:GeometryBits] != '0;
    facts_d.reserved_bad = (in_desc[DescReserved0+:16] != '0) ||
        (in_desc[DescReserved1+:32] != '0) || (in_desc[DescReserved2+:8] != '0);
    facts_d.mask_set = in_desc[DescMask+:AddrBits] != '0;
    facts_d.dims_pow2 = $onehot(height) && $onehot(width) && $onehot(channels_in) &&
        $onehot(channels_out) && $onehot(gap);
    facts_d.log_height = log2_onehot(height);
    facts_d.log_width = log2_onehot(width);
    facts_d.log_in = log2_onehot(channels_in);
    facts_d.log_out = log2_onehot(channels_out);
    facts_d.log_gap = log2_onehot(gap);
    facts_d.kernel_ok = (kernel == 8'd1) || (kernel == 8'd3) || (kernel == 8'd5) ||
        (kernel == 8'd7);
    facts_d.stride_ok = (stride == 8'd1) || (stride == 8'd2);
    facts_d.log_stride = stride == 8'd2;
    facts_d.depthwise = flags[FlagDepthwise];
    facts_d.channels_equal = channels_in == channels_out;
    facts_d.rotations_ok = (rotations != '0) && (rotations <= MaxRotations);
    facts_d.outputs_ok = (outputs != '0) && (outputs <= MaxOutputs);
    facts_d.addr_unaligned = (|addr_low_bits) || (|in_desc[DescWsSize+:6]);
    facts_d.strides_unaligned = (|out_stride) || (|weight_stride);
  end

  logic                 stage_valid;
  logic [PAYLOAD_W-1:0] stage_payload;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      facts_q       <= facts_d;
      stage_payload <= in_payload;
    end
  end

  // Stage two: ranges that need sums of the logs
  logic            conv_bad;
  logic            rotsum_bad;
  logic            mul_bad;
  logic [LogW+1:0] log_in_slots;
  logic [LogW+1:0] log_out_slots;
  logic            align_bad;
  err_e            code;

  assign log_in_slots = (LogW + 2)'(facts_q.log_height) + (LogW + 2)'(facts_q.log_width) +
      (LogW + 2)'(facts_q.log_in);
  assign log_out_slots = (LogW + 2)'(facts_q.log_height) + (LogW + 2)'(facts_q.log_width) +
      (LogW + 2)'(facts_q.log_out) - (LogW + 2)'({facts_q.log_stride, 1'b0});

  always_comb begin
    conv_bad = facts_q.conv_flags_bad || !facts_q.dims_pow2 || !facts_q.kernel_ok ||
        !facts_q.stride_ok;
    if (facts_q.log_height > MaxLogSlots || facts_q.log_width > MaxLogSlots ||
        facts_q.log_in > MaxLogSlots || facts_q.log_out > MaxLogSlots ||
        facts_q.log_gap > MaxLogGap) begin
      conv_bad = 1'b1;
    end
    if (log_in_slots > (LogW + 2)'(MaxLogSlots) || log_out_slots > (LogW + 2)'(MaxLogSlots)) begin
      conv_bad = 1'b1;
    end
    if ((LogW)'(facts_q.log_stride) > facts_q.log_height ||
        (LogW)'(facts_q.log_stride) > facts_q.log_width) begin
      conv_bad = 1'b1;
    end
    if ({facts_q.log_gap, 1'b0} > {1'b0, facts_q.log_in}) begin
      conv_bad = 1'b1;
    end
    if (facts_q.depthwise && !facts_q.channels_equal) begin
      conv_bad = 1'b1;
    end
  end

  assign rotsum_bad = facts_q.rotsum_flags_bad || facts_q.mask_set || !facts_q.rotations_ok ||
      !facts_q.outputs_ok;
  assign mul_bad = facts_q.mul_flags_bad || facts_q.mask_set || facts_q.geometry_set;
  assign align_bad = facts_q.addr_unaligned || (facts_q.is_rotsum && facts_q.strides_unaligned);

  always_comb begin
    code = ERR_NONE;
    if (facts_q.reserved_bad || !(facts_q.is_conv || facts_q.is_rotsum || facts_q.is_mul) ||
        (facts_q.is_conv && conv_bad) || (facts_q.is_rotsum && rotsum_bad) ||
        (facts_q.is_mul && mul_bad)) begin
      code = ERR_DESC;
    end else if (align_bad) begin
      code = ERR_ALIGN;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      out_code    <= code;
      out_payload <= stage_payload;
    end
  end

endmodule
