// Byte ranges of a call's outputs against its input. We compare one output a
// cycle with the input ciphertext, both of the input's size, and note whether
// any output meets the input and whether any meets it at another address. The
// scan runs beside the plan walk, so only a streamed call ever waits for it.
module snk_seq_overlap
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                start,
    input logic                stop,
    input logic [AxiAddrW-1:0] in_addr,
    input logic [AxiAddrW-1:0] out_addr,
    input logic [AxiAddrW-1:0] out_stride,
    input logic [AxiAddrW-1:0] poly_bytes,
    input logic [  CountW-1:0] outputs,

    output logic done,
    output logic meets,
    output logic meets_elsewhere
);

  logic                busy;
  logic [  CountW-1:0] index;
  logic [AxiAddrW-1:0] address;
  logic [AxiAddrW-1:0] span;
  logic                hit;

  assign span = AxiAddrW'(HeaderBytes) + (poly_bytes << 1);
  assign hit  = (address < in_addr + span) && (in_addr < address + span);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      index <= '0;
      address <= '0;
      meets <= 1'b0;
      meets_elsewhere <= 1'b0;
    end else begin
      if (start) begin
        busy <= 1'b1;
        done <= 1'b0;
        index <= '0;
        address <= out_addr;
        meets <= 1'b0;
        meets_elsewhere <= 1'b0;
      end else if (stop) begin
        busy <= 1'b0;
      end else if (busy) begin
        index   <= index + 1'b1;
        address <= address + out_stride;
        if (hit) begin
          meets <= 1'b1;
        end
        if (hit && address != in_addr) begin
          meets_elsewhere <= 1'b1;
        end
        if (index == outputs - 1'b1) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

endmodule
