// Adds one placement result into z, limb by limb through the workspace
module snk_seq_layer_add
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Each sub-expander uses only part of the job shape
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t                cfg,
    input call_t                   call,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [SpadRowW-1:0] base_row[NumPools],

    input  logic start,
    output logic done,

    output logic  emit_valid,
    input  logic  emit_ready,
    output emit_t emit
);

  logic                    busy;
  logic     [         1:0] step;
  logic                    poly;
  logic     [  CountW-1:0] limb;
  logic                    store_select;
  logic     [AxiAddrW-1:0] offset;
  logic                    fire;
  logic                    last;
  operand_t                z_operand;
  operand_t                placed_operand;
  operand_t                store_operand;
  ws_ref_t                 z_in;
  ws_ref_t                 placed_in;

  function automatic logic [SpadRowW-1:0] slot_row(input logic [SpadRowW-1:0] base,
                                                   input logic [LogNW-1:0] log_rows,
                                                   input logic [SlotW-1:0] slot);
    return base + (SpadRowW'(slot) << log_rows);
  endfunction

  assign fire = emit_valid && emit_ready;
  assign last = poly && (limb == cfg.num_q - 1'b1);
  assign z_operand = operand(RegTmp, slot_row(base_row[PoolTmp], cfg.log_slot_rows, '0), 1'b0);
  assign placed_operand = operand(
      RegTmp + 1'b1, slot_row(base_row[PoolTmp], cfg.log_slot_rows, SlotW'(1)), 1'b0
  );
  assign store_operand = operand(
      RegStore + RegionW'(store_select),
      slot_row(
          base_row[PoolStore], cfg.log_slot_rows, SlotW'(store_select)
      ),
      1'b0
  );

  // Both inputs die with their last limb
  always_comb begin
    z_in = call.ws_in;
    z_in.last_read = call.ws_in.last_read && last;
    placed_in.valid = 1'b1;
    placed_in.region = RegWsPlaced;
    placed_in.last_read = last;
  end

  // Load z, load the placement, add, store. Each address goes out as the
  // call's base and the limb offset, and the emit stage adds the two, since
  // the layer walker forms the bases from its own state.
  always_comb begin
    emit = '0;
    emit.sel = ConstNone;
    emit.idx = PrimeIdxW'(limb);
    emit.uop.prime = PrimeIdxW'(limb);
    emit.uop.log_n = cfg.log_n;
    emit.uop.num_rows = (LimbRowW + 1)'(1) << cfg.log_slot_rows;
    emit.uop.galois = GaloisW'(1);
    emit_valid = busy;
    case (step)
      2'd0: begin
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.uop.src[0] = ws_operand(z_in, base_row[PoolC0]);
        emit.uop.dst[0] = z_operand;
        emit.uop.mem_addr = call.ct_in_addr;
        emit.mem_offset = offset;
      end
      2'd1: begin
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.uop.src[0] = ws_operand(placed_in, base_row[PoolC0]);
        emit.uop.dst[0] = placed_operand;
        emit.uop.mem_addr = call.weight_addr;
        emit.mem_offset = offset;
      end
      2'd2: begin
        emit.uop.unit = UNIT_LANES;
        emit.uop.op = LOP_ADD;
        emit.uop.src[0] = z_operand;
        emit.uop.src[0].last_read = 1'b1;
        emit.uop.src[1] = placed_operand;
        emit.uop.src[1].last_read = 1'b1;
        emit.uop.dst[0] = store_operand;
      end
      default: begin
        emit.uop.unit = UNIT_DMA_WR;
        emit.uop.op = DmaOpStore;
        emit.uop.src[0] = store_operand;
        emit.uop.src[0].last_read = 1'b1;
        emit.uop.dst[0] = ws_operand(call.ws_out, base_row[PoolC0]);
        emit.uop.mem_addr = call.ct_out_addr;
        emit.mem_offset = offset;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy <= 1'b0;
      step <= '0;
      poly <= 1'b0;
      limb <= '0;
      store_select <= 1'b0;
      offset <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (!busy) begin
        if (start) begin
          busy   <= 1'b1;
          step   <= '0;
          poly   <= 1'b0;
          limb   <= '0;
          offset <= AxiAddrW'(HeaderBytes);
        end
      end else if (fire) begin
        step <= step + 1'b1;
        if (step == 2'd3) begin
          store_select <= !store_select;
          offset <= offset + cfg.limb_bytes;
          limb <= limb + 1'b1;
          if (limb == cfg.num_q - 1'b1) begin
            limb <= '0;
            poly <= 1'b1;
            if (poly) begin
              busy <= 1'b0;
              done <= 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
