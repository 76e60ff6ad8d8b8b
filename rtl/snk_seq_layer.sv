// Layer walker of the expander. From the CONV descriptor we work out the
// packing geometry once, then hand the expander one call at a time: the kernel
// rotation sum, for each group its channel sum, rescale and placement with the
// add into z, then the replication and the final rescale. Intermediates pass
// through workspace extents, and we answer the setup with the Galois element
// that each directory entry of the current call must hold.
module snk_seq_layer
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
#(
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN
) (
    input logic clk,
    input logic rst_n,

    // Geometry of one job
    input  logic              start,
    input  logic              stop,
    // Tag, flags other than DEPTHWISE, and the addresses of other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ DescW-1:0] desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ LogNW-1:0] log_n,
    input  logic [CountW-1:0] level,
    input  logic [CountW-1:0] num_special,
    output logic              ready,
    output err_e              error,

    // Workspace bytes that the layer's own extents take
    output logic [AxiAddrW-1:0] ws_used,

    // Current call, stepped by advance, and whether it ran streamed
    input  logic       advance,
    input  logic       call_streamed,
    output call_kind_e kind,
    output call_t      call,
    output logic       kernel_call,
    output logic       first_mask_call,

    // Expected Galois element of entry expect_index of the current call
    input  logic               expect_request,
    input  logic [DirIdxW-1:0] expect_index,
    output logic               expect_valid,
    output logic [GaloisW-1:0] expect_galois
);

  localparam int unsigned GeoW = 6;
  localparam int unsigned RotW = 32;

  typedef enum logic [2:0] {
    GeoIdle,
    GeoLogs,
    GeoShape,
    GeoSizes,
    GeoCheck,
    GeoSpace
  } geo_state_e;

  typedef enum logic [2:0] {
    WkKernel,
    WkSum,
    WkRescale,
    WkPlace,
    WkAdd,
    WkReplicate,
    WkFinal,
    WkEnd
  } walk_e;

  // Descriptor fields
  logic [        15:0] height;
  logic [        15:0] width;
  logic [        15:0] channels_in;
  logic [        15:0] channels_out;
  logic [        15:0] gap;
  logic [         7:0] kernel;
  logic [         7:0] stride;
  logic                depthwise;
  logic [        31:0] ws_size;
  logic [AxiAddrW-1:0] ct_in_addr;
  logic [AxiAddrW-1:0] ct_out_addr;
  logic [AxiAddrW-1:0] weight_addr;
  logic [AxiAddrW-1:0] ws_addr;
  logic [AxiAddrW-1:0] mask_addr;

  assign depthwise = desc[DescFlagDepthwise];
  assign height = desc[DescHeight+:16];
  assign width = desc[DescWidth+:16];
  assign channels_in = desc[DescChannelsIn+:16];
  assign channels_out = desc[DescChannelsOut+:16];
  assign gap = desc[DescGap+:16];
  assign kernel = desc[DescKernel+:8];
  assign stride = desc[DescStride+:8];
  assign ws_size = desc[DescWsSize+:32];
  assign ct_in_addr = desc[DescCtIn+:AxiAddrW];
  assign ct_out_addr = desc[DescCtOut+:AxiAddrW];
  assign weight_addr = desc[DescWeight+:AxiAddrW];
  assign ws_addr = desc[DescWsAddr+:AxiAddrW];
  assign mask_addr = desc[DescMask+:AxiAddrW];

  // Log2 of a power of two, and whether it is one
  function automatic logic [GeoW-1:0] log2_of(input logic [15:0] value);
    logic [GeoW-1:0] result;
    result = '0;
    for (int b = 0; b < 16; b++) begin
      if (value[b]) begin
        result = GeoW'(b);
      end
    end
    return result;
  endfunction

  function automatic logic power_of_two(input logic [15:0] value);
    return (value != '0) && ((value & (value - 1'b1)) == '0);
  endfunction

  // Geometry, all in log2 form
  geo_state_e                geo_state;
  logic       [    GeoW-1:0] log_h;
  logic       [    GeoW-1:0] log_w;
  logic       [    GeoW-1:0] log_ci;
  logic       [    GeoW-1:0] log_co;
  logic       [    GeoW-1:0] log_k;
  logic       [    GeoW-1:0] log_s;
  logic       [    GeoW-1:0] log_slots;
  logic       [    GeoW-1:0] log_pitch;
  logic       [    GeoW-1:0] log_block;
  logic       [    GeoW-1:0] log_ti;
  logic       [    GeoW-1:0] log_copies;
  logic       [    GeoW-1:0] log_ko;
  logic       [    GeoW-1:0] log_to;
  logic       [    GeoW-1:0] log_po;
  logic       [    GeoW-1:0] log_groups;
  logic       [    GeoW-1:0] log_m;
  logic       [    GeoW-1:0] sum_steps;
  logic       [         2:0] half;
  logic       [  CountW-1:0] taps;
  logic                      bad_fields;
  logic       [AxiAddrW-1:0] limb_bytes;
  logic       [AxiAddrW-1:0] extent;
  logic       [AxiAddrW-1:0] weight_stride;
  logic       [AxiAddrW-1:0] mask_stride;
  logic       [AxiAddrW-1:0] ws_need;

  assign bad_fields = !power_of_two(
      height
  ) || !power_of_two(
      width
  ) || !power_of_two(
      channels_in
  ) || !power_of_two(
      channels_out
  ) || !power_of_two(
      gap
  ) || (kernel != 8'd1 && kernel != 8'd3 && kernel != 8'd5 && kernel != 8'd7) ||
      (stride != 8'd1 && stride != 8'd2) || (depthwise && channels_in != channels_out);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geo_state <= GeoIdle;
      ready <= 1'b0;
      error <= ERR_NONE;
      log_h <= '0;
      log_w <= '0;
      log_ci <= '0;
      log_co <= '0;
      log_k <= '0;
      log_s <= '0;
      log_slots <= '0;
      log_pitch <= '0;
      log_block <= '0;
      log_ti <= '0;
      log_copies <= '0;
      log_ko <= '0;
      log_to <= '0;
      log_po <= '0;
      log_groups <= '0;
      log_m <= '0;
      sum_steps <= '0;
      half <= '0;
      taps <= '0;
      limb_bytes <= '0;
      extent <= '0;
      weight_stride <= '0;
      mask_stride <= '0;
      ws_need <= '0;
    end else begin
      ready <= 1'b0;
      case (geo_state)
        GeoIdle: begin
          if (start) begin
            error <= ERR_NONE;
            geo_state <= GeoLogs;
          end
        end

        GeoLogs: begin
          log_h <= log2_of(height);
          log_w <= log2_of(width);
          log_ci <= log2_of(channels_in);
          log_co <= log2_of(channels_out);
          log_k <= log2_of(gap);
          log_s <= (stride == 8'd2) ? GeoW'(1) : '0;
          log_slots <= GeoW'(log_n) - GeoW'(1);
          half <= kernel[3:1];
          taps <= CountW'(kernel[3:0] * kernel[3:0]);
          limb_bytes <= AxiAddrW'(9) << (log_n - 1'b1);
          if (bad_fields) begin
            error <= ERR_DESC;
          end
          geo_state <= GeoShape;
        end

        // Input and output must each fit the slots, and the gap must fit the channels
        GeoShape: begin
          log_pitch <= log_k + log_w;
          log_block <= (log_k << 1) + log_h + log_w;
          log_ti <= log_ci - (log_k << 1);
          log_copies <= log_slots - (log_ci + log_h + log_w);
          log_ko <= log_k + log_s;
          extent <= AxiAddrW'(HeaderBytes) + ((AxiAddrW'(level) + 1'b1) * limb_bytes << 1);
          mask_stride <= AxiAddrW'(HeaderBytes) + (AxiAddrW'(level) + AxiAddrW'(num_special)) *
              limb_bytes;
          if ((log_ci + log_h + log_w > log_slots) || (log_k << 1) > log_ci ||
              log_s > log_h || log_s > log_w ||
              (log_h + log_w + log_co > log_slots + (log_s << 1))) begin
            error <= ERR_DESC;
          end
          geo_state <= GeoSizes;
        end

        GeoSizes: begin
          log_to <= (log_co > (log_ko << 1)) ? log_co - (log_ko << 1) : '0;
          if (depthwise) begin
            log_groups <= '0;
            log_m <= log_co;
            sum_steps <= '0;
          end else begin
            log_groups <= (log_co > log_copies) ? log_co - log_copies : '0;
            log_m <= (log_co < log_copies) ? log_co : log_copies;
            sum_steps <= (log_k << 1) + log_ti;
          end
          geo_state <= GeoCheck;
        end

        // Workspace holds the G kernel outputs, the channel sum, one placement and two of z
        GeoCheck: begin
          log_po <= log_slots - log_to - log_block;
          weight_stride <= AxiAddrW'(HeaderBytes) + (AxiAddrW'(level) + 1'b1 +
              (((16'd1 << log_groups) <= 16'(taps)) ? AxiAddrW'(num_special) : '0)) * limb_bytes;
          ws_need <= (extent << log_groups) + (extent << 2);
          if (error == ERR_NONE && (log_groups > GeoW'($clog2(
                  MaxOutputs
              )) || log_m > GeoW'($clog2(
                  MaxRotations
              )))) begin
            error <= ERR_CAPACITY;
          end
          geo_state <= GeoSpace;
        end

        GeoSpace: begin
          if (error == ERR_NONE && ws_need > AxiAddrW'(ws_size)) begin
            error <= ERR_CAPACITY;
          end
          geo_state <= GeoIdle;
          ready <= 1'b1;
        end

        default: geo_state <= GeoIdle;
      endcase

      // A stopped job leaves no geometry walk or late ready for the next job to meet
      if (stop) begin
        geo_state <= GeoIdle;
        ready <= 1'b0;
      end
    end
  end

  assign ws_used = ws_need;

  // Call sequence
  walk_e                walk;
  logic  [        15:0] group;
  logic  [    GeoW-1:0] step;
  logic                 z_select;
  logic                 sum_select;
  logic  [ RegionW-1:0] sum_region;
  logic  [ RegionW-1:0] sum_other;
  logic  [        15:0] dir_base;
  logic  [AxiAddrW-1:0] kernel_out_addr;
  logic  [AxiAddrW-1:0] group_mask_addr;
  logic  [AxiAddrW-1:0] sum_addr;
  logic  [AxiAddrW-1:0] placed_addr;
  logic  [AxiAddrW-1:0] z_addr          [2];
  logic                 last_group;
  logic                 last_step;
  logic  [        15:0] groups;

  assign groups = 16'd1 << log_groups;
  assign last_group = (group == groups - 1'b1);
  assign sum_addr = ws_addr + (extent << log_groups);
  assign placed_addr = sum_addr + extent;
  assign z_addr[0] = placed_addr + extent;
  assign z_addr[1] = z_addr[0] + extent;

  function automatic ws_ref_t ws_ref(input logic [RegionW-1:0] region, input logic last_read);
    ws_ref_t value;
    value.valid = 1'b1;
    value.last_read = last_read;
    value.region = region;
    return value;
  endfunction

  // The channel-sum extent has two regions, and sum_select names the one of
  // its current value. A streamed sum in place stores under the other one, so
  // its loads of limb j + 1 wait only for the stores of the call before.
  assign sum_region = sum_select ? RegWsSumNext : RegWsSum;
  assign sum_other  = sum_select ? RegWsSum : RegWsSumNext;

  always_comb begin
    call = '0;
    kind = CallRotSum;
    kernel_call = 1'b0;
    first_mask_call = 1'b0;
    last_step = 1'b0;
    call.outputs = CountW'(1);
    call.unit_weight = 1'b1;
    call.dir_base = dir_base;
    call.out_stride = extent;
    call.level = level;
    case (walk)
      WkKernel: begin
        kernel_call = 1'b1;
        call.rotations = taps;
        call.outputs = CountW'(groups);
        call.unit_weight = 1'b0;
        call.ct_in_addr = ct_in_addr;
        call.ct_out_addr = ws_addr;
        call.weight_addr = weight_addr;
        call.weight_stride = weight_stride;
        call.ws_out = ws_ref(RegWsKernel, 1'b0);
        call.ws_out_streamed = call.ws_out;
      end

      // The kernel outputs share one region, which dies at the last group
      WkSum: begin
        last_step = (step == sum_steps - 1'b1);
        call.rotations = CountW'(2);
        call.rescale = last_step;
        call.ct_in_addr = (step == '0) ? kernel_out_addr : sum_addr;
        call.ct_out_addr = sum_addr;
        call.ws_in = (step == '0) ? ws_ref(RegWsKernel, last_group) : ws_ref(sum_region, 1'b1);
        call.ws_out = ws_ref(sum_region, 1'b0);
        call.ws_out_streamed = (step == '0) ? call.ws_out : ws_ref(sum_other, 1'b0);
      end

      WkRescale: begin
        call.rotations = CountW'(1);
        call.identity = 1'b1;
        call.rescale = 1'b1;
        call.ct_in_addr = kernel_out_addr;
        call.ct_out_addr = sum_addr;
        call.ws_in = ws_ref(RegWsKernel, last_group);
        call.ws_out = ws_ref(sum_region, 1'b0);
        call.ws_out_streamed = call.ws_out;
      end

      WkPlace: begin
        first_mask_call = (group == '0);
        call.rotations = CountW'(16'd1 << log_m);
        call.level = level - 1'b1;
        call.unit_weight = 1'b0;
        call.ct_in_addr = sum_addr;
        call.ct_out_addr = (group == '0) ? z_addr[z_select] : placed_addr;
        call.weight_addr = group_mask_addr;
        call.weight_stride = mask_stride;
        call.ws_in = ws_ref(sum_region, 1'b1);
        call.ws_out = (group == '0) ? ws_ref(RegWsLayer + RegionW'(z_select), 1'b0) :
            ws_ref(RegWsPlaced, 1'b0);
        call.ws_out_streamed = call.ws_out;
      end

      // The add takes z as input, the placement as weight, and writes the other z
      WkAdd: begin
        kind = CallAdd;
        call.level = level - 1'b1;
        call.ct_in_addr = z_addr[z_select];
        call.weight_addr = placed_addr;
        call.ct_out_addr = z_addr[!z_select];
        call.ws_in = ws_ref(RegWsLayer + RegionW'(z_select), 1'b1);
        call.ws_out = ws_ref(RegWsLayer + RegionW'(!z_select), 1'b0);
      end

      WkReplicate: begin
        last_step = (step == log_po - 1'b1);
        call.rotations = CountW'(2);
        call.level = level - 1'b1;
        call.rescale = last_step;
        call.ct_in_addr = z_addr[z_select];
        call.ct_out_addr = last_step ? ct_out_addr : z_addr[!z_select];
        call.ws_in = ws_ref(RegWsLayer + RegionW'(z_select), 1'b1);
        call.ws_out = last_step ? '0 : ws_ref(RegWsLayer + RegionW'(!z_select), 1'b0);
        call.ws_out_streamed = call.ws_out;
      end

      WkFinal: begin
        call.rotations = CountW'(1);
        call.level = level - 1'b1;
        call.identity = 1'b1;
        call.rescale = 1'b1;
        call.ct_in_addr = z_addr[z_select];
        call.ct_out_addr = ct_out_addr;
        call.ws_in = ws_ref(RegWsLayer + RegionW'(z_select), 1'b1);
      end

      default: kind = CallEnd;
    endcase
  end

  // Next call after each one completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk <= WkEnd;
      group <= '0;
      step <= '0;
      z_select <= 1'b0;
      sum_select <= 1'b0;
      dir_base <= '0;
      kernel_out_addr <= '0;
      group_mask_addr <= '0;
    end else if (ready) begin
      walk <= WkKernel;
      group <= '0;
      step <= '0;
      z_select <= 1'b0;
      sum_select <= 1'b0;
      dir_base <= '0;
      kernel_out_addr <= ws_addr;
      group_mask_addr <= mask_addr;
    end else if (advance) begin
      if (!call.identity && kind == CallRotSum) begin
        dir_base <= dir_base + 16'(call.rotations);
      end
      case (walk)
        WkKernel: begin
          step <= '0;
          walk <= (sum_steps != '0) ? WkSum : WkRescale;
        end

        WkSum: begin
          step <= step + 1'b1;
          if (step != '0 && call_streamed) begin
            sum_select <= !sum_select;
          end
          if (last_step) begin
            step <= '0;
            walk <= WkPlace;
          end
        end

        WkRescale: walk <= WkPlace;

        WkPlace: begin
          group_mask_addr <= group_mask_addr + (mask_stride << log_m);
          if (group == '0) begin
            walk <= last_group ? ((log_po != '0) ? WkReplicate : WkFinal) :
                ((sum_steps != '0) ? WkSum : WkRescale);
            group <= group + 1'b1;
            kernel_out_addr <= kernel_out_addr + extent;
          end else begin
            walk <= WkAdd;
          end
        end

        WkAdd: begin
          z_select <= !z_select;
          group <= group + 1'b1;
          kernel_out_addr <= kernel_out_addr + extent;
          walk <= last_group ? ((log_po != '0) ? WkReplicate : WkFinal) :
              ((sum_steps != '0) ? WkSum : WkRescale);
        end

        WkReplicate: begin
          step <= step + 1'b1;
          z_select <= !z_select;
          if (last_step) begin
            walk <= WkEnd;
          end
        end

        WkFinal: walk <= WkEnd;

        default: walk <= WkEnd;
      endcase
    end
  end

  // Rotation of the entry asked for
  logic signed [RotW-1:0] rotation;
  logic        [RotW-1:0] slot_mask;
  logic        [     2:0] tap_row;
  logic        [     2:0] tap_column;
  logic        [    15:0] channel;
  logic        [RotW-1:0] source;
  logic        [RotW-1:0] target;
  logic        [  GeoW:0] sum_shift;

  assign slot_mask = (RotW'(1) << log_slots) - 1'b1;

  // Slot of element (0, 0, c) in a packing with gap 2^lg
  function automatic logic [RotW-1:0] channel_slot(input logic [15:0] c, input logic [GeoW-1:0] lg,
                                                   input logic [GeoW-1:0] lpitch,
                                                   input logic [GeoW-1:0] lblock);
    logic [15:0] offset;
    logic [15:0] column_mask;
    offset = c & ((16'd1 << (lg << 1)) - 16'd1);
    column_mask = (16'd1 << lg) - 16'd1;
    return (RotW'(c >> (lg << 1)) << lblock) + (RotW'(offset >> lg) << lpitch) +
        RotW'(offset & column_mask);
  endfunction

  always_comb begin
    rotation = '0;
    channel  = (group << log_m) | 16'(expect_index);
    source   = '0;
    target   = channel_slot(channel, log_ko, log_pitch, log_block);
    if (step < (log_k)) begin
      sum_shift = {1'b0, step};
    end else if (step < (log_k << 1)) begin
      sum_shift = {1'b0, step - log_k + log_pitch};
    end else begin
      sum_shift = {1'b0, step - (log_k << 1) + log_block};
    end
    case (walk)
      WkKernel: begin
        rotation = ((RotW'(signed'({1'b0, tap_row}) - signed'({1'b0, half})) <<< log_pitch) +
            RotW'(signed'({1'b0, tap_column}) - signed'({1'b0, half}))) <<< log_k;
      end
      WkSum:   rotation = (expect_index == '0) ? '0 : signed'(RotW'(1) << sum_shift);
      WkPlace: begin
        source = depthwise ? channel_slot(channel, log_k, log_pitch, log_block) :
            (RotW'(expect_index) << (log_ti + log_block));
        rotation = signed'(source - target);
      end
      WkReplicate: begin
        rotation = (expect_index == '0) ? '0 : signed'(RotW'(1) << (step + log_to + log_block));
      end
      default: rotation = '0;
    endcase
  end

  // 5^rotation mod 2N by square and multiply, one bit a cycle from the top
  localparam int unsigned PowerBits = MAX_LOG_N;

  typedef enum logic [1:0] {
    PowIdle,
    PowRun,
    PowDone
  } pow_state_e;

  pow_state_e               pow_state;
  logic       [       15:0] exponent;
  logic       [GaloisW-1:0] power;
  logic       [        3:0] bit_index;
  logic       [GaloisW-1:0] galois_mask;
  logic       [GaloisW-1:0] squared;
  logic       [GaloisW-1:0] next_power;

  assign galois_mask = (GaloisW'(1) << (log_n + 1'b1)) - 1'b1;
  assign squared = GaloisW'(power * power) & galois_mask;
  assign next_power = exponent[bit_index] ? (GaloisW'((squared << 2) + squared) & galois_mask) :
      squared;
  assign expect_valid = (pow_state == PowDone);
  assign expect_galois = power;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pow_state <= PowIdle;
      exponent <= '0;
      power <= '0;
      bit_index <= '0;
      tap_row <= '0;
      tap_column <= '0;
    end else begin
      case (pow_state)
        PowIdle: begin
          if (expect_request) begin
            exponent <= 16'(RotW'(rotation) & slot_mask);
            power <= GaloisW'(1);
            bit_index <= 4'(PowerBits - 1);
            pow_state <= PowRun;
          end
        end

        PowRun: begin
          power <= next_power;
          bit_index <= bit_index - 1'b1;
          if (bit_index == '0) begin
            pow_state <= PowDone;
          end
        end

        // Kernel taps step in directory order
        PowDone: begin
          pow_state  <= PowIdle;
          tap_column <= tap_column + 1'b1;
          if (tap_column == half << 1) begin
            tap_column <= '0;
            tap_row <= tap_row + 1'b1;
          end
        end

        default: pow_state <= PowIdle;
      endcase
      if (advance || ready) begin
        tap_row <= '0;
        tap_column <= '0;
      end
    end
  end

endmodule
