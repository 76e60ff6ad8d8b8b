// Steps and types shared by the resident and streamed key-switch builders
package snk_ks_pkg;
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;

  // What the streamed builder decodes from the loop counters for the current step
  typedef struct packed {
    // Predicates of the step
    logic [PrimeIdxW-1:0] prime;
    logic [CountW-1:0] limb;
    logic [PrimeIdxW-1:0] digit_prime;
    logic [CountW-1:0] digit_size;
    logic [CountW-1:0] digit_group;
    logic digit_owned;
    logic digit_last_conversion;
    logic make_digits;
    logic table_last_modup;
    logic table_last_moddown;
    logic final_run;
    logic [CountW-1:0] run_count;
    logic [CountW-1:0] last_keyed_acc;
    logic acc_plain;
    logic [CountW-1:0] group_count;
    logic last_group;
    logic weight_loop;
    logic [CountW-1:0] group_last_keyed;
    logic rotation_owned;
    logic first_rotation;
    logic last_rotation;
    logic last_block;
    logic last_acc;
    logic chain_add;

    // Rows of the current block
    logic [LimbRowW-1:0] block_first_row;
    logic [LimbRowW:0]   block_num_rows;

    // Scratchpad operands
    operand_t source_write;
    operand_t source_read;
    operand_t tmp_write;
    operand_t tmp_read;
    operand_t ntt_out_write;
    operand_t ntt_out_read;
    operand_t scratch_operand;
    operand_t partial_up;
    operand_t partial_down;
    operand_t digit_operand;
    operand_t digit_write;
    operand_t c0_operand;
    operand_t c1_operand;
    operand_t d1_operand;
    operand_t acc_operand;
    operand_t temp_operand;
    operand_t chain_operand;
    operand_t store_operand;
    operand_t key_entry;
    operand_t weight_entry;
    operand_t input_source;
    operand_t copy_source;

    // Workspace limbs and addresses
    logic [WsLimbW-1:0] coef_limb;
    logic [WsLimbW-1:0] accp_limb;
    logic [WsLimbW-1:0] out_limb;
    logic [WsLimbW-1:0] parked_limb;
    logic [AxiAddrW-1:0] out_base;
    logic [AxiAddrW-1:0] out_offset;
    logic [AxiAddrW-1:0] input_base;
    logic input_from_copy;
  } stream_decode_t;

  // Limb times one constant of its prime
  function automatic emit_t scale_step(input emit_t base, input operand_t source,
                                       input operand_t result, input const_sel_e constant);
    emit_t value;
    value = base;
    value.uop.unit = UNIT_LANES;
    value.uop.op = LOP_MULC;
    value.uop.src[0] = source;
    value.uop.dst[0] = result;
    value.sel = constant;
    return value;
  endfunction

  // Forward or inverse transform of one limb
  function automatic emit_t transform_step(input emit_t base, input logic forward,
                                           input operand_t source, input operand_t result,
                                           input operand_t scratch);
    emit_t value;
    value = base;
    value.uop.unit = UNIT_NTT;
    value.uop.op = forward ? NttOpForward : NttOpInverse;
    value.uop.src[0] = source;
    value.uop.dst[0] = result;
    value.uop.dst[1] = scratch;
    return value;
  endfunction

  // One limb out to memory
  function automatic emit_t store_step(input emit_t base, input operand_t source,
                                       input operand_t target, input logic [AxiAddrW-1:0] addr,
                                       input logic [AxiAddrW-1:0] offset);
    emit_t value;
    value = base;
    value.uop.unit = UNIT_DMA_WR;
    value.uop.op = DmaOpStore;
    value.uop.src[0] = source;
    value.uop.dst[0] = target;
    value.uop.mem_addr = addr;
    value.mem_offset = offset;
    return value;
  endfunction

  // ModDown of one Q limb: the transformed special part off the accumulator,
  // times P^-1, or the accumulator alone when no key reached it
  function automatic emit_t moddown_step(input emit_t base, input operand_t accumulator,
                                         input logic plain, input operand_t special_part,
                                         input operand_t result);
    emit_t value;
    value = base;
    value.uop.unit = UNIT_LANES;
    value.uop.src[0] = accumulator;
    if (!plain) begin
      value.uop.op = LOP_SUBMULC;
      value.uop.src[1] = special_part;
    end else begin
      value.uop.op = LOP_MULC;
    end
    value.uop.dst[0] = result;
    value.sel = ConstPInv;
    return value;
  endfunction

endpackage
