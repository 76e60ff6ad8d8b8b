// AXI4-Lite host for the engine's register port
module snk_axil_host
  import snk_tb_pkg::*;
#(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    output logic              awvalid,
    input  logic              awready,
    output logic [ADDR_W-1:0] awaddr,
    output logic [       2:0] awprot,
    output logic              wvalid,
    input  logic              wready,
    output logic [DATA_W-1:0] wdata,
    output logic [DATA_W/8-1:0] wstrb,
    input  logic              bvalid,
    output logic              bready,
    input  logic [       1:0] bresp,
    output logic              arvalid,
    input  logic              arready,
    output logic [ADDR_W-1:0] araddr,
    output logic [       2:0] arprot,
    input  logic              rvalid,
    output logic              rready,
    input  logic [DATA_W-1:0] rdata,
    input  logic [       1:0] rresp
);

  import "DPI-C" function int snk_tb_reg_offset(input string name);
  import "DPI-C" function int snk_tb_reg_field(input string name, output int unsigned shift,
                                               output int unsigned width);

  localparam logic [1:0] RespOkay = 2'b00;

  // Knobs
  int unsigned max_delay = 3;
  int unsigned early_ready = 50;
  int unsigned ready_hold = 0;

  // Statistics
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned accepted_in_reset = 0;

  snk_rand random_source = new(32'h2545_f491);
  bit in_use = 0;

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    awprot = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    arprot = '0;
  end

  function automatic void seed(input int unsigned value);
    random_source = new(value ^ 32'h2545_f491);
  endfunction

  // Every access runs in one method of this class. A module task or function is copied into
  // each of its callers by Verilator, which made the host's tasks, called a few hundred times
  // by the tests, about a fifth of the top-level builds' C++.
  class snk_axil_access;

    // Register map from the software header
    function int unsigned offset(input string name);
      int value = snk_tb_reg_offset(name);
      if (value < 0) begin
        fail("axil_host", $sformatf("register %s is not in the register header", name));
        return 0;
      end
      return value;
    endfunction

    function int unsigned field(input string name, input int unsigned value);
      int unsigned shift;
      int unsigned width;
      if (snk_tb_reg_field(name, shift, width) < 0) begin
        fail("axil_host", $sformatf("field %s is not in the register header", name));
        return 0;
      end
      return (value >> shift) & ((width >= 32) ? 32'hffff_ffff : ((32'd1 << width) - 1));
    endfunction

    function int unsigned field_value(input string name, input int unsigned value);
      int unsigned shift;
      int unsigned width;
      if (snk_tb_reg_field(name, shift, width) < 0) begin
        fail("axil_host", $sformatf("field %s is not in the register header", name));
        return 0;
      end
      return (value & ((width >= 32) ? 32'hffff_ffff : ((32'd1 << width) - 1))) << shift;
    endfunction

    task acquire();
      while (in_use) @(posedge clk);
      in_use = 1;
    endtask

    // Address and data phases in either order
    task write_strobe(input int unsigned addr, input int unsigned data, input logic [DATA_W/8-1:0] strobe,
                      output logic [1:0] resp);
      int unsigned address_delay = random_source.range(0, max_delay);
      int unsigned data_delay = random_source.range(0, max_delay);
      int unsigned ready_delay = ready_hold + random_source.range(0, max_delay);
      bit ready_first = (ready_hold == 0) && random_source.chance(early_ready);

      acquire();
      fork
        begin
          repeat (address_delay) @(posedge clk);
          awvalid <= 1'b1;
          awaddr <= addr[ADDR_W-1:0];
          awprot <= 3'b000;
          do @(posedge clk); while (!(awready === 1'b1 && awvalid === 1'b1));
          awvalid <= 1'b0;
        end
        begin
          repeat (data_delay) @(posedge clk);
          wvalid <= 1'b1;
          wdata <= data;
          wstrb <= strobe;
          do @(posedge clk); while (!(wready === 1'b1 && wvalid === 1'b1));
          wvalid <= 1'b0;
        end
      join

      bready <= ready_first;
      forever begin
        if (bvalid === 1'b1 && bready === 1'b1) break;
        if (bvalid === 1'b1) begin
          if (ready_delay == 0) bready <= 1'b1;
          else ready_delay--;
        end
        @(posedge clk);
      end
      resp = bresp;
      bready <= 1'b0;
      writes++;
      in_use = 0;
    endtask

    task read(input int unsigned addr, output int unsigned data, output logic [1:0] resp);
      int unsigned address_delay = random_source.range(0, max_delay);
      int unsigned ready_delay = ready_hold + random_source.range(0, max_delay);
      bit ready_first = (ready_hold == 0) && random_source.chance(early_ready);

      acquire();
      repeat (address_delay) @(posedge clk);
      arvalid <= 1'b1;
      araddr <= addr[ADDR_W-1:0];
      arprot <= 3'b000;
      do @(posedge clk); while (!(arready === 1'b1 && arvalid === 1'b1));
      arvalid <= 1'b0;

      rready <= ready_first;
      forever begin
        if (rvalid === 1'b1 && rready === 1'b1) break;
        if (rvalid === 1'b1) begin
          if (ready_delay == 0) rready <= 1'b1;
          else ready_delay--;
        end
        @(posedge clk);
      end
      data = rdata;
      resp = rresp;
      rready <= 1'b0;
      reads++;
      in_use = 0;
    endtask

    // One channel at a time from the next clock edge, for tests that hold a phase back or probe
    // the port between edges. Nothing else may drive the host meanwhile.
    task drive_write_address(input bit valid, input int unsigned addr);
      awvalid <= valid;
      awaddr <= addr[ADDR_W-1:0];
      awprot <= 3'b000;
    endtask

    task drive_write_data(input bit valid, input int unsigned data, input logic [DATA_W/8-1:0] strobe);
      wvalid <= valid;
      wdata <= data;
      wstrb <= strobe;
    endtask

    task drive_read_address(input bit valid, input int unsigned addr);
      arvalid <= valid;
      araddr <= addr[ADDR_W-1:0];
      arprot <= 3'b000;
    endtask

    task drive_bready(input bit ready);
      bready <= ready;
    endtask

    task drive_rready(input bit ready);
      rready <= ready;
    endtask

    // Named register access, OKAY expected
    task write_reg(input string name, input int unsigned data);
      logic [1:0] resp;
      write_strobe(offset(name), data, '1, resp);
      if (resp !== RespOkay)
        fail("axil_host", $sformatf("write of %h to %s answered %b", data, name, resp));
    endtask

    task read_reg(input string name, output int unsigned data);
      logic [1:0] resp;
      read(offset(name), data, resp);
      if (resp !== RespOkay) fail("axil_host", $sformatf("read of %s answered %b", name, resp));
    endtask

    task expect_reg(input string name, input int unsigned mask, input int unsigned expected);
      int unsigned data;
      read_reg(name, data);
      if ((data & mask) !== (expected & mask))
        fail("axil_host", $sformatf("%s reads %h, expected %h under mask %h", name, data, expected, mask));
    endtask

  endclass

  snk_axil_access access = new();

  // The driver's interface: each a single call of the method above
  function automatic int unsigned offset(input string name);
    return access.offset(name);
  endfunction

  function automatic int unsigned field(input string name, input int unsigned value);
    return access.field(name, value);
  endfunction

  function automatic int unsigned field_value(input string name, input int unsigned value);
    return access.field_value(name, value);
  endfunction

  task automatic acquire();
    access.acquire();
  endtask

  task automatic write(input int unsigned addr, input int unsigned data, output logic [1:0] resp);
    access.write_strobe(addr, data, '1, resp);
  endtask

  task automatic write_strobe(input int unsigned addr, input int unsigned data,
                              input logic [DATA_W/8-1:0] strobe, output logic [1:0] resp);
    access.write_strobe(addr, data, strobe, resp);
  endtask

  task automatic read(input int unsigned addr, output int unsigned data, output logic [1:0] resp);
    access.read(addr, data, resp);
  endtask

  task automatic write_reg(input string name, input int unsigned data);
    access.write_reg(name, data);
  endtask

  task automatic drive_write_address(input bit valid, input int unsigned addr);
    access.drive_write_address(valid, addr);
  endtask

  task automatic drive_write_data(input bit valid, input int unsigned data, input logic [DATA_W/8-1:0] strobe);
    access.drive_write_data(valid, data, strobe);
  endtask

  task automatic drive_read_address(input bit valid, input int unsigned addr);
    access.drive_read_address(valid, addr);
  endtask

  task automatic drive_bready(input bit ready);
    access.drive_bready(ready);
  endtask

  task automatic drive_rready(input bit ready);
    access.drive_rready(ready);
  endtask

  task automatic read_reg(input string name, output int unsigned data);
    access.read_reg(name, data);
  endtask

  task automatic expect_reg(input string name, input int unsigned mask, input int unsigned expected);
    access.expect_reg(name, mask, expected);
  endtask

  // Subordinate checks: responses held until taken, nothing accepted in reset
  bit b_hold = 0;
  bit r_hold = 0;
  logic [1:0] b_held;
  logic [DATA_W+1:0] r_held;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if ((awvalid && awready === 1'b1) || (wvalid && wready === 1'b1) || (arvalid && arready === 1'b1)) begin
        accepted_in_reset++;
        fail("axil_host", "register port accepted a transfer while in reset");
      end
      b_hold = 0;
      r_hold = 0;
    end else begin
      if (b_hold && (bvalid !== 1'b1 || bresp !== b_held))
        fail("axil_host", "BVALID dropped or BRESP changed before BREADY");
      if (r_hold && (rvalid !== 1'b1 || {rdata, rresp} !== r_held))
        fail("axil_host", "RVALID dropped or read data changed before RREADY");
      b_hold = (bvalid === 1'b1) && !bready;
      r_hold = (rvalid === 1'b1) && !rready;
      b_held = bresp;
      r_held = {rdata, rresp};
    end
  end

endmodule
