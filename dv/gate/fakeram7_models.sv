// Simulation models of the PDK's fakeram7 macros for gate-level runs

// Read data is valid only in the cycle after a read, as with the RAM wrapper's
// own model, so a requester that relies on the held word fails here too.
module snk_fakeram7_model #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // An unknown enable or write address spoils every word that it may have
  // written. Skipping the write instead would hide the fault from the run.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if ($isunknown(addr_in)) begin
        foreach (mem[index]) mem[index] <= 'x;
      end else begin
        mem[addr_in] <= 'x;
      end
    end
    rd_out <= (ce_in === 1'b1 && we_in === 1'b0) ? mem[addr_in] : 'x;
  end

endmodule

`define SNK_FAKERAM7(name, width, depth) \
module name ( \
    input  logic                     clk, \
    input  logic                     ce_in, \
    input  logic                     we_in, \
    input  logic [$clog2(depth)-1:0] addr_in, \
    input  logic [        width-1:0] wd_in, \
    output logic [        width-1:0] rd_out \
); \
  snk_fakeram7_model #( \
      .WIDTH(width), \
      .DEPTH(depth) \
  ) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`SNK_FAKERAM7(fakeram7_64x21, 21, 64)
`SNK_FAKERAM7(fakeram7_64x25, 25, 64)
`SNK_FAKERAM7(fakeram7_64x28, 28, 64)
`SNK_FAKERAM7(fakeram7_64x256, 256, 64)
`SNK_FAKERAM7(fakeram7_128x64, 64, 128)
`SNK_FAKERAM7(fakeram7_256x32, 32, 256)
`SNK_FAKERAM7(fakeram7_256x34, 34, 256)
`SNK_FAKERAM7(fakeram7_256x256, 256, 256)
`SNK_FAKERAM7(fakeram7_2048x39, 39, 2048)
