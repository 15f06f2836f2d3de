// =============================================================================
// wz_dc_tag_notify.sv : Tag fault records and poison requests
// =============================================================================

module wz_dc_tag_notify
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned ENTRIES = 128
) (
    input logic clk,
    input logic rst_n,

    // Entry status
    input logic            [ENTRIES-1:0]                 ent_fault,
    input wz_fault_cause_e [ENTRIES-1:0]                 ent_cause,
    input logic            [ENTRIES-1:0]                 ent_hiz_pending,
    input logic            [ENTRIES-1:0]                 ent_ttab_pending,
    input wz_tile_ref_t    [ENTRIES-1:0]                 ent_tile,
    input logic            [ENTRIES-1:0][DRAW_IDX_W-1:0] ent_draw,

    // Bad unit map word on the free path
    input logic                       units_map_error_valid,
    input logic [$clog2(ENTRIES)-1:0] units_map_error_entry,

    // Requests taken, which clear the entry's flag
    output logic                       notify_fault_taken,
    output logic [$clog2(ENTRIES)-1:0] notify_fault_entry,
    output logic                       notify_hiz_taken,
    output logic [$clog2(ENTRIES)-1:0] notify_hiz_entry,
    output logic                       notify_ttab_taken,
    output logic [$clog2(ENTRIES)-1:0] notify_ttab_entry,

    // Fault records
    output logic          tags_fault_valid,
    input  logic          fault_tags_ready,
    output wz_fault_rec_t tags_fault,

    // Poisoning sent to HiZ and the tile table
    output logic            cache_hiz_poison_valid,
    input  logic            hiz_cache_poison_ready,
    output wz_hiz_poison_t  cache_hiz_poison,
    output logic            poison_ttab_update_valid,
    input  logic            ttab_poison_update_ready,
    output wz_ttab_update_t poison_ttab_update,

    output logic notify_idle
);

  localparam int unsigned EntryW = $clog2(ENTRIES);

  // ===========================================================================
  // Fault records
  // ===========================================================================

  logic [EntryW-1:0] fault_pick;
  logic              fault_pick_valid;

  always_comb begin
    fault_pick_valid = 1'b0;
    fault_pick       = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (ent_fault[e]) begin
        fault_pick_valid = 1'b1;
        fault_pick       = EntryW'(e);
      end
    end
  end

  // A bad map word on the free path names the entry's tile while its key is still intact
  logic                          map_fault_valid_q;
  wz_tile_ref_t                  map_fault_tile_q;
  logic         [DRAW_IDX_W-1:0] map_fault_draw_q;
  logic                          map_fault_load;
  logic                          fault_out_free;

  assign fault_out_free     = !tags_fault_valid || fault_tags_ready;
  assign map_fault_load     = map_fault_valid_q && fault_out_free;
  assign notify_fault_taken = fault_pick_valid && !map_fault_valid_q && fault_out_free;
  assign notify_fault_entry = fault_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_fault_valid_q <= 1'b0;
    end else if (units_map_error_valid) begin
      map_fault_valid_q <= 1'b1;
    end else if (map_fault_load) begin
      map_fault_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (units_map_error_valid && !map_fault_valid_q) begin
      map_fault_tile_q <= ent_tile[units_map_error_entry];
      map_fault_draw_q <= ent_draw[units_map_error_entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_fault_valid <= 1'b0;
    end else if (fault_out_free) begin
      tags_fault_valid <= fault_pick_valid || map_fault_valid_q;
    end
  end

  // A write-back error is found by no packet, so its record names draw 0
  always_ff @(posedge clk) begin
    if (map_fault_load) begin
      tags_fault.cause    <= FAULT_ECC_TAG;
      tags_fault.addr     <= '0;
      tags_fault.surface  <= map_fault_tile_q.surface;
      tags_fault.tile_x   <= map_fault_tile_q.tile_x;
      tags_fault.tile_y   <= map_fault_tile_q.tile_y;
      tags_fault.draw_idx <= map_fault_draw_q;
    end else if (notify_fault_taken) begin
      tags_fault.cause    <= ent_cause[fault_pick];
      tags_fault.addr     <= '0;
      tags_fault.surface  <= ent_tile[fault_pick].surface;
      tags_fault.tile_x   <= ent_tile[fault_pick].tile_x;
      tags_fault.tile_y   <= ent_tile[fault_pick].tile_y;
      tags_fault.draw_idx <= (ent_cause[fault_pick] == FAULT_WB_ERROR) ? '0 : ent_draw[fault_pick];
    end
  end

  // ===========================================================================
  // Poison requests
  // ===========================================================================

  // Each register holds one entry until its port takes it, and the entry's pending
  // bit clears only then, so the entry cannot be dropped before the handshake.
  logic              hiz_next_valid;
  logic [EntryW-1:0] hiz_next;
  logic              ttab_next_valid;
  logic [EntryW-1:0] ttab_next;

  assign notify_hiz_taken  = cache_hiz_poison_valid && hiz_cache_poison_ready;
  assign notify_ttab_taken = poison_ttab_update_valid && ttab_poison_update_ready;

  always_comb begin
    hiz_next_valid  = 1'b0;
    hiz_next        = '0;
    ttab_next_valid = 1'b0;
    ttab_next       = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (ent_hiz_pending[e] && !(cache_hiz_poison_valid && notify_hiz_entry == EntryW'(e))) begin
        hiz_next_valid = 1'b1;
        hiz_next       = EntryW'(e);
      end
      if (ent_ttab_pending[e] && !(poison_ttab_update_valid && notify_ttab_entry == EntryW'(e))) begin
        ttab_next_valid = 1'b1;
        ttab_next       = EntryW'(e);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_hiz_poison_valid   <= 1'b0;
      poison_ttab_update_valid <= 1'b0;
      notify_hiz_entry         <= '0;
      notify_ttab_entry        <= '0;
    end else begin
      if (!cache_hiz_poison_valid || hiz_cache_poison_ready) begin
        cache_hiz_poison_valid <= hiz_next_valid;
        notify_hiz_entry       <= hiz_next;
      end
      if (!poison_ttab_update_valid || ttab_poison_update_ready) begin
        poison_ttab_update_valid <= ttab_next_valid;
        notify_ttab_entry        <= ttab_next;
      end
    end
  end

  assign cache_hiz_poison.tile = ent_tile[notify_hiz_entry];
  assign cache_hiz_poison.draw_idx = ent_draw[notify_hiz_entry];
  assign poison_ttab_update.surface = ent_tile[notify_ttab_entry].surface;
  assign poison_ttab_update.tile_x = ent_tile[notify_ttab_entry].tile_x;
  assign poison_ttab_update.tile_y = ent_tile[notify_ttab_entry].tile_y;
  assign poison_ttab_update.state = TSTATE_RAW;

  assign notify_idle = !fault_pick_valid && !map_fault_valid_q && !tags_fault_valid && !(|ent_hiz_pending) &&
      !(|ent_ttab_pending);

endmodule
