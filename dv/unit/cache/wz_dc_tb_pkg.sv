// =============================================================================
// wz_dc_tb_pkg.sv : Shared state of the depth cache testbench
// =============================================================================

package wz_dc_tb_pkg;

  import wz_pkg::*;

  // ===========================================================================
  // Random numbers and bookkeeping
  // ===========================================================================

  longint unsigned rng;
  longint cycle;
  int unsigned errors;
  int unsigned lines_checked;
  int unsigned reads_checked;
  int unsigned corrected_seen;
  int unsigned poisoned_rsp;
  int unsigned faults_seen;
  bit          pair_locks = 1'b1;
  int unsigned pair_grants;
  // Early read port 0 keeps its locked lines until its pool is full
  bit          hold_locks;
  // Every packet covers only the quads whose first line sits in bank 0
  bit          hot_quad;
  // Share of packets with no tile access and of provisional culls, and head pop rates
  int unsigned no_access_pct;
  int unsigned cull_pending_pct;
  int unsigned hit_pop_pct = 70;
  int unsigned miss_pop_pct = 70;
  int unsigned pool_full_waits;

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  function automatic bit chance(input int unsigned pct);
    return (rand32() % 100) < pct;
  endfunction

  function automatic void fail(input string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endfunction

  typedef struct packed {
    logic [1:0]  surface;
    logic [11:0] tile_x;
    logic [11:0] tile_y;
  } tile_id_t;

  tile_id_t pool[$];

  function automatic longint tkey(input tile_id_t t);
    return longint'(t);
  endfunction

  function automatic int unsigned samples(input logic [1:0] samples_log2);
    return 1 << samples_log2;
  endfunction

  function automatic int unsigned bytes_per_sample(input wz_format_e format);
    return (format == FMT_D16) ? 2 : 4;
  endfunction

  // ===========================================================================
  // Reference store: lines as the cache must hold them
  // ===========================================================================

  logic [LINE_W-1:0] golden[longint];
  int unsigned tainted[longint];
  int unsigned lost[longint];
  int unsigned mismatches[longint];

  function automatic longint line_key(input tile_id_t t, input logic plane, input int unsigned line);
    return longint'({t, plane, 5'(line)});
  endfunction

  // Cached contents of a tile are unknown from its poisoning until a clean refill
  function automatic void taint(input tile_id_t t);
    tainted[tkey(t)] = 1;
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned l = 0; l < 32; l++) begin
        golden.delete(line_key(t, 1'(p), l));
      end
    end
  endfunction

  function automatic void mismatch(input tile_id_t t, input string msg);
    if (mismatches.exists(tkey(t))) begin
      mismatches[tkey(t)]++;
    end else begin
      mismatches[tkey(t)] = 1;
      $display("[%0d] note: %s", cycle, msg);
    end
  endfunction

endpackage
