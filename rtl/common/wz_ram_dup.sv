// =============================================================================
// wz_ram_dup.sv : Duplicated one-read one-write RAM with parity
// =============================================================================

module wz_ram_dup #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ram_write,
    input  logic [$clog2(DEPTH)-1:0] ram_waddr,
    input  logic [        WIDTH-1:0] ram_wdata,
    input  logic                     ram_read,
    input  logic [$clog2(DEPTH)-1:0] ram_raddr,
    output logic [        WIDTH-1:0] ram_rdata,
    output logic                     ram_rdata_ok,
    output logic                     ram_rdata_fixed
);

  localparam int unsigned Copies = 2;

  logic                       write_parity;
  logic [Copies-1:0][WIDTH:0] copy_rdata;
  logic [Copies-1:0]          copy_ok;

  assign write_parity = ^ram_wdata;

  // ===========================================================================
  // Copies
  // ===========================================================================

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    wz_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH + 1)
    ) u_ram (
        .clk      (clk),
        .ram_write(ram_write),
        .ram_waddr(ram_waddr),
        .ram_wdata({write_parity, ram_wdata}),
        .ram_read (ram_read),
        .ram_raddr(ram_raddr),
        .ram_rdata(copy_rdata[c])
    );

    assign copy_ok[c] = (^copy_rdata[c]) == 1'b0;
  end

  // ===========================================================================
  // Copy select
  // ===========================================================================

  // The first copy that passes its check is returned. With both copies bad the
  // word is flagged and the first copy is returned as read.
  assign ram_rdata       = copy_ok[0] ? copy_rdata[0][WIDTH-1:0] : copy_rdata[1][WIDTH-1:0];
  assign ram_rdata_ok    = |copy_ok;
  assign ram_rdata_fixed = !copy_ok[0] && copy_ok[1];

`ifndef WZ_ASAP7_MACROS
`ifndef SYNTHESIS

  // Testbench access by hierarchical call
  function automatic void inject_error(input int unsigned copy, input int unsigned addr,
                                       input logic [WIDTH:0] flip_mask);
    if (copy == 0) g_copy[0].u_ram.inject_error(addr, flip_mask);
    else g_copy[1].u_ram.inject_error(addr, flip_mask);
  endfunction

`endif
`endif

endmodule
