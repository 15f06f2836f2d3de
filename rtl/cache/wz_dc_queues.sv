// =============================================================================
// wz_dc_queues.sv : Depth cache hit and miss queues
// =============================================================================

// Both queues are RAM FIFOs whose empty path skips the RAM, so a grant pushed in one
// cycle is a head in the next. Each stored grant carries an even parity bit, and a head
// that fails it is offered with tile_poisoned set and reported when popped.
module wz_dc_queues
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB   = DCACHE_KB_DEFAULT,
    parameter int unsigned HITQ_DEPTH  = 32,
    parameter int unsigned MISSQ_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    // Pushes from the tag stage
    input  logic                                tags_queue_hit_push,
    input  logic                                tags_queue_miss_push,
    input  wz_grant_t                           tags_queue_grant,
    output logic                                queue_tags_hit_room,
    output logic                                queue_tags_miss_room,
    output logic                                queue_tags_miss_pop,
    output logic      [      CACHE_ENTRY_W-1:0] queue_tags_miss_pop_entry,
    input  logic      [dc_units(DCACHE_KB)-1:0] tags_all_resident,
    input  logic      [dc_units(DCACHE_KB)-1:0] tags_all_poisoned,

    // Heads to the data stage
    output logic      [LANES-1:0] cache_split_head_valid,
    output wz_grant_t [LANES-1:0] cache_split_head,
    input  logic      [LANES-1:0] split_cache_head_pop,

    // Parity fault on a popped head, and the tile it poisons
    output logic                              queue_fault_valid,
    output wz_fault_rec_t                     queue_fault,
    output logic                              queue_tags_poison_valid,
    output logic          [CACHE_ENTRY_W-1:0] queue_tags_poison_entry,

    output logic queues_idle
);

  localparam int unsigned Entries = dc_units(DCACHE_KB);
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned GrantW = $bits(wz_grant_t);

  localparam int unsigned WordW = GrantW + 2;

  // The tile fields carry their own parity bit, so a bad word can still name its tile
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile fields are covered
  function automatic logic tile_parity(input wz_grant_t grant);
    return ^{grant.desc.surface, grant.desc.tile_x, grant.desc.tile_y, grant.desc.needs_tile,
             grant.desc.writes_depth, grant.desc.writes_stencil, grant.cache_entry};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [WordW-1:0]            push_word;
  logic [LANES-1:0]            push;
  logic [LANES-1:0]            room;
  logic [LANES-1:0]            out_valid;
  logic [LANES-1:0][WordW-1:0] out_word;
  logic [LANES-1:0]            parity_bad;
  logic [LANES-1:0]            tile_bad;
  logic [LANES-1:0]            has_tile;

  assign push_word = {tile_parity(tags_queue_grant), ^tags_queue_grant, tags_queue_grant};
  assign push[0]   = tags_queue_hit_push;
  assign push[1]   = tags_queue_miss_push;

  // ===========================================================================
  // Queue storage
  // ===========================================================================

  logic [ $clog2(HITQ_DEPTH+1)-1:0] hit_count;
  logic [$clog2(MISSQ_DEPTH+1)-1:0] miss_count;

  wz_fifo_ram #(
      .WIDTH(WordW),
      .DEPTH(HITQ_DEPTH)
  ) u_hit_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (push[0]),
      .fifo_in_ready (room[0]),
      .fifo_in_data  (push_word),
      .fifo_out_valid(out_valid[0]),
      .fifo_out_ready(split_cache_head_pop[0]),
      .fifo_out_data (out_word[0]),
      .fifo_count    (hit_count)
  );

  wz_fifo_ram #(
      .WIDTH(WordW),
      .DEPTH(MISSQ_DEPTH)
  ) u_miss_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (push[1]),
      .fifo_in_ready (room[1]),
      .fifo_in_data  (push_word),
      .fifo_out_valid(out_valid[1]),
      .fifo_out_ready(split_cache_head_pop[1]),
      .fifo_out_data (out_word[1]),
      .fifo_count    (miss_count)
  );

  assign queue_tags_hit_room  = room[0];
  assign queue_tags_miss_room = room[1];

  // ===========================================================================
  // Heads
  // ===========================================================================

  for (genvar q = 0; q < LANES; q++) begin : g_head
    wz_grant_t grant;

    assign grant         = out_word[q][GrantW-1:0];
    assign tile_bad[q]   = out_valid[q] && (tile_parity(grant) != out_word[q][GrantW+1]);
    assign parity_bad[q] = tile_bad[q] || (out_valid[q] && ((^out_word[q][GrantW:0]) != 1'b0));
    assign has_tile[q]   = desc_uses_tile(grant.desc);

    // The tag entry shows a queue poison two cycles after the pop, so the head read in
    // between takes it from the poison request itself
    always_comb begin
      cache_split_head[q] = grant;
      cache_split_head[q].tile_poisoned = parity_bad[q] ||
          (has_tile[q] && (tags_all_poisoned[grant.cache_entry[EntryW-1:0]] ||
          (queue_tags_poison_valid && queue_tags_poison_entry == grant.cache_entry)));
    end
  end

  assign cache_split_head_valid[0] = out_valid[0];
  assign cache_split_head_valid[1] = out_valid[1] && tags_all_resident[cache_split_head[1].cache_entry[EntryW-1:0]];

  assign queue_tags_miss_pop = split_cache_head_pop[1] && out_valid[1];
  assign queue_tags_miss_pop_entry = cache_split_head[1].cache_entry;

  // ===========================================================================
  // Parity fault
  // ===========================================================================

  // The packet's quads complete with the poisoned flag, so the writes they drop poison
  // the tile too. A word whose tile fields fail names no tile and poisons none.
  logic pop_bad;
  logic pop_bad_lane;
  logic pop_tile_ok;

  assign pop_bad      = |(parity_bad & split_cache_head_pop);
  assign pop_bad_lane = !(parity_bad[0] && split_cache_head_pop[0]);
  assign pop_tile_ok  = !tile_bad[pop_bad_lane] && has_tile[pop_bad_lane];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_fault_valid       <= 1'b0;
      queue_tags_poison_valid <= 1'b0;
    end else begin
      queue_fault_valid       <= pop_bad;
      queue_tags_poison_valid <= pop_bad && pop_tile_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_bad) begin
      queue_fault.cause       <= FAULT_ECC_STORE;
      queue_fault.addr        <= '0;
      queue_fault.surface     <= tile_bad[pop_bad_lane] ? '0 : cache_split_head[pop_bad_lane].desc.surface;
      queue_fault.tile_x      <= tile_bad[pop_bad_lane] ? '0 : cache_split_head[pop_bad_lane].desc.tile_x;
      queue_fault.tile_y      <= tile_bad[pop_bad_lane] ? '0 : cache_split_head[pop_bad_lane].desc.tile_y;
      queue_fault.draw_idx    <= cache_split_head[pop_bad_lane].desc.draw_idx;
      queue_tags_poison_entry <= cache_split_head[pop_bad_lane].cache_entry;
    end
  end

  assign queues_idle = !out_valid[0] && !out_valid[1] && (hit_count == '0) && (miss_count == '0);

endmodule
