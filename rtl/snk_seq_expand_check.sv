// Header checks of the setup. As each response beat of the walk arrives we
// check the context and input headers, the key directory entries, the key
// headers and the weight header against the job so far, and give the code of
// the first failed check. The walk ends with that code at the next read
// boundary.
module snk_seq_expand_check
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
#(
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned MAX_LIMBS = DefaultMaxLimbs
) (
    input su_state_e state,
    input logic      rsp_fire,
    input logic      rsp_error,
    input logic      layer,

    // Job shape so far
    input logic [ LogNW-1:0] log_n,
    input logic [CountW-1:0] num_q_top,
    input logic [CountW-1:0] level,
    input logic [CountW-1:0] num_q,
    input logic [CountW-1:0] num_special,
    input logic [CountW-1:0] rotations,
    input logic              rescale,
    input logic              mul,
    input logic              square,
    input logic              after,

    // Context header
    input  logic [7:0] ctx_log_n,
    input  logic [7:0] ctx_special,
    input  logic [7:0] ctx_dnum,
    input  logic [7:0] ctx_alpha,
    input  logic [8:0] ctx_num_q,
    output logic       ctx_bad,

    // Input, key and weight headers
    input logic [ 7:0] ct_log_n,
    input logic [ 7:0] ct_level,
    input logic [31:0] key_header_galois,
    input logic        key_header_relin,
    input logic [ 7:0] weight_log_n,
    input logic [ 7:0] weight_q_limbs,
    input logic [ 7:0] weight_p_limbs,

    // Key directory entry of the beat, and the element of the key being read
    input logic               entry_valid,
    input logic [ CountW-1:0] dir_entry_index,
    input logic [       31:0] dir_galois_raw,
    input logic               dir_relin,
    input logic [GaloisW-1:0] key_galois,

    output err_e next_error
);

  localparam int unsigned MaxSpecial = 32;

  logic ct_bad;

  assign ctx_bad = (ctx_log_n < 8'(LogBlockCoeffs)) || (ctx_log_n > 8'(MAX_LOG_N)) ||
      (ctx_num_q > 9'(MAX_LIMBS)) || (ctx_special == '0) || (ctx_special > 8'(MaxSpecial)) ||
      (ctx_num_q + 9'(ctx_special) > 9'(MaxPrimes)) || (ctx_dnum == '0) ||
      (ctx_dnum > 8'(MaxDigits)) || (16'(ctx_alpha) * 16'(ctx_dnum) < 16'(ctx_num_q)) ||
      ((16'(ctx_alpha) - 16'd1) * 16'(ctx_dnum) >= 16'(ctx_num_q));
  assign ct_bad = (ct_log_n != 8'(log_n)) || (ct_level >= 8'(num_q_top));

  // Checks at read boundaries
  always_comb begin
    next_error = ERR_NONE;
    if (rsp_fire && rsp_error) begin
      next_error = ERR_AXI_RD;
    end else if (state == SuCtxRsp && rsp_fire && ctx_bad) begin
      next_error = ERR_DESC;
    end else if ((state == SuCtRsp || state == SuCtBRsp) && rsp_fire && ct_bad) begin
      next_error = ERR_DESC;
    end else if (state == SuCtRsp && rsp_fire && rescale && !(mul && !square) &&
                 ct_level == '0) begin
      next_error = ERR_LEVEL;
    end else if (state == SuCtBRsp && rsp_fire && rescale && (ct_level == '0 || level == '0)) begin
      next_error = ERR_LEVEL;
    end else if (state == SuCtRsp && rsp_fire && layer && ct_level < 8'd2) begin
      next_error = ERR_LEVEL;
    end else if (state == SuDirRsp && entry_valid && dir_entry_index < rotations &&
                 (!dir_galois_raw[0] || (dir_galois_raw >> (log_n + 1'b1)) != '0 ||
                  dir_relin != mul || (mul && dir_galois_raw != 32'd1))) begin
      next_error = ERR_KEYDIR;
    end else if (state == SuKeyRsp && rsp_fire &&
                 (key_header_galois != 32'(key_galois) || key_header_relin != mul)) begin
      next_error = ERR_KEYDIR;
    end else if (state == SuWeightRsp && rsp_fire && (weight_log_n != 8'(log_n) ||
                                                      weight_q_limbs != 8'(num_q) ||
                                                      weight_p_limbs != (after ? 8'd0 : 8'(num_special)))) begin
      next_error = ERR_DESC;
    end
  end

endmodule
