// =============================================================================
// wz_dc_queues.sv : Depth cache hit and miss queues
// =============================================================================

// Both queues are RAM FIFOs whose empty path skips the RAM, so a grant pushed in one
// cycle is a head in the next. A grant pushed into an empty hit queue is also offered as
// the head in its push cycle, and is stored only if the data stage does not take it. Each stored grant carries a SECDED code over the whole grant
// and a second one over its tile fields and cache entry, and a separate copy of those fields
// under a third code. A head with a non-zero syndrome is held back for one cycle while its
// decoded copy is registered, and the copy is offered.
module wz_dc_queues
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB   = DCACHE_KB_DEFAULT,
    parameter int unsigned HITQ_DEPTH  = 32,
    parameter int unsigned MISSQ_DEPTH = 128,
    parameter int unsigned POISON_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Pushes from the tag stage
    input  logic                                   tags_queue_hit_push,
    input  logic                                   tags_queue_miss_push,
    input  wz_grant_t                              tags_queue_grant,
    output logic                                   queue_tags_hit_room,
    output logic                                   queue_tags_miss_room,
    output logic                                   queue_tags_miss_pop,
    output logic         [      CACHE_ENTRY_W-1:0] queue_tags_miss_pop_entry,
    input  logic         [dc_units(DCACHE_KB)-1:0] tags_all_resident,
    input  logic         [dc_units(DCACHE_KB)-1:0] tags_all_poisoned,
    input  logic         [dc_units(DCACHE_KB)-1:0] tags_all_free,
    input  wz_tile_ref_t [dc_units(DCACHE_KB)-1:0] tags_all_tile,
    input  logic                                   cache_front_desc_ready,

    // Heads to the data stage
    output logic      [LANES-1:0] cache_split_head_valid,
    output wz_grant_t [LANES-1:0] cache_split_head,
    input  logic      [LANES-1:0] split_cache_head_pop,
    input  logic                     split_cache_miss_done_valid,
    input  logic [CACHE_ENTRY_W-1:0] split_cache_miss_done_entry,

    // Uncorrectable head when popped, and the tile it poisons
    output logic                              queue_corrected,
    output logic                              queue_fault_valid,
    output wz_fault_rec_t                     queue_fault,
    output logic                              queue_tags_poison_valid,
    output logic          [CACHE_ENTRY_W-1:0] queue_tags_poison_entry,

    // Poisoning of a tile that no entry holds
    output logic            queue_ttab_update_valid,
    input  logic            ttab_queue_update_ready,
    output wz_ttab_update_t queue_ttab_update,
    output logic            queue_hiz_poison_valid,
    input  logic            hiz_queue_poison_ready,
    output wz_hiz_poison_t  queue_hiz_poison,
    output logic            queue_poison_idle,

    output logic queues_idle
);

  localparam int unsigned Entries = dc_units(DCACHE_KB);
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned GrantW = $bits(wz_grant_t);

  // Tile fields and cache entry, which the residency check, the pop and the unpins act on
  typedef struct packed {
    logic [SURF_IDX_W-1:0]    surface;
    logic [TILE_COORD_W-1:0]  tile_x;
    logic [TILE_COORD_W-1:0]  tile_y;
    logic                     needs_tile;
    logic                     writes_depth;
    logic                     writes_stencil;
    logic [CACHE_ENTRY_W-1:0] cache_entry;
    logic                     entry_counted;
  } tile_word_t;

  localparam int unsigned TileW = $bits(tile_word_t);
  localparam int unsigned TileChkW = secded_check_w(TileW);
  localparam int unsigned GrantChkW = secded_check_w(GrantW);
  localparam int unsigned WordW = GrantW + TileChkW + GrantChkW + TileW + TileChkW;

  /* verilator lint_off UNUSEDSIGNAL */  // only the tile fields and the entry are taken
  function automatic tile_word_t tile_word_of(input wz_grant_t grant);
    tile_word_t word;
    word.surface        = grant.desc.surface;
    word.tile_x         = grant.desc.tile_x;
    word.tile_y         = grant.desc.tile_y;
    word.needs_tile     = grant.desc.needs_tile;
    word.writes_depth   = grant.desc.writes_depth;
    word.writes_stencil = grant.desc.writes_stencil;
    word.cache_entry    = grant.cache_entry;
    word.entry_counted  = grant.entry_counted;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic wz_grant_t with_tile_word(input wz_grant_t grant, input tile_word_t word);
    wz_grant_t result;
    result                     = grant;
    result.desc.surface        = word.surface;
    result.desc.tile_x         = word.tile_x;
    result.desc.tile_y         = word.tile_y;
    result.desc.needs_tile     = word.needs_tile;
    result.desc.writes_depth   = word.writes_depth;
    result.desc.writes_stencil = word.writes_stencil;
    result.cache_entry         = word.cache_entry;
    result.entry_counted       = word.entry_counted;
    return result;
  endfunction

  logic [    WordW-1:0]            push_word;
  logic [ TileChkW-1:0]            push_tile_check;
  logic [GrantChkW-1:0]            push_grant_check;
  logic [    LANES-1:0]            push;
  logic [    LANES-1:0]            room;
  logic [    LANES-1:0]            out_valid;
  logic [    LANES-1:0][WordW-1:0] out_word;
  logic [    LANES-1:0]            head_bad;
  logic [    LANES-1:0]            tile_lost;
  logic [    LANES-1:0]            has_tile;
  logic [    LANES-1:0]            fix_load;
  logic [    LANES-1:0]            fix_corrected;
  logic                            hit_bypass;

  wz_secded_enc #(
      .DATA_W(TileW)
  ) u_tile_enc (
      .enc_data (tile_word_of(tags_queue_grant)),
      .enc_check(push_tile_check)
  );

  wz_secded_enc #(
      .DATA_W(GrantW)
  ) u_grant_enc (
      .enc_data (tags_queue_grant),
      .enc_check(push_grant_check)
  );

  // The copy keeps the tile and its pins traceable when two flipped bits defeat both the
  // grant code and the tile code, so no entry is left pinned by a word that named no tile
  tile_word_t push_tile_copy;

  assign push_tile_copy = tile_word_of(tags_queue_grant);
  assign push_word = {push_tile_check, push_tile_copy, push_grant_check, push_tile_check, tags_queue_grant};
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
      .fifo_in_valid (push[0] && !(hit_bypass && split_cache_head_pop[0])),
      .fifo_in_ready (room[0]),
      .fifo_in_data  (push_word),
      .fifo_out_valid(out_valid[0]),
      .fifo_out_ready(split_cache_head_pop[0] && !hit_bypass),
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

  // Empty hit queue passed in the push cycle
  assign hit_bypass = push[0] && (hit_count == '0);

  assign queue_tags_hit_room  = room[0];
  assign queue_tags_miss_room = room[1];

  // ===========================================================================
  // Heads
  // ===========================================================================

  for (genvar q = 0; q < LANES; q++) begin : g_head
    wz_grant_t  raw_grant;
    wz_grant_t  grant_fixed;
    tile_word_t tile_fixed;
    tile_word_t copy_fixed;
    logic       grant_single;
    logic       grant_double;
    logic       tile_single;
    logic       tile_double;
    logic       copy_single;
    logic       copy_double;
    logic       word_clean;
    logic       fix_valid_q;
    logic       fix_grant_lost_q;
    logic       fix_tile_lost_q;
    wz_grant_t  fix_grant_q;
    wz_grant_t  grant;

    assign raw_grant = out_word[q][GrantW-1:0];

    wz_secded_dec #(
        .DATA_W(GrantW)
    ) u_grant_dec (
        .dec_data      (raw_grant),
        .dec_check     (out_word[q][GrantW+TileChkW+:GrantChkW]),
        .dec_data_fixed(grant_fixed),
        .dec_single    (grant_single),
        .dec_double    (grant_double)
    );

    wz_secded_dec #(
        .DATA_W(TileW)
    ) u_tile_dec (
        .dec_data      (tile_word_of(raw_grant)),
        .dec_check     (out_word[q][GrantW+:TileChkW]),
        .dec_data_fixed(tile_fixed),
        .dec_single    (tile_single),
        .dec_double    (tile_double)
    );

    wz_secded_dec #(
        .DATA_W(TileW)
    ) u_copy_dec (
        .dec_data      (out_word[q][GrantW+TileChkW+GrantChkW+:TileW]),
        .dec_check     (out_word[q][GrantW+TileChkW+GrantChkW+TileW+:TileChkW]),
        .dec_data_fixed(copy_fixed),
        .dec_single    (copy_single),
        .dec_double    (copy_double)
    );

    // Only the syndrome test sits in the head path. A word that fails it waits one cycle
    // while its decoded copy is registered, and the copy stays the head until the pop.
    assign word_clean = !grant_single && !grant_double && !tile_single && !tile_double &&
        !copy_single && !copy_double;
    assign fix_load[q] = out_valid[q] && !fix_valid_q && !word_clean;
    assign fix_corrected[q] = fix_load[q] && !grant_double;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fix_valid_q <= 1'b0;
      end else if (split_cache_head_pop[q]) begin
        fix_valid_q <= 1'b0;
      end else if (fix_load[q]) begin
        fix_valid_q <= 1'b1;
      end
    end

    // Beside an uncorrectable grant, the tile code names the tile, or the copy when it failed
    // too. Only an error in all three is lost, which lies outside the fault model.
    always_ff @(posedge clk) begin
      if (fix_load[q]) begin
        fix_grant_q      <= grant_double ? with_tile_word(raw_grant, tile_double ? copy_fixed : tile_fixed) :
            grant_fixed;
        fix_grant_lost_q <= grant_double;
        fix_tile_lost_q  <= grant_double && tile_double && copy_double;
      end
    end

    logic bypass;

    // The pushed grant has not been through the RAM, so it needs no check
    assign bypass       = (q == 0) && hit_bypass;
    assign grant        = bypass ? tags_queue_grant : (fix_valid_q ? fix_grant_q : raw_grant);
    assign head_bad[q]  = !bypass && fix_valid_q && fix_grant_lost_q;
    assign tile_lost[q] = !bypass && fix_valid_q && fix_tile_lost_q;
    // The entry field names the tile for a packet that uses it, and for any packet counted
    // there. A provisional cull counted at no entry names no tile.
    assign has_tile[q]  = ((desc_uses_tile(grant.desc) && !grant.desc.cull_pending) || grant.entry_counted) &&
        !tile_lost[q];

    // A head whose tile code failed refers to no tile, so its quads unpin no entry. The tag
    // entry shows a queue poison two cycles after the pop, so the head read in between
    // takes it from the poison request itself.
    always_comb begin
      cache_split_head[q] = grant;
      if (tile_lost[q]) begin
        cache_split_head[q].desc.needs_tile     = 1'b0;
        cache_split_head[q].desc.writes_depth   = 1'b0;
        cache_split_head[q].desc.writes_stencil = 1'b0;
        cache_split_head[q].entry_counted       = 1'b0;
      end
      cache_split_head[q].tile_poisoned = head_bad[q] ||
          (has_tile[q] && (tags_all_poisoned[grant.cache_entry[EntryW-1:0]] ||
          (queue_tags_poison_valid && queue_tags_poison_entry == grant.cache_entry)));
    end

    // A miss-queue packet that is counted at no entry needs no tile and waits for nothing
    assign cache_split_head_valid[q] = bypass || (out_valid[q] && (fix_valid_q || word_clean) &&
        (q == 0 || tile_lost[q] || !grant.entry_counted || tags_all_resident[grant.cache_entry[EntryW-1:0]]));
  end

  // A miss packet stays counted at its tag entry until the data stage has granted its
  // last quad, not only until it leaves the queue
  assign queue_tags_miss_pop = split_cache_miss_done_valid;
  assign queue_tags_miss_pop_entry = split_cache_miss_done_entry;
  assign queue_corrected = |fix_corrected;

  // ===========================================================================
  // Uncorrectable heads
  // ===========================================================================

  // The packet's quads complete with the poisoned flag, so the writes they drop poison
  // the tile too. A packet counted at an entry poisons that entry, which holds its tile
  // until the packet is done. Any other packet hands its tile to the poison queue below.
  // A word whose tile code failed names no tile and poisons none.
  logic      pop_bad;
  logic      pop_bad_lane;
  logic      pop_tile_ok;
  logic      pop_entry_ok;
  logic      pop_entry_poison;
  logic      pop_tile_poison;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile, the draw index and the entry are taken
  wz_grant_t pop_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pop_bad          = |(head_bad & split_cache_head_pop);
  assign pop_bad_lane     = !(head_bad[0] && split_cache_head_pop[0]);
  assign pop_grant        = cache_split_head[pop_bad_lane];
  assign pop_tile_ok      = !tile_lost[pop_bad_lane];
  assign pop_entry_ok     = has_tile[pop_bad_lane];
  assign pop_entry_poison = pop_bad && pop_entry_ok;
  assign pop_tile_poison  = pop_bad && pop_tile_ok && !pop_entry_ok;

  // Entry poisoning, from the pop or from the watch of a queued tile
  logic              watch_fire;
  logic [EntryW-1:0] watch_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_fault_valid       <= 1'b0;
      queue_tags_poison_valid <= 1'b0;
    end else begin
      queue_fault_valid       <= pop_bad;
      queue_tags_poison_valid <= pop_entry_poison || watch_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_bad) begin
      queue_fault.cause    <= FAULT_ECC_STORE;
      queue_fault.addr     <= '0;
      queue_fault.surface  <= tile_lost[pop_bad_lane] ? '0 : pop_grant.desc.surface;
      queue_fault.tile_x   <= tile_lost[pop_bad_lane] ? '0 : pop_grant.desc.tile_x;
      queue_fault.tile_y   <= tile_lost[pop_bad_lane] ? '0 : pop_grant.desc.tile_y;
      queue_fault.draw_idx <= pop_grant.desc.draw_idx;
    end
    if (pop_entry_poison) begin
      queue_tags_poison_entry <= pop_grant.cache_entry;
    end else if (watch_fire) begin
      queue_tags_poison_entry <= CACHE_ENTRY_W'(watch_entry);
    end
  end

  // ===========================================================================
  // Poison queue
  // ===========================================================================

  // A tile that an entry holds is poisoned at that entry, whose own requests keep the tile
  // table ahead of HiZ. Otherwise the tile's RAW state and then its HiZ poison request are
  // sent from here. Until HiZ has taken the request and the tag stage has decided every
  // descriptor that HiZ sent before, any entry that is opened for the tile is poisoned too,
  // so no fill of the tile is used with the RAW state.
  //
  // The pop never waits for this queue, because HiZ takes a poison request only while its
  // descriptor output moves, and that output waits for queue room. A request that finds the
  // queue full is dropped, and its tile is only logged.
  typedef enum logic [2:0] {
    POISON_LOOKUP = 3'd0,
    POISON_ENTRY  = 3'd1,
    POISON_TTAB   = 3'd2,
    POISON_HIZ    = 3'd3,
    POISON_SETTLE = 3'd4,
    POISON_LAST   = 3'd5
  } poison_phase_e;

  logic           poison_push_ready;
  logic [$clog2(POISON_DEPTH+1)-1:0] poison_count;
  logic           poison_head_valid;
  wz_hiz_poison_t poison_head;
  logic           poison_pop;
  poison_phase_e  poison_phase_q;
  wz_hiz_poison_t pop_poison;

  assign pop_poison.tile.surface = pop_grant.desc.surface;
  assign pop_poison.tile.tile_x  = pop_grant.desc.tile_x;
  assign pop_poison.tile.tile_y  = pop_grant.desc.tile_y;
  assign pop_poison.draw_idx     = pop_grant.desc.draw_idx;

  wz_fifo #(
      .WIDTH($bits(wz_hiz_poison_t)),
      .DEPTH(POISON_DEPTH)
  ) u_poison_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (pop_tile_poison && poison_push_ready),
      .fifo_in_ready (poison_push_ready),
      .fifo_in_data  (pop_poison),
      .fifo_out_valid(poison_head_valid),
      .fifo_out_ready(poison_pop),
      .fifo_out_data (poison_head),
      .fifo_count    (poison_count)
  );

  // Entries that hold the head's tile
  logic [Entries-1:0] tile_held;
  logic [Entries-1:0] tile_unpoisoned;

  always_comb begin
    watch_entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      tile_held[e]       = !tags_all_free[e] && (tags_all_tile[e] == poison_head.tile);
      tile_unpoisoned[e] = tile_held[e] && !tags_all_poisoned[e] &&
          !(queue_tags_poison_valid && queue_tags_poison_entry == CACHE_ENTRY_W'(e));
      if (tile_unpoisoned[e]) begin
        watch_entry = EntryW'(e);
      end
    end
  end

  assign watch_fire = poison_head_valid && (|tile_unpoisoned) && !pop_entry_poison;

  // Phases of the head request
  logic hiz_taken_now;

  assign queue_ttab_update_valid   = poison_head_valid && (poison_phase_q == POISON_TTAB);
  assign queue_ttab_update.surface = poison_head.tile.surface;
  assign queue_ttab_update.tile_x  = poison_head.tile.tile_x;
  assign queue_ttab_update.tile_y  = poison_head.tile.tile_y;
  assign queue_ttab_update.state   = TSTATE_RAW;
  assign queue_hiz_poison_valid    = poison_head_valid && (poison_phase_q == POISON_HIZ);
  assign queue_hiz_poison          = poison_head;
  assign hiz_taken_now             = queue_hiz_poison_valid && hiz_queue_poison_ready;

  // An entry found at the lookup is poisoned by the watch, one cycle later at most
  assign poison_pop = poison_head_valid && (poison_phase_q == POISON_LAST ||
      (poison_phase_q == POISON_ENTRY && !(|tile_unpoisoned)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_phase_q <= POISON_LOOKUP;
    end else begin
      unique case (poison_phase_q)
        POISON_LOOKUP: begin
          if (poison_head_valid) begin
            poison_phase_q <= (|tile_held) ? POISON_ENTRY : POISON_TTAB;
          end
        end
        POISON_ENTRY: begin
          if (poison_pop) begin
            poison_phase_q <= POISON_LOOKUP;
          end
        end
        POISON_TTAB: begin
          if (ttab_queue_update_ready) begin
            poison_phase_q <= POISON_HIZ;
          end
        end
        POISON_HIZ: begin
          if (hiz_taken_now) begin
            poison_phase_q <= POISON_SETTLE;
          end
        end
        // The tag stage can take a descriptor only once the one it holds is decided
        POISON_SETTLE: begin
          if (cache_front_desc_ready) begin
            poison_phase_q <= POISON_LAST;
          end
        end
        POISON_LAST: begin
          poison_phase_q <= POISON_LOOKUP;
        end
        default: begin
          poison_phase_q <= POISON_LOOKUP;
        end
      endcase
    end
  end

  assign queue_poison_idle = (poison_count == '0) && !pop_tile_poison;

  assign queues_idle = !out_valid[0] && !out_valid[1] && (hit_count == '0) && (miss_count == '0) &&
      (poison_count == '0);

endmodule
