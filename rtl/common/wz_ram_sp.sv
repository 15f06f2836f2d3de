// =============================================================================
// wz_ram_sp.sv : Single-port RAM wrapper
// =============================================================================

module wz_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ram_en,
    input  logic                     ram_write,
    input  logic [$clog2(DEPTH)-1:0] ram_addr,
    input  logic [        WIDTH-1:0] ram_wdata,
    output logic [        WIDTH-1:0] ram_rdata
);

  if (DEPTH < 2) begin : g_depth_error
    $error("wz_ram_sp: DEPTH %0d below 2", DEPTH);
  end

`ifdef WZ_ASAP7_MACROS

  // ===========================================================================
  // ASAP7 fakeram tiling
  // ===========================================================================

  import wz_ram_pkg::*;

  localparam ram_macro_e Kind = ram_macro_pick(RamSinglePort, DEPTH, WIDTH);
  localparam int unsigned MacroDepth = ram_macro_depth(Kind);
  localparam int unsigned MacroWidth = ram_macro_width(Kind);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (Rows * Cols > RAM_MAX_MACROS) begin : g_shape_error
    $error("wz_ram_sp: %0dx%0d needs more than %0d macros", DEPTH, WIDTH, RAM_MAX_MACROS);
  end

  logic [               31:0]                      addr_full;
  logic [     MacroAddrW-1:0]                      macro_addr;
  logic [           Rows-1:0]                      row_enable;
  logic [Cols*MacroWidth-1:0]                      wdata_pad;
  logic [           Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
  logic [           RowW-1:0]                      read_row_q;
  logic                                            read_done_q;
  logic [          WIDTH-1:0]                      rdata_hold_q;

  assign addr_full  = 32'(ram_addr);
  assign macro_addr = addr_full[MacroAddrW-1:0];
  assign wdata_pad  = (Cols * MacroWidth)'(ram_wdata);

  // Macro output changes on every access, so the last read is held here
  always_ff @(posedge clk) begin
    read_done_q <= ram_en && !ram_write;
  end

  always_ff @(posedge clk) begin
    if (ram_en && !ram_write) begin
      read_row_q <= RowW'(addr_full >> MacroAddrW);
    end
  end

  always_ff @(posedge clk) begin
    if (read_done_q) begin
      rdata_hold_q <= row_rdata[read_row_q][WIDTH-1:0];
    end
  end

  assign ram_rdata = read_done_q ? row_rdata[read_row_q][WIDTH-1:0] : rdata_hold_q;

  for (genvar r = 0; r < Rows; r++) begin : g_row
    assign row_enable[r] = ram_en && ((addr_full >> MacroAddrW) == r);

    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (Kind == Macro256x256) begin : g_macro
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable[r]),
            .we_in  (ram_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == Macro64x256) begin : g_macro
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable[r]),
            .we_in  (ram_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == Macro256x32) begin : g_macro
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_enable[r]),
            .we_in  (ram_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == Macro2048x39) begin : g_macro
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_enable[r]),
            .we_in  (ram_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == Macro128x64) begin : g_macro
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (row_enable[r]),
            .we_in  (ram_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == Macro256x34) begin : g_macro
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (row_enable[r]),
            .we_in  (ram_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == Macro64x21) begin : g_macro
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (row_enable[r]),
            .we_in  (ram_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == Macro64x25) begin : g_macro
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (row_enable[r]),
            .we_in  (ram_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_macro
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (row_enable[r]),
            .we_in  (ram_write),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

`else

  // ===========================================================================
  // Behavioral model
  // ===========================================================================

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ram_en && ram_write) begin
      mem[ram_addr] <= ram_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_en && !ram_write) begin
      ram_rdata <= mem[ram_addr];
    end
  end

  // Each tool is given its own path, because the builds pass no include directory.
  // The simulator searches from the working directory, and slang from this file.
`ifdef VERILATOR
  `include "rtl/common/wz_ram_access.svh"
`else
  `include "wz_ram_access.svh"
`endif

`endif

endmodule
