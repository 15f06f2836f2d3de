// =============================================================================
// wz_ram_1r1w.sv : One-read one-write RAM wrapper
// =============================================================================

// A read and a write of the same address in one cycle return the old data.
module wz_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ram_write,
    input  logic [$clog2(DEPTH)-1:0] ram_waddr,
    input  logic [        WIDTH-1:0] ram_wdata,
    input  logic                     ram_read,
    input  logic [$clog2(DEPTH)-1:0] ram_raddr,
    output logic [        WIDTH-1:0] ram_rdata
);

  if (DEPTH < 2) begin : g_depth_error
    $error("wz_ram_1r1w: DEPTH %0d below 2", DEPTH);
  end

`ifdef WZ_ASAP7_MACROS

  // ===========================================================================
  // ASAP7 fakeregfile tiling
  // ===========================================================================

  import wz_ram_pkg::*;

  localparam ram_macro_e Kind = ram_macro_pick(RamOneReadOneWrite, DEPTH, WIDTH);
  localparam int unsigned MacroDepth = ram_macro_depth(Kind);
  localparam int unsigned MacroWidth = ram_macro_width(Kind);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (Rows * Cols > RAM_MAX_MACROS) begin : g_shape_error
    $error("wz_ram_1r1w: %0dx%0d needs more than %0d macros", DEPTH, WIDTH, RAM_MAX_MACROS);
  end

  logic [               31:0]                      waddr_full;
  logic [               31:0]                      raddr_full;
  logic [     MacroAddrW-1:0]                      macro_waddr;
  logic [     MacroAddrW-1:0]                      macro_raddr;
  logic [           Rows-1:0]                      row_write;
  logic [           Rows-1:0]                      row_read;
  logic [Cols*MacroWidth-1:0]                      wdata_pad;
  logic [           Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
  logic [           RowW-1:0]                      read_row_q;
  logic                                            read_done_q;
  logic [          WIDTH-1:0]                      rdata_hold_q;

  assign waddr_full  = 32'(ram_waddr);
  assign raddr_full  = 32'(ram_raddr);
  assign macro_waddr = waddr_full[MacroAddrW-1:0];
  assign macro_raddr = raddr_full[MacroAddrW-1:0];
  assign wdata_pad   = (Cols * MacroWidth)'(ram_wdata);

  // Macro output is not specified between reads, so the last read is held here
  always_ff @(posedge clk) begin
    read_done_q <= ram_read;
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      read_row_q <= RowW'(raddr_full >> MacroAddrW);
    end
  end

  always_ff @(posedge clk) begin
    if (read_done_q) begin
      rdata_hold_q <= row_rdata[read_row_q][WIDTH-1:0];
    end
  end

  assign ram_rdata = read_done_q ? row_rdata[read_row_q][WIDTH-1:0] : rdata_hold_q;

  // Both ports share the clock. The macro is taken to read before it writes on a collision.
  for (genvar r = 0; r < Rows; r++) begin : g_row
    assign row_write[r] = ram_write && ((waddr_full >> MacroAddrW) == r);
    assign row_read[r]  = ram_read && ((raddr_full >> MacroAddrW) == r);

    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (Kind == Regfile128x64) begin : g_macro
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read[r]),
            .wen_in   (row_write[r]),
            .raddr_in (macro_raddr),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Kind == Regfile64x64) begin : g_macro
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read[r]),
            .wen_in   (row_write[r]),
            .raddr_in (macro_raddr),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_macro
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read[r]),
            .wen_in   (row_write[r]),
            .raddr_in (macro_raddr),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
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
    if (ram_write) begin
      mem[ram_waddr] <= ram_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      ram_rdata <= mem[ram_raddr];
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
