// =============================================================================
// wz_late_slots.sv : Late-slot storage for early results and shader returns
// =============================================================================

module wz_late_slots
  import wz_pkg::*;
#(
    parameter  int unsigned QUADS_IN_FLIGHT = 512,
    localparam int unsigned SlotW           = $clog2(QUADS_IN_FLIGHT),
    localparam int unsigned BankDepth       = QUADS_IN_FLIGHT / 2,
    localparam int unsigned BankW           = SlotW - 1,
    localparam int unsigned ResultW         = $bits(wz_early_result_t),
    localparam int unsigned IdentW          = $bits(wz_slot_ident_t),
    localparam int unsigned ReturnW         = QUAD_PIXELS * FLOAT_W + QUAD_PIXELS
) (
    input logic clk,

    // Early result writes, at most one per bank
    input logic             [LANES-1:0]            result_write,
    input logic             [LANES-1:0][SlotW-1:0] result_slot,
    input wz_early_result_t [LANES-1:0]            result_data,

    // Shader return writes, one per lane
    input logic [LANES-1:0]              return_write,
    input logic [LANES-1:0][  SlotW-1:0] return_slot,
    input logic [LANES-1:0][ReturnW-1:0] return_data,

    // Reads by bank, data one cycle later and held until the next read
    input  logic             [1:0]                         bank_read,
    input  logic             [1:0][BankW-1:0]              bank_addr,
    output wz_early_result_t [1:0]                         bank_result,
    output logic             [1:0]                         bank_result_ok,
    output wz_slot_ident_t   [1:0]                         bank_ident,
    output logic             [1:0]                         bank_ident_ok,
    output logic             [1:0][LANES-1:0][ReturnW-1:0] bank_return,
    output logic             [1:0][LANES-1:0]              bank_return_ok
);

  // Both arrays are banked by the low slot bit, so the two consecutive tags that
  // retire together read different banks. Shader returns cannot be refused, so
  // each bank keeps one return array per lane and both lanes write every cycle.
  for (genvar b = 0; b < 2; b++) begin : g_bank

    // =========================================================================
    // Early results
    // =========================================================================

    logic                         result_hit;
    logic                         result_lane;
    logic             [BankW-1:0] result_waddr;
    wz_early_result_t             result_wdata;
    logic                         result_wparity;
    logic             [ResultW:0] result_rword;
    logic                         result_rparity;

    always_comb begin
      result_hit  = 1'b0;
      result_lane = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (result_write[l] && (result_slot[l][0] == 1'(b))) begin
          result_hit  = 1'b1;
          result_lane = 1'(l);
        end
      end
    end

    assign result_waddr = result_slot[result_lane][SlotW-1:1];
    assign result_wdata = result_data[result_lane];

    wz_parity #(
        .WIDTH(ResultW)
    ) u_result_wparity (
        .par_data(result_wdata),
        .par_bit (result_wparity)
    );

    wz_ram_1r1w #(
        .DEPTH(BankDepth),
        .WIDTH(ResultW + 1)
    ) u_result_ram (
        .clk      (clk),
        .ram_write(result_hit),
        .ram_waddr(result_waddr),
        .ram_wdata({result_wparity, result_wdata}),
        .ram_read (bank_read[b]),
        .ram_raddr(bank_addr[b]),
        .ram_rdata(result_rword)
    );

    wz_parity #(
        .WIDTH(ResultW)
    ) u_result_rparity (
        .par_data(result_rword[ResultW-1:0]),
        .par_bit (result_rparity)
    );

    assign bank_result[b]    = result_rword[ResultW-1:0];
    assign bank_result_ok[b] = (result_rparity == result_rword[ResultW]);

    // =========================================================================
    // Tile identity copy
    // =========================================================================

    // The tile and cache entry are kept a second time, so that a quad whose result word
    // fails parity can still unpin its tile and name it in the fault record
    wz_slot_ident_t            ident_wdata;
    logic                      ident_wparity;
    logic           [IdentW:0] ident_rword;
    logic                      ident_rparity;

    assign ident_wdata.needs_late  = result_wdata.needs_late;
    assign ident_wdata.pinned      = result_wdata.pinned;
    assign ident_wdata.cache_entry = result_wdata.cache_entry;
    assign ident_wdata.surface     = result_wdata.surface;
    assign ident_wdata.tile_x      = result_wdata.tile_x;
    assign ident_wdata.tile_y      = result_wdata.tile_y;
    assign ident_wdata.draw_idx    = result_wdata.draw_idx;
    assign ident_wdata.quad_idx    = result_wdata.quad_idx;

    wz_parity #(
        .WIDTH(IdentW)
    ) u_ident_wparity (
        .par_data(ident_wdata),
        .par_bit (ident_wparity)
    );

    wz_ram_1r1w #(
        .DEPTH(BankDepth),
        .WIDTH(IdentW + 1)
    ) u_ident_ram (
        .clk      (clk),
        .ram_write(result_hit),
        .ram_waddr(result_waddr),
        .ram_wdata({ident_wparity, ident_wdata}),
        .ram_read (bank_read[b]),
        .ram_raddr(bank_addr[b]),
        .ram_rdata(ident_rword)
    );

    wz_parity #(
        .WIDTH(IdentW)
    ) u_ident_rparity (
        .par_data(ident_rword[IdentW-1:0]),
        .par_bit (ident_rparity)
    );

    assign bank_ident[b]    = ident_rword[IdentW-1:0];
    assign bank_ident_ok[b] = (ident_rparity == ident_rword[IdentW]);

    // =========================================================================
    // Shader returns, one array per lane
    // =========================================================================

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic             return_wparity;
      logic             return_rparity;
      logic [ReturnW:0] return_rword;

      wz_parity #(
          .WIDTH(ReturnW)
      ) u_return_wparity (
          .par_data(return_data[l]),
          .par_bit (return_wparity)
      );

      wz_ram_1r1w #(
          .DEPTH(BankDepth),
          .WIDTH(ReturnW + 1)
      ) u_return_ram (
          .clk      (clk),
          .ram_write(return_write[l] && (return_slot[l][0] == 1'(b))),
          .ram_waddr(return_slot[l][SlotW-1:1]),
          .ram_wdata({return_wparity, return_data[l]}),
          .ram_read (bank_read[b]),
          .ram_raddr(bank_addr[b]),
          .ram_rdata(return_rword)
      );

      wz_parity #(
          .WIDTH(ReturnW)
      ) u_return_rparity (
          .par_data(return_rword[ReturnW-1:0]),
          .par_bit (return_rparity)
      );

      assign bank_return[b][l]    = return_rword[ReturnW-1:0];
      assign bank_return_ok[b][l] = (return_rparity == return_rword[ReturnW]);
    end
  end

endmodule
