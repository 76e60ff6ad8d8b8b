// Layer walker that is held in reset for its first cycle, with its outputs
// masked in that cycle, so that both copies start from their reset values
module m59_layer
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                start,
    input  logic                stop,
    input  logic [   DescW-1:0] desc,
    input  logic [   LogNW-1:0] log_n,
    input  logic [  CountW-1:0] level,
    input  logic [  CountW-1:0] num_special,
    output logic                ready,
    output err_e                error,
    output logic [AxiAddrW-1:0] ws_used,

    input  logic       advance,
    input  logic       call_streamed,
    output call_kind_e kind,
    output call_t      call,
    output logic       kernel_call,
    output logic       first_mask_call,

    input  logic               expect_request,
    input  logic [DirIdxW-1:0] expect_index,
    output logic               expect_valid,
    output logic [GaloisW-1:0] expect_galois
);

  logic                started;
  logic                layer_ready;
  err_e                layer_error;
  logic [AxiAddrW-1:0] layer_ws_used;
  call_kind_e          layer_kind;
  call_t               layer_call;
  logic                layer_kernel_call;
  logic                layer_first_mask_call;
  logic                layer_expect_valid;
  logic [GaloisW-1:0]  layer_expect_galois;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  snk_seq_layer u_layer (
      .clk            (clk),
      .rst_n          (rst_n && started),
      .start          (start),
      .stop           (stop),
      .desc           (desc),
      .log_n          (log_n),
      .level          (level),
      .num_special    (num_special),
      .ready          (layer_ready),
      .error          (layer_error),
      .ws_used        (layer_ws_used),
      .advance        (advance),
      .call_streamed  (call_streamed),
      .kind           (layer_kind),
      .call           (layer_call),
      .kernel_call    (layer_kernel_call),
      .first_mask_call(layer_first_mask_call),
      .expect_request (expect_request),
      .expect_index   (expect_index),
      .expect_valid   (layer_expect_valid),
      .expect_galois  (layer_expect_galois)
  );

  assign ready = started && layer_ready;
  assign error = started ? layer_error : ERR_NONE;
  assign ws_used = started ? layer_ws_used : '0;
  assign kind = started ? layer_kind : call_kind_e'('0);
  assign call = started ? layer_call : '0;
  assign kernel_call = started && layer_kernel_call;
  assign first_mask_call = started && layer_first_mask_call;
  assign expect_valid = started && layer_expect_valid;
  assign expect_galois = started ? layer_expect_galois : '0;

endmodule
