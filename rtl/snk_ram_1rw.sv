// Single-port RAM wrapper with retention sleep. Read data comes one cycle
// after the access and, for an array of more than 4096 bits, is valid in that
// cycle only. After sleep is released the array is awake again WAKE_CYCLES
// later; it must see no access while awake is low. With SNK_ASAP7_MACROS such
// an array is tiled from the PDK's fakeram7 macros, and smaller arrays stay
// flops.
module snk_ram_1rw #(
    parameter int unsigned WIDTH = 36,
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WAKE_CYCLES = snk_pkg::WakeCycles,
    // Simulation only: read data of a flop array is unknown after its valid cycle
    parameter bit SIM_STRICT_READ = 1'b0,
    localparam int unsigned AddrW = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             sleep,
    output logic             awake,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned WakeW = $clog2(WAKE_CYCLES + 1);
  localparam int unsigned MacroMinBits = 4096;
  localparam bit MacroSized = WIDTH * DEPTH > MacroMinBits;

  // SNK_RAM_STRICT_READ makes every array's simulation model strict, so a
  // requester that relies on a held word fails whatever the array's size
`ifdef SNK_RAM_STRICT_READ
  localparam bit StrictRead = 1'b1;
`else
  localparam bit StrictRead = MacroSized || SIM_STRICT_READ;
`endif

`ifdef SNK_ASAP7_MACROS
  localparam bit UseMacros = MacroSized;

  // Macro catalogue
  localparam int unsigned Kinds = 9;
  localparam int unsigned Kind64x21 = 0;
  localparam int unsigned Kind64x25 = 1;
  localparam int unsigned Kind64x28 = 2;
  localparam int unsigned Kind64x256 = 3;
  localparam int unsigned Kind128x64 = 4;
  localparam int unsigned Kind256x32 = 5;
  localparam int unsigned Kind256x34 = 6;
  localparam int unsigned Kind256x256 = 7;
  localparam int unsigned Kind2048x39 = 8;

  localparam int unsigned KindDepth[Kinds] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned KindWidth[Kinds] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};

  // Outlines from the macros' LEF, in units of 10 nm
  localparam int unsigned KindSizeX[Kinds] = '{551, 1311, 1463, 3325, 1672, 836, 893, 3325, 2033};
  localparam int unsigned KindSizeY[Kinds] = '{1120, 600, 600, 4680, 2160, 4200, 4200, 8400, 16660};

  // The layout keeps a 2 um halo round every macro, so we pick the kind whose
  // tiles take the least area with their halos, not the fewest wasted bits.
  localparam int unsigned HaloUnits = 200;

  function automatic int unsigned pick_kind();
    longint unsigned best_area;
    int unsigned     best;
    best_area = '1;
    best      = 0;
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      int unsigned     rows;
      int unsigned     columns;
      longint unsigned area;
      rows = (DEPTH + KindDepth[kind] - 1) / KindDepth[kind];
      columns = (WIDTH + KindWidth[kind] - 1) / KindWidth[kind];
      area    = 64'(rows) * 64'(columns) * 64'(KindSizeX[kind] + 2 * HaloUnits) *
          64'(KindSizeY[kind] + 2 * HaloUnits);
      if (area < best_area) begin
        best_area = area;
        best      = kind;
      end
    end
    return best;
  endfunction
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Sleep state; a released sleep counts down the wake latency
  logic [WakeW-1:0] wake_count;
  logic             asleep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asleep     <= 1'b0;
      wake_count <= '0;
    end else if (sleep) begin
      asleep     <= 1'b1;
      wake_count <= WakeW'(WAKE_CYCLES);
    end else if (wake_count != '0) begin
      wake_count <= wake_count - 1'b1;
      if (wake_count == WakeW'(1)) begin
        asleep <= 1'b0;
      end
    end
  end

  assign awake = !asleep && !sleep;

  if (!UseMacros) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          read_word <= mem[addr];
        end
      end
    end

`ifdef SYNTHESIS
    assign rdata = read_word;
`else
    // A macro-sized array drives unknown read data from the second cycle after
    // a read, as the macros do, so that a requester which relies on the held
    // word shows up in simulation of every build, not only with the macros.
    logic read_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= en && !we;
      end
    end

    assign rdata = (StrictRead && !read_q) ? 'x : read_word;
`endif
  end

`ifdef SNK_ASAP7_MACROS
  if (UseMacros) begin : g_macros
    localparam int unsigned Kind = pick_kind();
    localparam int unsigned MacroDepth = KindDepth[Kind];
    localparam int unsigned MacroWidth = KindWidth[Kind];
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows <= 1) ? 1 : $clog2(Rows);
    localparam int unsigned WideW = Columns * MacroWidth;

    // Address split and padded write word
    logic [MacroAddrW-1:0]            macro_addr;
    logic [      RowW-1:0]            row;
    logic [     WideW-1:0]            wide_wdata;
    logic [      Rows-1:0][WideW-1:0] row_rdata;

    assign macro_addr = MacroAddrW'(addr);
    assign wide_wdata = WideW'(wdata);

    // Only the row that is read drives rdata in the next cycle. A macro's
    // output is unknown after a cycle without a read, so rdata is valid in the
    // cycle after a read alone.
    if (Rows > 1) begin : g_row_address
      logic [RowW-1:0] read_row_q;

      assign row = addr[AddrW-1:MacroAddrW];

      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row_q <= row;
        end
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign row   = '0;
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    // Retention sleep has no macro pin. The sleep and wake counter above stay
    // in flops, and the power intent maps a sleeping wrapper onto the macro's
    // retention supply, so the macro model itself stays behavioral.
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic select;

      assign select = en && (row == RowW'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wide_wdata[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Kind)
          Kind64x21: begin : g_tile
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Kind64x25: begin : g_tile
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Kind64x28: begin : g_tile
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Kind64x256: begin : g_tile
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Kind128x64: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Kind256x32: begin : g_tile
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Kind256x34: begin : g_tile
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Kind256x256: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          Kind2048x39: begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // An access to an array that is not awake is lost in silicon
  always_ff @(posedge clk) begin
    if (rst_n && en) begin
      assert (awake)
      else $error("snk_ram_1rw: access while not awake");
    end
  end
`endif

endmodule
