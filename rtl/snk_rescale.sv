// Rescale expander. For every output polynomial we take the last limb to
// coefficient form, convert it with rounding to each remaining prime (a
// conversion with one source limb), and finish each limb as (c_j - r_j) times
// q_l^-1, storing it straight away. The setup has already refused a rescale at
// level 0.
module snk_rescale
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Each sub-expander uses only part of the job shape
    /* verilator lint_off UNUSEDSIGNAL */
    input job_cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [SpadRowW-1:0] base_row[NumPools],

    input  logic start,
    output logic done,


    output logic  emit_valid,
    input  logic  emit_ready,
    output emit_t emit
);

  typedef enum logic [2:0] {
    RsIdle,
    RsLoadTable,
    RsCopy,
    RsInverse,
    RsConvert
  } rs_state_e;

  rs_state_e                 state;
  logic      [   CountW-1:0] output_index;
  logic                      poly;
  logic      [   CountW-1:0] limb;
  logic      [          2:0] step;
  logic                      tmp_select;
  logic                      ntt_out_select;
  logic                      tmp_index;
  logic                      ntt_out_index;
  logic                      store_select;
  logic      [ AxiAddrW-1:0] poly_addr;
  logic      [ AxiAddrW-1:0] store_addr;

  logic                      fire;
  logic      [   CountW-1:0] level;
  logic                      last_output;
  logic                      last_limb;
  logic                      last_poly;
  logic      [  WsLimbW-1:0] out_first;
  logic      [ AxiAddrW-1:0] rescaled_poly_bytes;
  logic      [PrimeIdxW-1:0] prime;
  operand_t                  tmp_operand;
  operand_t                  store_operand;
  operand_t                  out_operand;
  logic                      load_step;
  logic                      sub_step;
  logic                      store_step;

  function automatic logic [SpadRowW-1:0] slot_row(input logic [SpadRowW-1:0] base,
                                                   input logic [LogNW-1:0] log_rows,
                                                   input logic [SlotW-1:0] slot);
    return base + (SpadRowW'(slot) << log_rows);
  endfunction

  assign fire = emit_valid && emit_ready;
  assign level = cfg.level;
  assign last_output = (output_index == cfg.outputs - 1'b1);
  assign last_limb = (limb == level - 1'b1);
  assign last_poly = last_output && poly;
  assign out_first = output_limb(output_index, poly, cfg.num_q, '0);
  assign rescaled_poly_bytes = cfg.out_poly_bytes - cfg.limb_bytes;
  assign prime = (state == RsCopy || state == RsInverse) ? PrimeIdxW'(level) : PrimeIdxW'(limb);
  // A streamed call has one temporary and one transform output
  assign tmp_index = tmp_select && !cfg.stream;
  assign ntt_out_index = ntt_out_select && !cfg.stream;
  assign tmp_operand = operand(
      RegTmp + RegionW'(tmp_index),
      slot_row(
          base_row[PoolTmp], cfg.log_slot_rows, SlotW'(tmp_index)
      ),
      1'b0
  );
  assign store_operand = operand(
      RegStore + RegionW'(store_select),
      slot_row(
          base_row[PoolStore], cfg.log_slot_rows, SlotW'(store_select)
      ),
      1'b0
  );

  // Spilled outputs come back one limb at a time through a staging slot
  assign load_step = cfg.spill_out && step == 3'd2;
  assign sub_step = cfg.spill_out ? step == 3'd3 : step == 3'd2;
  assign store_step = cfg.spill_out ? step == 3'd4 : step == 3'd3;
  assign out_operand = cfg.spill_out ?
      operand(RegOut, slot_row(base_row[PoolOut], cfg.log_slot_rows, '0), 1'b1) :
      operand(RegOut,
              slot_row(base_row[PoolOut], cfg.log_slot_rows, SlotW'(out_first + WsLimbW'(limb))),
              last_limb && last_poly);

  // Micro-op of the current step
  always_comb begin
    emit = '0;
    emit.sel = ConstNone;
    emit.idx = prime;
    emit.uop.prime = prime;
    emit.uop.log_n = cfg.log_n;
    emit.uop.num_rows = (LimbRowW + 1)'(1) << cfg.log_slot_rows;
    emit.uop.galois = GaloisW'(1);
    emit_valid = 1'b0;
    case (state)
      RsLoadTable: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_DMA_RD;
        emit.uop.op = DmaOpLoad;
        emit.uop.num_rows = (LimbRowW + 1)'(cfg.table_rows[TableRescale]);
        emit.uop.dst[0] = operand(
          RegRescaleTable,
          slot_row(
            base_row[PoolTable], cfg.log_table_rows, SlotW'(TableRescale)
          ),
          1'b0
        );
        emit.uop.mem_addr = cfg.table_addr[TableRescale];
      end

      RsCopy: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_LANES;
        emit.uop.op = LOP_COPY;
        emit.uop.src[0] = operand(RegOut, slot_row(base_row[PoolOut], cfg.log_slot_rows,
                                                   SlotW'(out_first + WsLimbW'(level))), 1'b0);
        emit.uop.dst[0] = tmp_operand;
        if (cfg.spill_out) begin
          emit.uop.unit = UNIT_DMA_RD;
          emit.uop.op = DmaOpLoad;
          emit.uop.src[0] = operand(RegWsOut, base_row[PoolC0], 1'b0);
          emit.uop.mem_addr = spill_limb_addr(cfg.out_spill_addr, cfg.log_n,
                                              out_first + WsLimbW'(level));
        end
      end

      RsInverse: begin
        emit_valid = 1'b1;
        emit.uop.unit = UNIT_NTT;
        emit.uop.op = NttOpInverse;
        emit.uop.src[0] = tmp_operand;
        emit.uop.src[0].last_read = 1'b1;
        emit.uop.dst[0] =
            operand(RegRcoef, slot_row(base_row[PoolRcoef], cfg.log_slot_rows, '0), 1'b0);
        emit.uop.dst[1] =
            operand(RegScratch, slot_row(base_row[PoolScratch], cfg.log_slot_rows, '0), 1'b1);
      end

      RsConvert: begin
        emit_valid = 1'b1;
        if (step == 3'd0) begin
          emit.uop.unit = UNIT_BCONV;
          emit.uop.op = BconvOpConvert;
          emit.uop.count = 6'd1;
          emit.uop.imm = CoeffW'(1) + (CoeffW'(limb) << 1);
          emit.uop.src[0] =
              operand(RegRcoef, slot_row(base_row[PoolRcoef], cfg.log_slot_rows, '0), last_limb);
          emit.uop.src[1] = operand(
            RegRescaleTable,
            slot_row(
              base_row[PoolTable], cfg.log_table_rows, SlotW'(TableRescale)
            ),
            last_limb && last_poly
          );
          emit.uop.dst[0] = tmp_operand;
        end else if (step == 3'd1) begin
          emit.uop.unit = UNIT_NTT;
          emit.uop.op = NttOpForward;
          emit.uop.src[0] = tmp_operand;
          emit.uop.src[0].last_read = 1'b1;
          emit.uop.dst[0] = operand(
            RegNttOut + RegionW'(ntt_out_index),
            slot_row(
              base_row[PoolNttOut], cfg.log_slot_rows, SlotW'(ntt_out_index)
            ),
            1'b0
          );
          emit.uop.dst[1] =
              operand(RegScratch, slot_row(base_row[PoolScratch], cfg.log_slot_rows, '0), 1'b1);
        end else if (load_step) begin
          emit.uop.unit = UNIT_DMA_RD;
          emit.uop.op = DmaOpLoad;
          emit.uop.src[0] = operand(RegWsOut, base_row[PoolC0], last_limb && last_poly);
          emit.uop.dst[0] = out_operand;
          emit.uop.dst[0].last_read = 1'b0;
          emit.uop.mem_addr = spill_limb_addr(cfg.out_spill_addr, cfg.log_n,
                                              out_first + WsLimbW'(limb));
        end else if (sub_step) begin
          emit.uop.unit = UNIT_LANES;
          emit.uop.op = LOP_SUBMULC;
          emit.uop.src[0] = out_operand;
          emit.uop.src[1] = operand(
            RegNttOut + RegionW'(ntt_out_index),
            slot_row(
              base_row[PoolNttOut], cfg.log_slot_rows, SlotW'(ntt_out_index)
            ),
            1'b1
          );
          emit.uop.dst[0] = store_operand;
          emit.sel = ConstQlInv;
        end else begin
          emit.uop.unit = UNIT_DMA_WR;
          emit.uop.op = DmaOpStore;
          emit.uop.src[0] = store_operand;
          emit.uop.src[0].last_read = 1'b1;
          emit.uop.dst[0] = ws_operand(cfg.ws_out, base_row[PoolC0]);
          emit.uop.mem_addr = store_addr;
        end
      end

      default: emit_valid = 1'b0;
    endcase
  end

  // Loops over outputs, polynomials and limbs
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= RsIdle;
      output_index <= '0;
      poly <= 1'b0;
      limb <= '0;
      step <= '0;
      tmp_select <= 1'b0;
      ntt_out_select <= 1'b0;
      store_select <= 1'b0;
      poly_addr <= '0;
      store_addr <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        RsIdle: begin
          if (start) begin
            output_index <= '0;
            poly <= 1'b0;
            limb <= '0;
            step <= '0;
            poly_addr <= cfg.ct_out_addr + AxiAddrW'(HeaderBytes);
            state <= RsLoadTable;
          end
        end

        RsLoadTable: begin
          if (fire) begin
            state <= RsCopy;
          end
        end

        RsCopy: begin
          if (fire) begin
            state <= RsInverse;
          end
        end

        RsInverse: begin
          if (fire) begin
            tmp_select <= !tmp_select;
            limb <= '0;
            step <= '0;
            store_addr <= poly_addr;
            state <= RsConvert;
          end
        end

        RsConvert: begin
          if (fire) begin
            step <= step + 1'b1;
            if (step == 3'd1) begin
              tmp_select <= !tmp_select;
            end
            if (sub_step) begin
              ntt_out_select <= !ntt_out_select;
            end
            if (store_step) begin
              step <= '0;
              store_select <= !store_select;
              store_addr <= store_addr + cfg.limb_bytes;
              limb <= limb + 1'b1;
              if (last_limb) begin
                poly <= !poly;
                poly_addr <= poly_addr + (poly ? cfg.out_stride - rescaled_poly_bytes :
                    rescaled_poly_bytes);
                state <= RsCopy;
                if (poly) begin
                  output_index <= output_index + 1'b1;
                  if (last_output) begin
                    state <= RsIdle;
                    done  <= 1'b1;
                  end
                end
              end
            end
          end
        end

        default: state <= RsIdle;
      endcase
    end
  end

endmodule
