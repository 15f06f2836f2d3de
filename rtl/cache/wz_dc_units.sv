// =============================================================================
// wz_dc_units.sv : Depth cache data unit pool and unit maps
// =============================================================================

// Every requester of the bank arbiter reads its own copy of the unit map, addressed
// by the entry of its current request, so the map word is ready in the cycle after
// the grant. A map word holds one unit per depth slot, one stencil unit, a valid bit
// per slot and an even parity bit over the word. The free path reads a copy of its
// own held twice, so a word that fails in one copy is taken from the other. A free
// whose word fails in both returns the units that the owner table gives to the entry.
module wz_dc_units
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT,
    parameter int unsigned MSAA_MAX  = MSAA_MAX_DEFAULT,
    parameter int unsigned MAP_W     = (max_depth_units(MSAA_MAX) + 1) * ($clog2(dc_units(DCACHE_KB)) + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    // Reservation at the tag stage
    input  logic                     tags_units_take_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // entry field is wider than a small build needs
    input  logic [CACHE_ENTRY_W-1:0] tags_units_take_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [              2:0] tags_units_take_depth,
    input  logic                     tags_units_take_stencil,
    output logic [              3:0] units_tags_ready_count,

    // Return when an entry is dropped
    input  logic                     tags_units_free_valid,
    input  logic [CACHE_ENTRY_W-1:0] tags_units_free_entry,
    input  logic [              2:0] tags_units_free_count,
    output logic                     units_tags_returned_valid,
    output logic [              2:0] units_tags_returned_count,
    output logic [              2:0] units_tags_released_count,
    output logic                     units_tags_map_error_valid,
    output logic [CACHE_ENTRY_W-1:0] units_tags_map_error_entry,
    output logic                     units_ctrl_map_corrected,

    // Map reads, data in the next cycle
    input  logic [REQUESTERS-1:0][CACHE_ENTRY_W-1:0] req_units_map_entry,
    output logic [REQUESTERS-1:0][        MAP_W-1:0] units_banks_map_word,

    output logic units_idle
);

  localparam int unsigned Units = dc_units(DCACHE_KB);
  localparam int unsigned Entries = Units;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned UnitW = $clog2(Units);
  localparam int unsigned DepthSlots = max_depth_units(MSAA_MAX);
  localparam int unsigned Slots = DepthSlots + 1;
  localparam int unsigned ReadyDepth = 8;
  localparam int unsigned ReadyW = 3;

  if (MAP_W != Slots * UnitW + Slots + 1) begin : g_map_w_error
    $error("wz_dc_units: MAP_W %0d does not match %0d slots of %0d bits", MAP_W, Slots, UnitW);
  end

  // ===========================================================================
  // Free vector and the ready list in front of it
  // ===========================================================================

  logic [     Units-1:0]            free_vec_q;
  logic [ReadyDepth-1:0][UnitW-1:0] ready_q;
  logic [    ReadyW-1:0]            ready_rd_q;
  logic [    ReadyW-1:0]            ready_wr_q;
  logic [           3:0]            ready_count_q;
  logic                             refill;
  logic [     UnitW-1:0]            refill_unit;
  logic [           2:0]            take_count;
  logic [     Units-1:0]            return_vec;
  logic                             return_valid_q;
  logic [     MAP_W-1:0]            free_map_word;
  logic                             free_map_ok;
  logic                             free_map_fixed;

  assign take_count = tags_units_take_valid ? (tags_units_take_depth + 3'(tags_units_take_stencil)) : 3'd0;

  always_comb begin
    refill      = 1'b0;
    refill_unit = '0;
    for (int u = Units - 1; u >= 0; u--) begin
      if (free_vec_q[u]) begin
        refill      = 1'b1;
        refill_unit = UnitW'(u);
      end
    end
    refill = refill && (ready_count_q < 4'(ReadyDepth));
  end

  // Units named by a dropped entry's map word
  logic                     free_map_bad;
  logic [              2:0] free_count_q;
  logic [CACHE_ENTRY_W-1:0] free_entry_q;

  assign free_map_bad = return_valid_q && !free_map_ok;

  // Owner of every unit taken
  logic [Units-1:0]             unit_held_q;
  logic [Units-1:0][EntryW-1:0] unit_owner_q;
  logic [Units-1:0]             unit_taken;

  // A free whose word fails in both copies returns the units that the owner table
  // gives to the entry, so no unit is lost until reset.
  always_comb begin
    return_vec = '0;
    if (free_map_bad) begin
      for (int unsigned u = 0; u < Units; u++) begin
        return_vec[u] = unit_held_q[u] && (unit_owner_q[u] == free_entry_q[EntryW-1:0]);
      end
    end else if (return_valid_q) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (free_map_word[Slots*UnitW+s]) begin
          return_vec[free_map_word[s*UnitW+:UnitW]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_vec_q     <= '1;
      ready_rd_q     <= '0;
      ready_wr_q     <= '0;
      ready_count_q  <= '0;
      return_valid_q <= 1'b0;
    end else begin
      free_vec_q <= (free_vec_q & ~(refill ? (Units'(1) << refill_unit) : '0)) | return_vec;
      if (refill) begin
        ready_wr_q <= ready_wr_q + 1'b1;
      end
      ready_rd_q     <= ready_rd_q + ReadyW'(take_count);
      ready_count_q  <= ready_count_q + 4'(refill) - 4'(take_count);
      return_valid_q <= tags_units_free_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tags_units_free_valid) begin
      free_count_q <= tags_units_free_count;
      free_entry_q <= tags_units_free_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (refill) begin
      ready_q[ready_wr_q] <= refill_unit;
    end
  end

  assign units_tags_ready_count = ready_count_q;

  always_comb begin
    units_tags_returned_count = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      units_tags_returned_count = units_tags_returned_count + 3'(free_map_word[Slots*UnitW+s]);
    end
    if (free_map_bad) begin
      units_tags_returned_count = free_count_q;
    end
  end

  assign units_tags_returned_valid  = return_valid_q;
  assign units_tags_released_count  = free_count_q;
  assign units_tags_map_error_valid = free_map_bad;
  assign units_tags_map_error_entry = free_entry_q;

  // ===========================================================================
  // Map word written one cycle after the reservation
  // ===========================================================================

  logic              map_write_q;
  logic [EntryW-1:0] map_waddr_q;
  logic [ MAP_W-1:0] map_wdata_q;
  logic [ MAP_W-1:0] map_word;

  always_comb begin
    map_word = '0;
    for (int unsigned s = 0; s < DepthSlots; s++) begin
      if (3'(s) < tags_units_take_depth) begin
        map_word[s*UnitW+:UnitW] = ready_q[ready_rd_q+ReadyW'(s)];
        map_word[Slots*UnitW+s]  = 1'b1;
      end
    end
    if (tags_units_take_stencil) begin
      map_word[DepthSlots*UnitW+:UnitW] = ready_q[ready_rd_q+ReadyW'(tags_units_take_depth)];
      map_word[Slots*UnitW+DepthSlots]  = 1'b1;
    end
    map_word[MAP_W-1] = ^map_word[MAP_W-2:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_write_q <= 1'b0;
    end else begin
      map_write_q <= tags_units_take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tags_units_take_valid) begin
      map_waddr_q <= tags_units_take_entry[EntryW-1:0];
      map_wdata_q <= map_word;
    end
  end

  // ===========================================================================
  // Owner table
  // ===========================================================================

  // Flops rather than a RAM, because a failed free compares every unit at once
  always_comb begin
    unit_taken = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (map_write_q && map_wdata_q[Slots*UnitW+s]) begin
        unit_taken[map_wdata_q[s*UnitW+:UnitW]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_held_q <= '0;
    end else begin
      unit_held_q <= (unit_held_q & ~return_vec) | unit_taken;
    end
  end

  for (genvar u = 0; u < Units; u++) begin : g_owner
    always_ff @(posedge clk) begin
      if (unit_taken[u]) begin
        unit_owner_q[u] <= map_waddr_q;
      end
    end
  end

  // ===========================================================================
  // Map copies
  // ===========================================================================

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_copy
    wz_ram_1r1w #(
        .DEPTH(Entries),
        .WIDTH(MAP_W)
    ) u_map (
        .clk      (clk),
        .ram_write(map_write_q),
        .ram_waddr(map_waddr_q),
        .ram_wdata(map_wdata_q),
        .ram_read (1'b1),
        .ram_raddr(req_units_map_entry[r][EntryW-1:0]),
        .ram_rdata(units_banks_map_word[r])
    );
  end

  wz_ram_dup #(
      .DEPTH(Entries),
      .WIDTH(MAP_W)
  ) u_map_free (
      .clk            (clk),
      .ram_write      (map_write_q),
      .ram_waddr      (map_waddr_q),
      .ram_wdata      (map_wdata_q),
      .ram_read       (tags_units_free_valid),
      .ram_raddr      (tags_units_free_entry[EntryW-1:0]),
      .ram_rdata      (free_map_word),
      .ram_rdata_ok   (free_map_ok),
      .ram_rdata_fixed(free_map_fixed)
  );

  assign units_ctrl_map_corrected = return_valid_q && free_map_fixed;

  assign units_idle = !map_write_q && !return_valid_q;

endmodule
