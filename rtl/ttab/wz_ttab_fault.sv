// =============================================================================
// wz_ttab_fault.sv : Tile-table fault records and HiZ poison requests
// =============================================================================

module wz_ttab_fault
  import wz_pkg::*;
  import wz_ttab_pkg::*;
#(
    parameter int unsigned POISON_DEPTH = 4
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        wb_fault_valid,
    output logic                                        wb_fault_ready,
    input  wz_fault_rec_t                               wb_fault,
    input  logic                                        access_fault_valid,
    output logic                                        access_fault_ready,
    input  ttab_fault_t                                 access_fault,
    input  logic                                        raw_poison_valid,
    output logic                                        raw_poison_ready,
    input  wz_hiz_poison_t                              raw_poison,
    output logic                                        ttab_ctrl_fault_valid,
    input  logic                                        ctrl_ttab_fault_ready,
    output wz_fault_rec_t                               ttab_ctrl_fault,
    output logic                                        ttab_hiz_poison_valid,
    input  logic                                        hiz_ttab_poison_ready,
    output wz_hiz_poison_t                              ttab_hiz_poison,
    output logic           [$clog2(POISON_DEPTH+1)-1:0] poison_count
);

  // A record of an uncorrectable state also poisons the tile in HiZ, and a failed raw-tile
  // write poisons its tile without a record of its own. Both leave together or not at all.
  logic           fault_valid_q;
  wz_fault_rec_t  fault_q;
  logic           fault_last_wb_q;
  logic           fault_load;
  logic           pick_wb;
  logic           pick_access;
  logic           pick_raw;
  logic           poison_push;
  logic           poison_in_ready;
  wz_hiz_poison_t poison_in;

  assign fault_load = !fault_valid_q || ctrl_ttab_fault_ready;
  assign pick_wb = wb_fault_valid && (!access_fault_valid || !fault_last_wb_q);
  assign pick_access = access_fault_valid && !pick_wb;
  assign pick_raw = raw_poison_valid && !wb_fault_valid && !access_fault_valid;

  assign wb_fault_ready = pick_wb && fault_load && poison_in_ready;
  assign access_fault_ready = pick_access && fault_load && (!access_fault.poison || poison_in_ready);
  assign raw_poison_ready = pick_raw && poison_in_ready;

  always_comb begin
    poison_in = raw_poison;
    if (pick_wb) begin
      poison_in.tile.surface = wb_fault.surface;
      poison_in.tile.tile_x  = wb_fault.tile_x;
      poison_in.tile.tile_y  = wb_fault.tile_y;
      poison_in.draw_idx     = '0;
    end else if (pick_access) begin
      poison_in.tile.surface = access_fault.rec.surface;
      poison_in.tile.tile_x  = access_fault.rec.tile_x;
      poison_in.tile.tile_y  = access_fault.rec.tile_y;
      poison_in.draw_idx     = '0;
    end
  end

  assign poison_push = wb_fault_ready || (access_fault_ready && access_fault.poison) || raw_poison_ready;

  wz_fifo #(
      .WIDTH($bits(wz_hiz_poison_t)),
      .DEPTH(POISON_DEPTH)
  ) u_poison_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (poison_push),
      .fifo_in_ready (poison_in_ready),
      .fifo_in_data  (poison_in),
      .fifo_out_valid(ttab_hiz_poison_valid),
      .fifo_out_ready(hiz_ttab_poison_ready),
      .fifo_out_data (ttab_hiz_poison),
      .fifo_count    (poison_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q   <= 1'b0;
      fault_last_wb_q <= 1'b0;
    end else if (fault_load) begin
      fault_valid_q <= wb_fault_ready || (access_fault_ready && access_fault.log);
      if (wb_fault_ready || access_fault_ready) begin
        fault_last_wb_q <= wb_fault_ready;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fault_load) begin
      fault_q <= pick_wb ? wb_fault : access_fault.rec;
    end
  end

  assign ttab_ctrl_fault_valid = fault_valid_q;
  assign ttab_ctrl_fault       = fault_q;

endmodule
