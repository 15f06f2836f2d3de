// =============================================================================
// wz_dc_tb_ttab.sv : Tile table model for the depth cache testbench
// =============================================================================

module wz_dc_tb_ttab
  import wz_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input int unsigned ready_pct,
    input int unsigned latency_max,

    input  logic            cache_ttab_lookup_valid,
    output logic            ttab_cache_lookup_ready,
    input  wz_ttab_lookup_t cache_ttab_lookup,
    output logic            ttab_cache_state_valid,
    output wz_ttab_state_t  ttab_cache_state,
    input  logic            cache_ttab_update_valid,
    output logic            ttab_cache_update_ready,
    input  wz_ttab_update_t cache_ttab_update,

    output int unsigned ttab_errors,
    output int unsigned ttab_lookups,
    output int unsigned ttab_updates
);

  typedef struct {
    wz_ttab_lookup_t lookup;
    longint          due;
  } lookup_t;

  wz_tile_state_e  state     [longint];
  lookup_t         lookups   [$];
  longint          cycle;
  longint unsigned rng;

  // Tiles looked up since the last clear of this log
  int unsigned     lookup_log[longint];

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  function automatic longint tile_key(input logic [1:0] surface, input logic [11:0] tile_x,
                                      input logic [11:0] tile_y);
    return longint'({surface, tile_x, tile_y});
  endfunction

  function automatic wz_tile_state_e get_state(input logic [1:0] surface, input logic [11:0] tile_x,
                                               input logic [11:0] tile_y);
    longint key;
    key = tile_key(surface, tile_x, tile_y);
    return state.exists(key) ? state[key] : TSTATE_RAW;
  endfunction

  function automatic void set_state(input logic [1:0] surface, input logic [11:0] tile_x,
                                    input logic [11:0] tile_y, input wz_tile_state_e value);
    state[tile_key(surface, tile_x, tile_y)] = value;
  endfunction

  function automatic void clear_log();
    lookup_log.delete();
  endfunction

  function automatic bit looked_up(input logic [1:0] surface, input logic [11:0] tile_x,
                                   input logic [11:0] tile_y);
    return lookup_log.exists(tile_key(surface, tile_x, tile_y));
  endfunction

  initial begin
    int unsigned seed_value;
    if (!$value$plusargs("seed=%d", seed_value)) begin
      seed_value = 1;
    end
    cycle        = 0;
    rng          = 64'hC0FF_EE00_0000_0003 ^ (64'(seed_value) << 24);
    ttab_errors  = 0;
    ttab_lookups = 0;
    ttab_updates = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups.delete();
      ttab_cache_lookup_ready <= 1'b0;
      ttab_cache_update_ready <= 1'b0;
      ttab_cache_state_valid  <= 1'b0;
    end else begin
      cycle++;
      if (cache_ttab_lookup_valid && ttab_cache_lookup_ready) begin
        lookup_t l;
        l.lookup = cache_ttab_lookup;
        l.due    = cycle + longint'(rand32() % latency_max);
        lookups.push_back(l);
        lookup_log[tile_key(cache_ttab_lookup.surface, cache_ttab_lookup.tile_x, cache_ttab_lookup.tile_y)] =
            1;
        ttab_lookups++;
      end
      ttab_cache_state_valid <= 1'b0;
      if (lookups.size() != 0 && lookups[0].due <= cycle) begin
        ttab_cache_state_valid <= 1'b1;
        ttab_cache_state.cache_entry <= lookups[0].lookup.cache_entry;
        ttab_cache_state.state <= get_state(
            lookups[0].lookup.surface, lookups[0].lookup.tile_x, lookups[0].lookup.tile_y
        );
        ttab_cache_state.poisoned <= 1'b0;
        void'(lookups.pop_front());
      end
      if (cache_ttab_update_valid && ttab_cache_update_ready) begin
        if (cache_ttab_update.state != TSTATE_RAW) begin
          $error("ttab: update to state %0d", cache_ttab_update.state);
          ttab_errors++;
        end
        set_state(cache_ttab_update.surface, cache_ttab_update.tile_x, cache_ttab_update.tile_y,
                  cache_ttab_update.state);
        ttab_updates++;
      end
      ttab_cache_lookup_ready <= (rand32() % 100) < ready_pct;
      ttab_cache_update_ready <= (rand32() % 100) < ready_pct;
    end
  end

endmodule
