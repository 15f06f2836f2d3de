// =============================================================================
// wz_tile_table_tb.sv : Tile table testbench with a memory model
// =============================================================================

// Testbench arithmetic mixes port fields with 64-bit integers
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Monitors update the testbench models in place at the clock edge
/* verilator lint_off BLKSEQ */
// Surface and request structs are only partly used by the reference functions
/* verilator lint_off UNUSEDSIGNAL */

// CacheInOrder = 0 answers depth-cache lookups by cache entry in any order
module wz_tile_table_tb #(
    parameter bit CacheInOrder = 1'b1
);
  import wz_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned PhaseCycles = 6000;

  typedef longint unsigned addr_t;
  typedef bit [127:0] line_t;

  logic                           clk;
  /* verilator lint_off SYNCASYNCNET */  // the bound checker samples the reset in disable iff
  logic                           rst_n;
  /* verilator lint_on SYNCASYNCNET */
  wz_surface_t     [SURFACES-1:0] surf;

  logic                           lookup_valid;
  logic                           lookup_ready;
  wz_ttab_lookup_t                lookup;
  logic                           state_valid;
  wz_ttab_state_t                 state;
  logic                           update_valid;
  logic                           update_ready;
  wz_ttab_update_t                update;
  logic                           rd_valid;
  logic                           rd_ready;
  wz_mem_req_t                    rd_req;
  logic                           rdata_valid;
  wz_mem_rdata_t                  rdata;
  logic                           wr_valid;
  logic                           wr_ready;
  wz_mem_req_t                    wr_req;
  logic                           wdata_valid;
  logic                           wdata_ready;
  wz_mem_wdata_t                  wdata;
  logic                           wresp_valid;
  wz_mem_wresp_t                  wresp;
  logic                           flush_req;
  logic                           flush_done;
  logic                           inval_valid;
  logic            [         1:0] inval_idx;
  logic                           inval_done;
  logic                           fault_valid;
  logic                           fault_ready;
  wz_fault_rec_t                  fault;
  logic                           corrected;
  logic                           idle;
  logic [SURFACES-1:0]            unreliable_mark;

  logic                hiz_lookup_valid;
  logic                hiz_lookup_ready;
  wz_hiz_ttab_lookup_t hiz_lookup;
  logic                hiz_state_valid;
  wz_hiz_ttab_state_t  hiz_state;
  logic                hiz_update_valid;
  logic                hiz_update_ready;
  wz_ttab_update_t     hiz_update;
  logic                clear_valid;
  logic                clear_ready;
  wz_clear_cmd_t       clear_cmd;
  logic                clear_done;
  logic                poison_valid;
  wz_hiz_poison_t      poison;

  wz_tile_table #(
      .CACHE_IN_ORDER(CacheInOrder)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .front_all_surface          (surf),
      .cache_ttab_lookup_valid    (lookup_valid),
      .ttab_cache_lookup_ready    (lookup_ready),
      .cache_ttab_lookup          (lookup),
      .ttab_cache_state_valid     (state_valid),
      .ttab_cache_state           (state),
      .cache_ttab_update_valid    (update_valid),
      .ttab_cache_update_ready    (update_ready),
      .cache_ttab_update          (update),
      .hiz_ttab_lookup_valid      (hiz_lookup_valid),
      .ttab_hiz_lookup_ready      (hiz_lookup_ready),
      .hiz_ttab_lookup            (hiz_lookup),
      .ttab_hiz_state_valid       (hiz_state_valid),
      .ttab_hiz_state             (hiz_state),
      .hiz_ttab_update_valid      (hiz_update_valid),
      .ttab_hiz_update_ready      (hiz_update_ready),
      .hiz_ttab_update            (hiz_update),
      .ttab_hiz_poison_valid      (poison_valid),
      .hiz_ttab_poison_ready      (1'b1),
      .ttab_hiz_poison            (poison),
      .ttab_mem_rd_valid          (rd_valid),
      .mem_ttab_rd_ready          (rd_ready),
      .ttab_mem_rd_req            (rd_req),
      .mem_ttab_rdata_valid       (rdata_valid),
      .mem_ttab_rdata             (rdata),
      .ttab_mem_wr_valid          (wr_valid),
      .mem_ttab_wr_ready          (wr_ready),
      .ttab_mem_wr_req            (wr_req),
      .ttab_mem_wdata_valid       (wdata_valid),
      .mem_ttab_wdata_ready       (wdata_ready),
      .ttab_mem_wdata             (wdata),
      .mem_ttab_wresp_valid       (wresp_valid),
      .mem_ttab_wresp             (wresp),
      .ctrl_ttab_flush_req        (flush_req),
      .ttab_ctrl_flush_done       (flush_done),
      .front_ttab_surf_inval_valid(inval_valid),
      .front_ttab_surf_inval_idx  (inval_idx),
      .ttab_front_surf_inval_done (inval_done),
      .front_ttab_clear_valid     (clear_valid),
      .ttab_front_clear_ready     (clear_ready),
      .front_ttab_clear           (clear_cmd),
      .ttab_front_clear_done      (clear_done),
      .ttab_ctrl_fault_valid      (fault_valid),
      .ctrl_ttab_fault_ready      (fault_ready),
      .ttab_ctrl_fault            (fault),
      .ttab_ctrl_ecc_corrected    (corrected),
      .ttab_hiz_unreliable_mark   (unreliable_mark),
      .ttab_ctrl_idle             (idle)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned       cycle;
  int unsigned       passed;
  int unsigned       failed;

  // Reference: memory lines by address, and the state of every tile the block has seen
  line_t             memory        [addr_t];
  bit          [1:0] reference     [addr_t];
  bit                poison_allowed[addr_t];

  typedef struct {
    bit [6:0]    cache_entry;
    addr_t       key;
    bit [1:0]    expected;
    int unsigned surface;
    int unsigned cycle;
  } lookup_t;

  lookup_t         lookups_expected[$];

  // HiZ lookups are answered by id in any order. Their answer may be any state the tile held
  // from shortly before the lookup was taken until the answer, because depth-cache requests
  // queued behind a miss may be passed.
  localparam int unsigned HizWindow = 400;

  typedef struct {
    int unsigned cycle;
    bit [1:0]    value;
  } write_t;

  typedef struct {
    addr_t       key;
    bit [1:0]    expected;
    int unsigned cycle;
  } hiz_open_t;

  hiz_open_t       hiz_open        [8];
  bit              entry_busy      [128];
  bit              cache_taken;
  int unsigned     answers_passed;
  bit              hiz_taken;
  bit              hiz_id_busy     [8];
  write_t          write_log       [addr_t][$];
  wz_ttab_lookup_t directed        [$];
  wz_ttab_update_t directed_update [$];
  int unsigned     lookups_checked;
  int unsigned     updates_taken;
  int unsigned     poisoned_seen;
  int unsigned     corrected_seen;
  int unsigned     faults_ecc;
  int unsigned     tag_faults_allowed;
  int unsigned     unreliable_marks;
  bit              states_lost;
  int unsigned     hiz_poisoned_seen;
  int unsigned     tag_faults_seen;
  int unsigned     tag_corrected_seen;
  int unsigned     fills;
  int unsigned     writebacks;
  int unsigned     merges_possible;
  addr_t           last_write_addr;

  // Memory model state
  typedef struct {
    int unsigned due;
    addr_t       addr;
    bit          error;
    wz_mem_req_t req;
  } fill_t;

  fill_t             fills_pending       [ $];
  int                fill_pick;
  int unsigned       fill_latency_max;
  int unsigned       fills_in_flight_max;
  int unsigned       hiz_percent;
  int unsigned       hiz_checked;
  int unsigned       hits_under_miss;
  wz_mem_req_t       writes_pending      [ $];
  bit                write_id_busy       [64];
  int unsigned       wresp_due           [ $];
  bit          [5:0] wresp_id            [ $];
  bit                wresp_error         [ $];
  int unsigned       read_error_percent;
  int unsigned       raw_depth_writes;
  int unsigned       raw_hiz_writes;
  int unsigned       raw_beats;
  int unsigned       poison_requests;
  bit                raw_expected  [addr_t];
  bit                fail_line     [addr_t];
  int unsigned       clear_lost_seen;
  int unsigned       clear_rect          [4];
  int unsigned       write_error_percent;
  bit                generate_on;
  bit                updates_on;
  int unsigned       block_span;
  addr_t             expected_fault_keys [ $];
  int unsigned       fail_writes         [addr_t];
  int unsigned       line_writes         [addr_t];
  int unsigned       line_write_errors   [addr_t];

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // ===========================================================================
  // Reference addressing
  // ===========================================================================

  function automatic addr_t tile_index(input int unsigned x, input int unsigned y, input int unsigned lx,
                                       input int unsigned ly);
    int unsigned n;
    addr_t index;
    n = (lx < ly) ? lx : ly;
    index = 0;
    for (int unsigned i = 0; i < n; i++) begin
      index |= addr_t'((x >> i) & 1) << (2 * i);
      index |= addr_t'((y >> i) & 1) << (2 * i + 1);
    end
    if (lx > ly) index |= addr_t'(x >> n) << (2 * n);
    else index |= addr_t'(y >> n) << (2 * n);
    return index;
  endfunction

  function automatic addr_t index_of(input int unsigned s, input int unsigned x, input int unsigned y);
    return tile_index(x, y, surf[s].tiles_x_log2, surf[s].tiles_y_log2);
  endfunction

  function automatic addr_t line_addr(input int unsigned s, input addr_t index);
    return surf[s].tstate_base + (index / 64) * 16;
  endfunction

  // Key of one tile: the byte address of its line times 64 plus its position
  function automatic addr_t tile_key(input int unsigned s, input addr_t index);
    return line_addr(s, index) * 64 + (index % 64);
  endfunction

  function automatic line_t memory_line(input addr_t addr);
    line_t value;
    if (memory.exists(addr)) return memory[addr];
    for (int i = 0; i < 4; i++)
    value[i*32+:32] = 32'(addr * 32'h2545_F491 + i * 32'h9E37_79B9) ^ 32'(addr >> 17);
    return value;
  endfunction

  // One 4-byte record of the beat
  function automatic bit record_strobes(input logic [31:0] strb);
    for (int k = 0; k < 8; k++) begin
      if (strb == (32'hF << (4 * k))) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit [1:0] reference_state(input addr_t key);
    line_t value;
    if (reference.exists(key)) return reference[key];
    value = memory_line(key / 64);
    return value[2*(key%64)+:2];
  endfunction

  // An answer gives the tile's state only if no update of the tile was taken after its lookup,
  // because the update is applied behind the lookup
  function automatic bit updated_since(input addr_t key, input int unsigned since);
    return write_log.exists(key) && write_log[key].size() != 0 && write_log[key][$].cycle >= since;
  endfunction

  // After a reset the block knows only what memory holds
  task automatic reference_from_memory();
    reference.delete();
    poison_allowed.delete();
    write_log.delete();
  endtask

  // ===========================================================================
  // Request generation
  // ===========================================================================

  task automatic random_surfaces();
    for (int s = 0; s < SURFACES; s++) begin
      surf[s] = '0;
      // Tile-state areas of different surfaces never overlap
      surf[s].tstate_base = ADDR_W'({s[1:0], $urandom_range(12'hEFF), 12'h000});
      surf[s].tiles_x_log2 = 4'($urandom_range(2, 9));
      surf[s].tiles_y_log2 = 4'($urandom_range(2, 9));
    end
  endtask

  // Tiles from a limited number of blocks per surface so that lines are reused and evicted
  task automatic random_tile(output int unsigned s, output int unsigned x, output int unsigned y);
    int unsigned lx;
    int unsigned ly;
    int unsigned n;
    int unsigned tiles;
    addr_t index;
    s = $urandom_range(SURFACES - 1);
    lx = surf[s].tiles_x_log2;
    ly = surf[s].tiles_y_log2;
    n = (lx < ly) ? lx : ly;
    tiles = 1 << (lx + ly);
    index = ($urandom_range(block_span - 1) * 64 + $urandom_range(63)) % tiles;
    x = 0;
    y = 0;
    for (int unsigned i = 0; i < n; i++) begin
      x |= ((index >> (2 * i)) & 1) << i;
      y |= ((index >> (2 * i + 1)) & 1) << i;
    end
    if (lx > ly) x |= (index >> (2 * n)) << n;
    else y |= (index >> (2 * n)) << n;
  endtask

  // A random cache entry with no lookup open, so that answers can be matched by entry
  function automatic int free_entry();
    int pick;
    pick = -1;
    for (int i = 0; i < 128; i++) if (!entry_busy[i] && (pick < 0 || $urandom_range(3) == 0)) pick = i;
    return pick;
  endfunction

  always @(negedge clk) begin
    int unsigned s;
    int unsigned x;
    int unsigned y;
    // Ready can fall again after a transfer, so a request is replaced only once it was taken
    if (!(lookup_valid || update_valid) || cache_taken) begin
      cache_taken  = 1'b0;
      lookup_valid = 1'b0;
      update_valid = 1'b0;
      if (rst_n && directed.size() != 0 && free_entry() >= 0) begin
        lookup_valid = 1'b1;
        lookup = directed.pop_front();
        lookup.cache_entry = CACHE_ENTRY_W'(free_entry());
      end else if (rst_n && directed_update.size() != 0) begin
        update_valid = 1'b1;
        update = directed_update.pop_front();
      end else if (rst_n && generate_on && $urandom_range(99) < 60) begin
        random_tile(s, x, y);
        if (updates_on && $urandom_range(99) < 40) begin
          update_valid   = 1'b1;
          update.surface = SURF_IDX_W'(s);
          update.tile_x  = TILE_COORD_W'(x);
          update.tile_y  = TILE_COORD_W'(y);
          update.state   = wz_tile_state_e'($urandom_range(3));
        end else if (free_entry() >= 0) begin
          lookup_valid       = 1'b1;
          lookup.surface     = SURF_IDX_W'(s);
          lookup.tile_x      = TILE_COORD_W'(x);
          lookup.tile_y      = TILE_COORD_W'(y);
          lookup.cache_entry = CACHE_ENTRY_W'(free_entry());
        end
      end
    end
    memory_drive();
  end

  always @(negedge clk) begin
    int unsigned s;
    int unsigned x;
    int unsigned y;
    int id;
    if (!(hiz_lookup_valid || hiz_update_valid) || hiz_taken) begin
      hiz_taken        = 1'b0;
      hiz_lookup_valid = 1'b0;
      hiz_update_valid = 1'b0;
      if (rst_n && generate_on && $urandom_range(99) < hiz_percent) begin
        random_tile(s, x, y);
        if (updates_on && $urandom_range(99) < 15) begin
          hiz_update_valid   = 1'b1;
          hiz_update.surface = SURF_IDX_W'(s);
          hiz_update.tile_x  = TILE_COORD_W'(x);
          hiz_update.tile_y  = TILE_COORD_W'(y);
          hiz_update.state   = TSTATE_RAW;
        end else begin
          id = -1;
          for (int i = 0; i < 8; i++) if (!hiz_id_busy[i] && (id < 0 || $urandom_range(1) == 0)) id = i;
          if (id >= 0) begin
            hiz_lookup_valid        = 1'b1;
            hiz_lookup.id           = HIZ_REQ_ID_W'(id);
            hiz_lookup.tile.surface = SURF_IDX_W'(s);
            hiz_lookup.tile.tile_x  = TILE_COORD_W'(x);
            hiz_lookup.tile.tile_y  = TILE_COORD_W'(y);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Memory interface model
  // ===========================================================================

  task automatic memory_drive();
    rd_ready    = rst_n && ($urandom_range(99) < 70);
    wr_ready    = rst_n && ($urandom_range(99) < 70);
    wdata_ready = rst_n && (writes_pending.size() != 0) && ($urandom_range(99) < 70);
    fault_ready = ($urandom_range(99) < 80);
    rdata_valid = 1'b0;
    rdata       = '0;
    // Any fill whose latency has passed may return, so IDs come back out of order
    fill_pick = -1;
    for (int i = 0; i < fills_pending.size(); i++) begin
      if (fills_pending[i].due <= cycle && (fill_pick < 0 || $urandom_range(1) == 0)) fill_pick = i;
    end
    if (rst_n && fill_pick >= 0) begin
      rdata_valid = 1'b1;
      rdata.id = fills_pending[fill_pick].req.id;
      rdata.beat = '0;
      rdata.error = fills_pending[fill_pick].error;
      rdata.data = {
        128'b0,
        fills_pending[fill_pick].error ? line_t'({4{$urandom()}}) : memory_line(fills_pending[fill_pick].addr)
      };
    end
    wresp_valid = 1'b0;
    wresp = '0;
    if (rst_n && wresp_due.size() != 0 && wresp_due[0] <= cycle) begin
      wresp_valid = 1'b1;
      wresp.id    = wresp_id[0];
      wresp.error = wresp_error[0];
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
    end
    if (rst_n) begin
      // Requests accepted, in order
      if ((update_valid && update_ready) || (lookup_valid && lookup_ready)) cache_taken = 1'b1;
      if ((hiz_update_valid && hiz_update_ready) || (hiz_lookup_valid && hiz_lookup_ready)) hiz_taken = 1'b1;
      if (update_valid && update_ready) begin
        addr_t key;
        key = tile_key(update.surface, index_of(update.surface, update.tile_x, update.tile_y));
        reference[key] = update.state;
        write_log[key].push_back('{cycle, update.state});
        updates_taken++;
      end
      if (hiz_update_valid && hiz_update_ready) begin
        addr_t key;
        key = tile_key(hiz_update.surface, index_of(hiz_update.surface, hiz_update.tile_x, hiz_update.tile_y));
        reference[key] = hiz_update.state;
        write_log[key].push_back('{cycle, hiz_update.state});
        updates_taken++;
      end
      if (hiz_lookup_valid && hiz_lookup_ready) begin
        addr_t key;
        key = tile_key(hiz_lookup.tile.surface, index_of(
                       hiz_lookup.tile.surface, hiz_lookup.tile.tile_x, hiz_lookup.tile.tile_y));
        check(!hiz_id_busy[hiz_lookup.id], "HiZ lookup id reused while open");
        hiz_id_busy[hiz_lookup.id] = 1'b1;
        hiz_open[hiz_lookup.id] = '{key, reference_state(key), cycle};
      end
      if (hiz_state_valid) begin
        hiz_open_t h;
        bit ok;
        check(hiz_id_busy[hiz_state.id], $sformatf("HiZ answer for id %0d with no lookup", hiz_state.id));
        h = hiz_open[hiz_state.id];
        hiz_id_busy[hiz_state.id] = 1'b0;
        ok = (hiz_state.state == h.expected) || poison_allowed.exists(h.key) || states_lost;
        if (write_log.exists(h.key)) begin
          foreach (write_log[h.key][i]) begin
            if (write_log[h.key][i].cycle + HizWindow >= h.cycle && write_log[h.key][i].value == hiz_state.state) begin
              ok = 1'b1;
            end
          end
        end
        check(ok, $sformatf("HiZ answer for tile %h state %0d, expected %0d", h.key, hiz_state.state, h.expected));
        if (hiz_state.poisoned) hiz_poisoned_seen++;
        hiz_checked++;
      end
      if (lookup_valid && lookup_ready) begin
        lookup_t l;
        l.cache_entry = lookup.cache_entry;
        l.surface = lookup.surface;
        l.key = tile_key(lookup.surface, index_of(lookup.surface, lookup.tile_x, lookup.tile_y));
        l.expected = reference_state(l.key);
        l.cycle = cycle;
        lookups_expected.push_back(l);
        entry_busy[lookup.cache_entry] = 1'b1;
      end
      check(!(lookup_valid && lookup_ready && update_valid), "lookup taken beside an update");

      // Answers
      if (state_valid) begin
        lookup_t l;
        check(lookups_expected.size() != 0, "lookup answer without a lookup");
        if (lookups_expected.size() != 0) begin
          if (CacheInOrder) begin
            l = lookups_expected.pop_front();
            check(state.cache_entry == l.cache_entry, "lookup answer out of order");
          end else begin
            int found;
            found = -1;
            foreach (lookups_expected[i]) if (found < 0 && lookups_expected[i].cache_entry == state.cache_entry) found = i;
            check(found >= 0, $sformatf("answer for cache entry %0d with no lookup", state.cache_entry));
            if (found < 0) found = 0;
            l = lookups_expected[found];
            lookups_expected.delete(found);
            if (found != 0) answers_passed++;
          end
          entry_busy[state.cache_entry] = 1'b0;
          if (state.poisoned) begin
            check(poison_allowed.exists(l.key) || states_lost, $sformatf("tile %h poisoned without a cause", l.key));
            check(state.state == TSTATE_RAW || reference.exists(l.key), $sformatf(
                  "poisoned tile %h state %0d", l.key, state.state));
            poisoned_seen++;
            if (!updated_since(l.key, l.cycle)) reference[l.key] = state.state;
          end else if (poison_allowed.exists(l.key)) begin
            // The poisoned line was dropped, memory speaks again
            line_t m;
            m = memory_line(l.key / 64);
            check(state.state == l.expected || state.state == m[2*(l.key%64)+:2], $sformatf(
                  "tile %h state %0d after poison", l.key, state.state));
            if (!updated_since(l.key, l.cycle)) reference[l.key] = state.state;
            poison_allowed.delete(l.key);
          end else begin
            check(state.state == l.expected, $sformatf(
                  "tile %h state %0d expected %0d", l.key, state.state, l.expected));
          end
          lookups_checked++;
        end
      end

      // Fills
      if (rd_valid && rd_ready) begin
        fill_t f;
        addr_t index;
        index = index_of(rd_req.surface, rd_req.tile_x, rd_req.tile_y);
        check(
            rd_req.obj == OBJ_TSTATE && rd_req.id >= 32 && rd_req.id < 48 && rd_req.beats == 1 &&
              rd_req.first_beat == 0,
            "fill request fields");
        f.addr  = line_addr(rd_req.surface, index);
        f.req   = rd_req;
        f.due   = cycle + $urandom_range(3, fill_latency_max);
        check(fills_pending.size() < 4, "more than four line fills in flight");
        f.error = ($urandom_range(99) < read_error_percent) || fail_line.exists(f.addr);
        if (f.error) begin
          // The requesting tile may come back poisoned, and so may any tile of the line later
          for (int t = 0; t < 64; t++) poison_allowed[f.addr*64+t] = 1'b1;
        end
        fills_pending.push_back(f);
        fills++;
      end
      if (rdata_valid) begin
        fills_pending.delete(fill_pick);
      end
      if (fills_pending.size() > fills_in_flight_max) fills_in_flight_max = fills_pending.size();
      if (state_valid && fills_pending.size() != 0) hits_under_miss++;

      // Write-backs, and raw tiles of a fast clear with a new value on IDs 44 to 47
      if (wr_valid && wr_ready) begin
        check(!write_id_busy[wr_req.id], $sformatf("write id %0d reused", wr_req.id));
        write_id_busy[wr_req.id] = 1'b1;
        if (wr_req.id >= 44) begin
          addr_t key;
          check(wr_req.id < 48 && wr_req.first_beat == 0, "raw write request fields");
          key = tile_key(wr_req.surface, index_of(wr_req.surface, wr_req.tile_x, wr_req.tile_y));
          if (wr_req.obj == OBJ_DEPTH) begin
            check(wr_req.beats == (7'd4 << surf[wr_req.surface].samples_log2), "raw depth tile beats");
            check(raw_expected.exists(key), $sformatf("raw tile %h was not a cleared tile outside", key));
            reference[key] = 2'd3;
            raw_depth_writes++;
          end else begin
            check(wr_req.obj == OBJ_HIZ && wr_req.beats == 1 && (key % 8) == 0, "raw HiZ record request");
            raw_hiz_writes++;
          end
        end else begin
          addr_t a;
          check(wr_req.obj == OBJ_TSTATE && wr_req.id >= 32 && wr_req.beats == 1 && wr_req.first_beat == 0,
                "write request fields");
          a = line_addr(wr_req.surface, index_of(wr_req.surface, wr_req.tile_x, wr_req.tile_y));
          if (writebacks != 0 && (a ^ last_write_addr) == 16) merges_possible++;
          last_write_addr = a;
          writebacks++;
        end
        writes_pending.push_back(wr_req);
      end
      if (wdata_valid && wdata_ready) begin
        wz_mem_req_t w;
        addr_t a;
        bit error;
        w = writes_pending[0];
        if (w.id >= 44) begin
          if (w.obj == OBJ_DEPTH) begin
            check(wdata.data == {16{surf[w.surface].clear_depth[15:0]}} && wdata.strb == '1,
                  "raw depth tile data is not the old clear value");
          end else begin
            check(record_strobes(wdata.strb) && wdata.data[31:0] == 32'hFFFF_0000, "raw HiZ record is not the full range");
          end
          raw_beats++;
          check(wdata.last == (raw_beats == w.beats), "raw write last beat");
          if (wdata.last) begin
            raw_beats = 0;
            void'(writes_pending.pop_front());
            wresp_due.push_back(cycle + $urandom_range(2, 30));
            wresp_id.push_back(w.id);
            wresp_error.push_back(1'b0);
          end
        end else begin
          void'(writes_pending.pop_front());
          a = line_addr(w.surface, index_of(w.surface, w.tile_x, w.tile_y));
          check(wdata.strb == 32'h0000_FFFF && wdata.last, "write data strobes");
          error = ($urandom_range(99) < write_error_percent);
          if (fail_writes.exists(a) && fail_writes[a] != 0) begin
            error = 1'b1;
            fail_writes[a]--;
          end
          line_writes[a]++;
          if (error) line_write_errors[a]++;
          if (!error) memory[a] = wdata.data[127:0];
          wresp_due.push_back(cycle + $urandom_range(2, 30));
          wresp_id.push_back(w.id);
          wresp_error.push_back(error);
        end
      end
      if (poison_valid) poison_requests++;
      if (wresp_valid) begin
        write_id_busy[wresp_id[0]] = 1'b0;
        void'(wresp_due.pop_front());
        void'(wresp_id.pop_front());
        void'(wresp_error.pop_front());
      end

      if (corrected) corrected_seen++;
      if (unreliable_mark != '0) unreliable_marks++;
      if (u_dut.tag_corrected) tag_corrected_seen++;
      if (fault_valid && fault_ready && fault.cause == FAULT_ECC_TAG) begin
        check(tag_faults_seen < tag_faults_allowed, "tag fault without an injected tag error");
        check(fault.addr == '0 && fault.surface == '0 && fault.tile_x == '0 && fault.tile_y == '0,
              "tag fault names a tile");
        tag_faults_seen++;
      end else if (fault_valid && fault_ready) begin
        addr_t key;
        key = tile_key(fault.surface, index_of(fault.surface, fault.tile_x, fault.tile_y));
        check(fault.cause == FAULT_ECC_TTAB, $sformatf("fault cause %0d", fault.cause));
        check(fault.addr == ADDR_W'(line_addr(
              fault.surface, index_of(fault.surface, fault.tile_x, fault.tile_y)) + (index_of(
              fault.surface, fault.tile_x, fault.tile_y) % 64) / 4), "fault address");
        check(poison_allowed.exists(key), $sformatf("fault for tile %h without an injected error", key));
        if (fail_line.exists(key / 64)) begin
          clear_lost_seen++;
          check(fault.tile_x >= TILE_COORD_W'(clear_rect[0]) && fault.tile_y >= TILE_COORD_W'(clear_rect[1]) &&
                fault.tile_x <= TILE_COORD_W'(clear_rect[2]) && fault.tile_y <= TILE_COORD_W'(clear_rect[3]),
                $sformatf("unreadable line reported for tile %0d,%0d", fault.tile_x, fault.tile_y));
        end
        faults_ecc++;
      end
    end
  end

  // ===========================================================================
  // Done pulses
  // ===========================================================================

  // A done pulse answers exactly one request, also in the first cycles after a reset
  bit flush_open;
  bit inval_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_open = 1'b0;
      inval_open = 1'b0;
    end else begin
      if (flush_done) begin
        check(flush_open, "flush done without a flush request");
        flush_open = 1'b0;
      end
      if (inval_done) begin
        check(inval_open, "invalidate done without an invalidate request");
        inval_open = 1'b0;
      end
      if (flush_req) flush_open = 1'b1;
      if (inval_valid) inval_open = 1'b1;
    end
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit hiz_busy();
    for (int i = 0; i < 8; i++) if (hiz_id_busy[i]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_quiet();
    int unsigned waited;
    generate_on = 1'b0;
    waited = 0;
    while ((lookup_valid || update_valid || hiz_lookup_valid || hiz_update_valid || directed.size() != 0 ||
            directed_update.size() != 0 || lookups_expected.size() != 0 || hiz_busy() || !idle) &&
           waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(lookups_expected.size() == 0 && idle, "block did not go idle");
  endtask

  // Flush request and wait for its end
  task automatic run_flush(input string what);
    int unsigned waited;
    @(negedge clk);
    flush_req = 1'b1;
    @(negedge clk);
    flush_req = 1'b0;
    waited = 0;
    while (!flush_done && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    check(flush_done, {what, " did not finish"});
    repeat (3) @(posedge clk);
  endtask

  task automatic flush_and_compare(input bit expect_exact);
    wait_quiet();
    run_flush("flush");
    if (expect_exact) begin
      foreach (reference[key]) begin
        line_t m;
        m = memory_line(key / 64);
        if (!poison_allowed.exists(key)) begin
          check(m[2*(key%64)+:2] == reference[key], $sformatf(
                "memory tile %h holds %0d expected %0d after flush", key, m[2*(key%64)+:2], reference[key]));
        end
      end
    end
  endtask

  // Updates still being taken when a flush starts must reach memory with that flush, and every
  // line must be clean after it
  task automatic flush_behind_updates(input int unsigned rounds);
    for (int unsigned n = 0; n < rounds; n++) begin
      int unsigned     s;
      int unsigned     x;
      int unsigned     y;
      wz_ttab_update_t u;
      wait_quiet();
      // Enough updates to lines that mostly miss to fill the parked queue, so the last ones
      // wait in the input queue when the flush starts
      for (int unsigned i = 0; i < 10 + $urandom_range(8); i++) begin
        random_tile(s, x, y);
        u.surface = SURF_IDX_W'(s);
        u.tile_x  = TILE_COORD_W'(x);
        u.tile_y  = TILE_COORD_W'(y);
        u.state   = wz_tile_state_e'($urandom_range(3));
        directed_update.push_back(u);
      end
      while (directed_update.size() != 0 || (update_valid && !cache_taken)) @(posedge clk);
      run_flush("flush behind updates");
      foreach (reference[key]) begin
        line_t m;
        m = memory_line(key / 64);
        if (!poison_allowed.exists(key)) begin
          check(m[2*(key%64)+:2] == reference[key], $sformatf(
                "memory tile %h holds %0d expected %0d after a flush behind updates", key, m[2*(key%64)+:2],
                reference[key]));
        end
      end
      wait_quiet();
      for (int l = 0; l < wz_ttab_pkg::TTAB_LINES; l++) begin
        check(!(u_dut.line_state_q[l] == wz_ttab_pkg::LINE_VALID && u_dut.line_dirty_q[l]),
              $sformatf("line %0d dirty after a flush behind updates", l));
      end
    end
  endtask

  task automatic request_invalidate(input int unsigned s);
    int unsigned waited;
    @(negedge clk);
    inval_valid = 1'b1;
    inval_idx   = 2'(s);
    @(negedge clk);
    inval_valid = 1'b0;
    waited = 0;
    while (!inval_done && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    check(inval_done, "surface invalidate did not finish");
  endtask

  task automatic invalidate(input int unsigned s);
    wait_quiet();
    request_invalidate(s);
    foreach (reference[key]) begin
      line_t m;
      m = memory_line(key / 64);
      if (!poison_allowed.exists(key) && (key / 64) >> 24 == s) begin
        check(m[2*(key%64)+:2] == reference[key], $sformatf("memory tile %h after invalidate", key));
      end
    end
  endtask

  // Fast clear of a tile rectangle. Every tile inside reads CLEARED afterwards, including
  // tiles whose line was poisoned, and every tile outside keeps its state.
  task automatic fast_clear(input int unsigned s, input int unsigned x0, input int unsigned y0,
                            input int unsigned x1, input int unsigned y1, input bit new_value = 1'b0,
                            input bit lost = 1'b0);
    int unsigned waited;
    int unsigned started;
    int unsigned raw_min;
    int unsigned raw_allowed;
    wait_quiet();
    clear_rect = '{x0, y0, x1, y1};
    // With a new value every cleared tile outside the rectangle becomes a raw tile
    raw_expected.delete();
    raw_min          = 0;
    raw_allowed      = 0;
    raw_depth_writes = 0;
    raw_hiz_writes   = 0;
    if (new_value) begin
      for (int unsigned y = 0; y < (1 << surf[s].tiles_y_log2); y++) begin
        for (int unsigned x = 0; x < (1 << surf[s].tiles_x_log2); x++) begin
          addr_t key;
          key = tile_key(s, index_of(s, x, y));
          if ((x < x0 || x > x1 || y < y0 || y > y1) &&
              (reference_state(key) == 2'd0 || poison_allowed.exists(key))) begin
            raw_expected[key] = 1'b1;
            if (poison_allowed.exists(key)) begin
              raw_allowed++;
            end else begin
              raw_min++;
              reference[key] = 2'd3;
            end
          end
        end
      end
    end
    @(negedge clk);
    clear_valid           = 1'b1;
    clear_cmd             = '0;
    clear_cmd.surface     = SURF_IDX_W'(s);
    clear_cmd.x0          = TILE_COORD_W'(x0);
    clear_cmd.y0          = TILE_COORD_W'(y0);
    clear_cmd.x1          = TILE_COORD_W'(x1);
    clear_cmd.y1          = TILE_COORD_W'(y1);
    clear_cmd.clear_depth = surf[s].clear_depth ^ SAMPLE_WORD_W'(new_value);
    clear_cmd.clear_stencil = surf[s].clear_stencil;
    while (!clear_ready) @(negedge clk);
    started = cycle;
    @(negedge clk);
    clear_valid = 1'b0;
    clear_cmd   = '0;
    // The bound grows with the rectangle, because a whole large surface is cleared line by line
    waited = 0;
    while (!clear_done && waited < 50000 + (x1 - x0 + 1) * (y1 - y0 + 1)) begin
      @(posedge clk);
      waited++;
    end
    check(clear_done, "fast clear did not finish");
    $display("fast clear of %0dx%0d tiles on surface %0d took %0d cycles, %0d raw tiles written", x1 - x0 + 1,
             y1 - y0 + 1, s, cycle - started, raw_depth_writes);
    check(raw_depth_writes == raw_hiz_writes, "one HiZ record per raw tile");
    check(raw_depth_writes >= raw_min && raw_depth_writes <= raw_min + raw_allowed,
          $sformatf("%0d raw tiles written, expected %0d to %0d", raw_depth_writes, raw_min, raw_min + raw_allowed));
    for (int unsigned y = y0; y <= y1 && !lost; y++) begin
      for (int unsigned x = x0; x <= x1; x++) begin
        addr_t key;
        key = tile_key(s, index_of(s, x, y));
        reference[key] = 2'd0;
        poison_allowed.delete(key);
        directed.push_back('{cache_entry: CACHE_ENTRY_W'($urandom()), surface: SURF_IDX_W'(s),
                             tile_x: TILE_COORD_W'(x), tile_y: TILE_COORD_W'(y)});
      end
    end
    // Neighbours just outside the rectangle
    for (int unsigned x = x0; x <= x1 && !lost; x++) begin
      if (y0 > 0) directed.push_back('{CACHE_ENTRY_W'($urandom()), SURF_IDX_W'(s), TILE_COORD_W'(x),
                                       TILE_COORD_W'(y0 - 1)});
      if (y1 + 1 < (1 << surf[s].tiles_y_log2)) directed.push_back('{CACHE_ENTRY_W'($urandom()), SURF_IDX_W'(s),
                                                                      TILE_COORD_W'(x), TILE_COORD_W'(y1 + 1)});
    end
    wait_quiet();
  endtask

  // Surface commit that moves a surface while the write-back of one of its dirty lines fails.
  // The line is written again to its old address, up to four writes, and is dropped after the
  // fourth failure. The moved surface then reads only its own memory.
  task automatic moving_commit(input int unsigned s, input int unsigned failures);
    int unsigned x;
    int unsigned y;
    int unsigned taken;
    int unsigned writes_expected;
    int unsigned writes_after;
    addr_t index;
    addr_t old_addr;
    line_t old_line;
    wz_ttab_update_t u;
    bit found;

    x = $urandom_range((1 << surf[s].tiles_x_log2) - 1);
    y = $urandom_range((1 << surf[s].tiles_y_log2) - 1);
    index     = index_of(s, x, y);
    u.surface = SURF_IDX_W'(s);
    u.tile_x  = TILE_COORD_W'(x);
    u.tile_y  = TILE_COORD_W'(y);
    u.state   = wz_tile_state_e'(reference_state(tile_key(s, index)) ^ 2'd1);
    taken     = updates_taken;
    for (int tries = 0; tries < 4 && updates_taken == taken; tries++) begin
      directed_update.push_back(u);
      wait_quiet();
      repeat (10) @(posedge clk);
      wait_quiet();
    end
    check(updates_taken == taken + 1, "directed update not taken");
    found = 1'b0;
    for (int l = 0; l < 128; l++) begin
      if (u_dut.line_state_q[l] == 2 && u_dut.line_dirty_q[l] && u_dut.line_surface_q[l] == s &&
          u_dut.line_block_q[l] == index / 64) begin
        found = 1'b1;
      end
    end
    check(found, "updated tile not in a dirty line");

    // Invalidate with the line's first writes failing
    old_addr = line_addr(s, index);
    old_line = memory_line(old_addr);
    fail_writes[old_addr] = failures;
    line_writes[old_addr] = 0;
    line_write_errors[old_addr] = 0;
    writes_expected = (failures < 4) ? failures + 1 : 4;
    request_invalidate(s);
    fail_writes.delete(old_addr);
    $display("moving commit of surface %0d: line %h written %0d times, %0d failed", s, old_addr,
             line_writes[old_addr], line_write_errors[old_addr]);
    check(line_writes[old_addr] == writes_expected && line_write_errors[old_addr] == writes_expected - (failures < 4),
          $sformatf("line %h written %0d times with %0d errors after %0d forced failures, expected %0d writes",
                    old_addr, line_writes[old_addr], line_write_errors[old_addr], failures, writes_expected));
    if (failures >= 4) begin
      check(memory_line(old_addr) == old_line, $sformatf("dropped line %h changed memory", old_addr));
    end
    foreach (reference[key]) begin
      line_t m;
      m = memory_line(key / 64);
      if ((key / 64) >> 24 == s) begin
        if (failures >= 4 && key / 64 == old_addr) begin
          // The old surface keeps the older copy of the dropped line
          reference.delete(key);
        end else if (!poison_allowed.exists(key)) begin
          check(m[2*(key%64)+:2] == reference[key], $sformatf("memory tile %h after invalidate", key));
        end
      end
    end
    for (int l = 0; l < 128; l++) begin
      check(!(u_dut.line_state_q[l] != 0 && u_dut.line_surface_q[l] == s), $sformatf(
            "line %0d of the invalidated surface still resident", l));
    end

    // Move the surface and read every tile of the same block from its new place
    surf[s].tstate_base = ADDR_W'({2'(s), 12'(surf[s].tstate_base[23:12] ^ 12'h5A5), 12'h000});
    writes_after = line_writes[old_addr];
    for (int t = 0; t < 64; t++) begin
      addr_t i;
      int unsigned tx;
      int unsigned ty;
      int unsigned n;
      i  = (index / 64) * 64 + t;
      n  = (surf[s].tiles_x_log2 < surf[s].tiles_y_log2) ? surf[s].tiles_x_log2 : surf[s].tiles_y_log2;
      tx = 0;
      ty = 0;
      for (int unsigned b = 0; b < n; b++) begin
        tx |= ((i >> (2 * b)) & 1) << b;
        ty |= ((i >> (2 * b + 1)) & 1) << b;
      end
      if (surf[s].tiles_x_log2 > surf[s].tiles_y_log2) tx |= (i >> (2 * n)) << n;
      else ty |= (i >> (2 * n)) << n;
      if (i < (addr_t'(1) << (surf[s].tiles_x_log2 + surf[s].tiles_y_log2))) begin
        directed.push_back('{cache_entry: CACHE_ENTRY_W'(0), surface: SURF_IDX_W'(s), tile_x: TILE_COORD_W'(tx),
                             tile_y: TILE_COORD_W'(ty)});
      end
    end
    wait_quiet();
    flush_and_compare(1'b1);
    check(line_writes[old_addr] == writes_after, $sformatf("line %h of the old surface written after the commit",
                                                           old_addr));
  endtask

  // Single-bit errors in distinct tiles are always corrected
  bit single_done[int unsigned];

  task automatic inject_single();
    int unsigned line;
    int unsigned tile;
    line = $urandom_range(127);
    tile = $urandom_range(63);
    if (!single_done.exists(line * 64 + tile)) begin
      logic [383:0] mask;
      mask = '0;
      mask[tile*6+$urandom_range(5)] = 1'b1;
      u_dut.u_line_ram.inject_error(line, mask);
      single_done[line*64+tile] = 1'b1;
    end
  endtask

  // One flip in a dirty line that only the flush write-back reads
  task automatic writeback_correction();
    int unsigned s;
    int unsigned x;
    int unsigned y;
    int unsigned corrected_before;
    int unsigned taken;
    addr_t index;
    wz_ttab_update_t u;
    bit found;
    random_tile(s, x, y);
    index     = index_of(s, x, y);
    u.surface = SURF_IDX_W'(s);
    u.tile_x  = TILE_COORD_W'(x);
    u.tile_y  = TILE_COORD_W'(y);
    u.state   = wz_tile_state_e'($urandom_range(3));

    // The driver drops a request whose ready rises after the clock edge, so it is sent again
    taken     = updates_taken;
    for (int tries = 0; tries < 4 && updates_taken == taken; tries++) begin
      directed_update.push_back(u);
      wait_quiet();
      repeat (10) @(posedge clk);
      wait_quiet();
    end
    check(updates_taken == taken + 1, "directed update not taken");
    found = 1'b0;
    for (int l = 0; l < 128 && !found; l++) begin
      if (u_dut.line_state_q[l] == 2 && u_dut.line_dirty_q[l] && u_dut.line_surface_q[l] == s &&
          u_dut.line_block_q[l] == index / 64) begin
        logic [383:0] mask;
        mask = '0;
        mask[(index%64)*6+$urandom_range(5)] = 1'b1;
        u_dut.u_line_ram.inject_error(l, mask);
        single_done[l*64+index%64] = 1'b1;
        found = 1'b1;
      end
    end
    check(found, "updated tile not in a dirty line");
    corrected_before = corrected_seen;
    flush_and_compare(1'b1);
    check(corrected_seen - corrected_before == 1, $sformatf(
          "write-back met one single-bit error, %0d corrections counted", corrected_seen - corrected_before));
  endtask

  // One flip in one identity copy of a random resident line
  task automatic inject_tag_single(output bit done);
    int unsigned line;
    line = $urandom_range(127);
    done = 1'b0;
    if (u_dut.line_state_q[line] != 0) begin
      logic [SURF_IDX_W+wz_ttab_pkg::TTAB_BLOCK_W-1:0] mask;
      mask = '0;
      mask[$urandom_range(SURF_IDX_W+wz_ttab_pkg::TTAB_BLOCK_W-1)] = 1'b1;
      u_dut.u_lines.inject_key_error($urandom_range(1), line, mask);
      done = 1'b1;
    end
  endtask

  // Two bits of one identity copy of a random resident line, corrected from the other copy
  task automatic inject_tag_one_copy(output bit done);
    int unsigned line;
    line = $urandom_range(127);
    done = 1'b0;
    if (u_dut.line_state_q[line] != 0) begin
      u_dut.u_lines.inject_key_error($urandom_range(1), line, tag_double_mask());
      done = 1'b1;
    end
  endtask

  function automatic logic [SURF_IDX_W+wz_ttab_pkg::TTAB_BLOCK_W-1:0] tag_double_mask();
    logic [SURF_IDX_W+wz_ttab_pkg::TTAB_BLOCK_W-1:0] mask;
    int unsigned first;
    first = $urandom_range(SURF_IDX_W + wz_ttab_pkg::TTAB_BLOCK_W - 1);
    mask = '0;
    mask[first] = 1'b1;
    mask[(first+1+$urandom_range(SURF_IDX_W+wz_ttab_pkg::TTAB_BLOCK_W-2))%(SURF_IDX_W+wz_ttab_pkg::TTAB_BLOCK_W)] = 1'b1;
    return mask;
  endfunction

  // Two bits of each identity copy of a clean valid line, so the line is dropped
  task automatic inject_tag_double(output bit done);
    done = 1'b0;
    for (int l = 0; l < 128 && !done; l++) begin
      if (u_dut.line_state_q[l] == 2 && !u_dut.line_dirty_q[l]) begin
        tag_faults_allowed++;
        u_dut.u_lines.inject_key_error(0, l, tag_double_mask());
        u_dut.u_lines.inject_key_error(1, l, tag_double_mask());
        done = 1'b1;
      end
    end
  endtask

  // Two flips in the codeword of one resident tile
  task automatic inject_double(output bit done);
    int unsigned s;
    int unsigned x;
    int unsigned y;
    addr_t index;
    done = 1'b0;
    for (int tries = 0; tries < 200 && !done; tries++) begin
      random_tile(s, x, y);
      index = index_of(s, x, y);
      for (int l = 0; l < 128; l++) begin
        if (u_dut.line_state_q[l] == 2 && u_dut.line_surface_q[l] == s && u_dut.line_block_q[l] == index / 64 &&
            !single_done.exists(
                l * 64 + index % 64
            ) && !done) begin
          logic [383:0] mask;
          int unsigned t;
          int unsigned first;
          t = index % 64;
          first = $urandom_range(5);
          mask = '0;
          mask[t*6+first] = 1'b1;
          mask[t*6+((first+1+$urandom_range(4))%6)] = 1'b1;
          u_dut.u_line_ram.inject_error(l, mask);
          poison_allowed[tile_key(s, index)] = 1'b1;
          reference[tile_key(s, index)] = TSTATE_RAW;
          expected_fault_keys.push_back(tile_key(s, index));
          // Ask for the tile so the loss is seen
          begin
            wz_ttab_lookup_t d;
            d.surface     = SURF_IDX_W'(s);
            d.tile_x      = TILE_COORD_W'(x);
            d.tile_y      = TILE_COORD_W'(y);
            d.cache_entry = 7'h55;
            directed.push_back(d);
          end
          done = 1'b1;
        end
      end
    end
  endtask

  initial begin
    int unsigned seed;
    bit injected;
    int unsigned doubles;
    seed = 32'h7ab1_0001;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle = 0;
    passed = 0;
    failed = 0;
    lookups_checked = 0;
    updates_taken = 0;
    poisoned_seen = 0;
    corrected_seen = 0;
    faults_ecc = 0;
    tag_faults_allowed = 0;
    unreliable_marks = 0;
    states_lost = 1'b0;
    hiz_poisoned_seen = 0;
    tag_faults_seen = 0;
    tag_corrected_seen = 0;
    fills = 0;
    writebacks = 0;
    merges_possible = 0;
    last_write_addr = 0;
    read_error_percent = 0;
    write_error_percent = 0;
    generate_on = 1'b0;
    updates_on = 1'b1;
    block_span = 12;
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    update_valid = 1'b0;
    lookup = '0;
    update = '0;
    hiz_lookup_valid = 1'b0;
    hiz_lookup = '0;
    hiz_update_valid = 1'b0;
    hiz_update = '0;
    flush_req = 1'b0;
    inval_valid = 1'b0;
    clear_valid = 1'b0;
    clear_cmd = '0;
    cache_taken = 1'b0;
    hiz_taken = 1'b0;
    answers_passed = 0;
    for (int i = 0; i < 128; i++) entry_busy[i] = 1'b0;
    fill_latency_max = 40;
    fills_in_flight_max = 0;
    hiz_percent = 0;
    hiz_checked = 0;
    hits_under_miss = 0;
    for (int i = 0; i < 8; i++) hiz_id_busy[i] = 1'b0;
    inval_idx = '0;
    random_surfaces();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // A correction seen only by the write-back
    writeback_correction();

    // Mostly hits, then misses and evictions, each followed by a flush
    generate_on = 1'b1;
    repeat (PhaseCycles) @(posedge clk);
    flush_and_compare(1'b1);
    block_span  = 48;
    generate_on = 1'b1;
    repeat (PhaseCycles) @(posedge clk);
    flush_and_compare(1'b1);
    block_span  = 24;

    // Flushes that start while updates are still being taken
    flush_behind_updates(40);

    // Corrected errors change nothing
    generate_on = 1'b1;
    for (int n = 0; n < PhaseCycles / 20; n++) begin
      repeat (20) @(posedge clk);
      inject_single();
    end
    flush_and_compare(1'b1);
    check(corrected_seen != 0, "no corrected error was counted");

    // Line identity flips: one or two bits in one copy are corrected, two in both copies drop a
    // clean line and log it
    begin
      int unsigned corrected_before;
      int unsigned tag_singles;
      corrected_before = corrected_seen;
      tag_corrected_seen = 0;
      tag_singles = 0;
      generate_on = 1'b1;
      for (int n = 0; n < PhaseCycles / 20; n++) begin
        repeat (20) @(posedge clk);
        @(negedge clk);
        if (n % 2 == 0) inject_tag_single(injected);
        else inject_tag_one_copy(injected);
        tag_singles += injected;
      end
      flush_and_compare(1'b1);
      // Other corrections here come from state flips left in lines that the last phase never read
      check(tag_singles != 0 && tag_corrected_seen == tag_singles &&
                corrected_seen - corrected_before >= tag_singles, $sformatf(
            "%0d identity flips, %0d identity corrections, %0d counted in all", tag_singles, tag_corrected_seen,
            corrected_seen - corrected_before));
      wait_quiet();
      @(negedge clk);
      inject_tag_double(injected);
      check(injected, "no clean valid line for the identity double flip");
      repeat (10) @(posedge clk);
      wait_quiet();
      check(tag_faults_seen == 1, $sformatf("identity double flip gave %0d tag records", tag_faults_seen));
      check(unreliable_marks == 0 && u_dut.surface_lost_q == '0, "a clean line lost its tile states");
      generate_on = 1'b1;
      repeat (200) @(posedge clk);
      flush_and_compare(1'b1);
    end

    // Uncorrectable states
    doubles = 0;
    for (int n = 0; n < 8; n++) begin
      generate_on = 1'b1;
      repeat (200) @(posedge clk);
      generate_on = 1'b0;
      wait_quiet();
      inject_double(injected);
      doubles += injected;
    end
    wait_quiet();
    check(doubles != 0 && faults_ecc >= doubles, $sformatf(
          "%0d uncorrectable errors, %0d records", doubles, faults_ecc));
    flush_and_compare(1'b1);

    // Two uncorrectable states in one line, found by its write-back: a record and a poison
    // request for each tile, and both written as RAW
    begin
      int unsigned faults_before;
      int unsigned poisons_before;
      bit line_found;
      generate_on = 1'b1;
      repeat (300) @(posedge clk);
      wait_quiet();
      line_found = 1'b0;
      for (int l = 0; l < 128 && !line_found; l++) begin
        if (u_dut.line_state_q[l] == 2 && u_dut.line_dirty_q[l]) begin
          logic [383:0] mask;
          int unsigned surface;
          int unsigned tiles[2];
          surface = u_dut.line_surface_q[l];
          tiles = '{3, 40};
          mask = '0;
          foreach (tiles[i]) begin
            addr_t key;
            key = tile_key(surface, u_dut.line_block_q[l] * 64 + tiles[i]);
            mask[tiles[i]*6]   = 1'b1;
            mask[tiles[i]*6+3] = 1'b1;
            poison_allowed[key] = 1'b1;
            reference[key] = TSTATE_RAW;
          end
          u_dut.u_line_ram.inject_error(l, mask);
          line_found = 1'b1;
        end
      end
      check(line_found, "no dirty line for the two-tile write-back error");
      faults_before  = faults_ecc;
      poisons_before = poison_requests;
      flush_and_compare(1'b1);
      wait_quiet();
      check(faults_ecc - faults_before == 2, $sformatf(
            "two uncorrectable states in one write-back gave %0d records", faults_ecc - faults_before));
      check(poison_requests - poisons_before == 2, $sformatf(
            "two uncorrectable states in one write-back gave %0d poison requests", poison_requests - poisons_before));
    end

    // Read errors on fills, lookups only
    updates_on = 1'b0;
    read_error_percent = 10;
    block_span = 200;
    generate_on = 1'b1;
    repeat (PhaseCycles) @(posedge clk);
    wait_quiet();
    read_error_percent = 0;
    check(poisoned_seen != 0, "no poisoned tile was answered");

    // Write-back errors, then a clean flush
    updates_on = 1'b1;
    write_error_percent = 10;
    block_span = 60;
    generate_on = 1'b1;
    repeat (PhaseCycles) @(posedge clk);
    write_error_percent = 0;
    flush_and_compare(1'b1);

    // Surface invalidate, then a new surface in its place
    generate_on = 1'b1;
    repeat (PhaseCycles / 2) @(posedge clk);
    invalidate(1);
    surf[1].tstate_base = ADDR_W'({2'd1, $urandom_range(12'hEFF), 12'h000});
    surf[1].tiles_x_log2 = 4'($urandom_range(2, 9));
    generate_on = 1'b1;
    repeat (PhaseCycles / 2) @(posedge clk);
    flush_and_compare(1'b1);

    // Long random memory latency with HiZ lookups, so several line misses are in flight
    hiz_percent      = 30;
    fill_latency_max = 250;
    block_span       = 200;
    generate_on      = 1'b1;
    repeat (2 * PhaseCycles) @(posedge clk);
    flush_and_compare(1'b1);
    $display("line fills in flight at most %0d, %0d answers given under a miss, %0d HiZ answers checked",
             fills_in_flight_max, hits_under_miss, hiz_checked);
    check(fills_in_flight_max == 4, "fewer than four line misses were in flight");
    check(hits_under_miss > 100, "too few answers under a miss");
    check(hiz_checked > 50, "too few HiZ answers");
    fill_latency_max = 40;
    block_span       = 24;

    // Fast clears: whole and partial lines on an 8x8-tile surface, one tile at a time on a narrow one
    surf[2].tiles_x_log2 = 4'd7;
    surf[2].tiles_y_log2 = 4'd6;
    surf[2].clear_depth  = 32'h0000_5A3C;
    generate_on = 1'b1;
    repeat (PhaseCycles / 2) @(posedge clk);
    fast_clear(2, 3, 5, 40, 29, 1'b1);
    fast_clear(2, 0, 0, 63, 15);
    fast_clear(2, 9, 9, 9, 9);

    // A clear of a line whose fill and refill both fail is reported, never dropped silently
    invalidate(2);
    fail_line[line_addr(2, index_of(2, 16, 16))] = 1'b1;
    clear_lost_seen = 0;
    fast_clear(2, 18, 18, 20, 20, 1'b0, 1'b1);
    check(clear_lost_seen == 1, $sformatf("%0d records for a clear of an unreadable line", clear_lost_seen));
    fail_line.delete();
    generate_on = 1'b1;
    repeat (PhaseCycles / 2) @(posedge clk);
    flush_and_compare(1'b1);
    surf[3].tiles_x_log2 = 4'd2;
    surf[3].tiles_y_log2 = 4'd8;
    generate_on = 1'b1;
    repeat (PhaseCycles / 2) @(posedge clk);
    fast_clear(3, 1, 10, 3, 40, 1'b1);
    generate_on = 1'b1;
    repeat (PhaseCycles / 2) @(posedge clk);
    flush_and_compare(1'b1);

    // One tile at a time, each tile of an unreadable line is its own record
    invalidate(3);
    fail_line[line_addr(3, index_of(3, 1, 10))] = 1'b1;
    clear_lost_seen = 0;
    fast_clear(3, 1, 10, 2, 11, 1'b0, 1'b1);
    check(clear_lost_seen == 4, $sformatf("%0d records for a one-tile clear of an unreadable line", clear_lost_seen));
    fail_line.delete();
    generate_on = 1'b1;
    repeat (PhaseCycles / 2) @(posedge clk);
    flush_and_compare(1'b1);
    hiz_percent = 10;

    // Reset in mid-traffic; the block then knows only memory
    generate_on = 1'b1;
    repeat (PhaseCycles / 2) @(posedge clk);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    lookups_expected.delete();
    for (int i = 0; i < 128; i++) entry_busy[i] = 1'b0;
    fills_pending.delete();
    writes_pending.delete();
    wresp_due.delete();
    wresp_id.delete();
    wresp_error.delete();
    for (int i = 0; i < 64; i++) write_id_busy[i] = 1'b0;
    for (int i = 0; i < 8; i++) hiz_id_busy[i] = 1'b0;
    reference_from_memory();
    repeat (3) @(negedge clk);
    check(
        !lookup_ready && !update_ready && !rd_valid && !wr_valid && !state_valid && !flush_done && !inval_done,
        "quiet in reset");
    rst_n = 1'b1;
    repeat (PhaseCycles) @(posedge clk);
    flush_and_compare(1'b1);

    // Surface commits that move the surface while a line write-back fails: a retry that
    // succeeds, and a line dropped after four failed writes
    hiz_percent = 0;
    moving_commit(1, 2);
    moving_commit(1, 6);
    moving_commit(0, 4);

    // Two flips in both identity copies of a dirty line lose its tile states. Every surface then
    // answers its lookups RAW and poisoned, with the one tag record only, until a fast clear of
    // the whole surface.
    begin
      int unsigned poisons_before;
      bit line_found;
      generate_on = 1'b1;
      repeat (300) @(posedge clk);
      wait_quiet();
      line_found = 1'b0;
      for (int l = 0; l < 128 && !line_found; l++) begin
        if (u_dut.line_state_q[l] == 2 && u_dut.line_dirty_q[l]) begin
          states_lost = 1'b1;
          tag_faults_allowed++;
          @(negedge clk);
          u_dut.u_lines.inject_key_error(0, l, tag_double_mask());
          u_dut.u_lines.inject_key_error(1, l, tag_double_mask());
          line_found = 1'b1;
        end
      end
      check(line_found, "no dirty line for the identity loss");
      repeat (10) @(posedge clk);
      check(u_dut.surface_lost_q == '1 && unreliable_marks == 1, $sformatf(
            "dirty line loss marked surfaces %b with %0d HiZ marks", u_dut.surface_lost_q, unreliable_marks));
      poisons_before = poison_requests;
      for (int n = 0; n < 16; n++) begin
        int unsigned rs;
        int unsigned rx;
        int unsigned ry;
        random_tile(rs, rx, ry);
        directed.push_back('{CACHE_ENTRY_W'($urandom()), SURF_IDX_W'(rs), TILE_COORD_W'(rx), TILE_COORD_W'(ry)});
      end
      wait_quiet();
      check(poison_requests - poisons_before == 16, $sformatf(
            "16 lookups after the loss gave %0d poison requests", poison_requests - poisons_before));
      check(tag_faults_seen == tag_faults_allowed, $sformatf(
            "%0d tag records for %0d lost identities", tag_faults_seen, tag_faults_allowed));
      for (int unsigned c = 0; c < SURFACES; c++) begin
        fast_clear(c, 0, 0, (1 << surf[c].tiles_x_log2) - 1, (1 << surf[c].tiles_y_log2) - 1, 1'b0, 1'b1);
        foreach (reference[key]) begin
          // Keys of a surface span 16 bytes of tile states per 64 tiles, times 64
          if (key >= tile_key(c, 0) && key < tile_key(c, 0) + 64 + 16 * (addr_t'(1) << (int'(surf[c].tiles_x_log2) +
                                                                                       int'(surf[c].tiles_y_log2)))) begin
            reference[key] = 2'd0;
            poison_allowed.delete(key);
          end
        end
      end
      check(u_dut.surface_lost_q == '0, "a whole-surface clear of every surface ends the lost states");
      states_lost = 1'b0;
      for (int n = 0; n < 16; n++) begin
        int unsigned rs;
        int unsigned rx;
        int unsigned ry;
        random_tile(rs, rx, ry);
        reference[tile_key(rs, index_of(rs, rx, ry))] = 2'd0;
        directed.push_back('{CACHE_ENTRY_W'($urandom()), SURF_IDX_W'(rs), TILE_COORD_W'(rx), TILE_COORD_W'(ry)});
      end
      wait_quiet();
      flush_and_compare(1'b1);
    end

    // Every way of one set holds a line kept after a failed write. A miss in that set writes
    // one of them again until its fourth failed write in a row drops it, and the dropped dirty
    // line marks its own surface only as having lost tile states.
    begin
      addr_t kept[8];
      addr_t index;
      int unsigned marks_before;
      int unsigned dropped;
      int unsigned lines_in_set;
      wz_ttab_update_t u;
      hiz_percent = 0;
      surf[2].tiles_x_log2 = 4'd7;
      surf[2].tiles_y_log2 = 4'd6;
      for (int k = 0; k < 8; k++) begin
        int unsigned tx;
        int unsigned ty;
        for (int y = 0; y < 64; y++) begin
          for (int x = 0; x < 128; x++) begin
            if (index_of(2, x, y) == addr_t'(1024 * k)) begin
              tx = x;
              ty = y;
            end
          end
        end
        index     = index_of(2, tx, ty);
        u.surface = SURF_IDX_W'(2);
        u.tile_x  = TILE_COORD_W'(tx);
        u.tile_y  = TILE_COORD_W'(ty);
        u.state   = wz_tile_state_e'(reference_state(tile_key(2, index)) ^ 2'd1);
        directed_update.push_back(u);
        wait_quiet();
        kept[k] = line_addr(2, index);
        line_writes[kept[k]] = 0;
        line_write_errors[kept[k]] = 0;
      end
      lines_in_set = 0;
      for (int l = 0; l < 128; l++) begin
        if (u_dut.line_state_q[l] == 2 && u_dut.line_dirty_q[l] && u_dut.line_surface_q[l] == 2 &&
            u_dut.line_block_q[l] % 16 == 0 && u_dut.line_block_q[l] < 128) begin
          lines_in_set++;
        end
      end
      check(lines_in_set == 8, $sformatf("%0d dirty lines of surface 2 in set 0", lines_in_set));
      for (int k = 0; k < 8; k++) fail_writes[kept[k]] = 100;
      flush_and_compare(1'b0);
      marks_before = unreliable_marks;
      directed.push_back('{CACHE_ENTRY_W'($urandom()), SURF_IDX_W'(0), TILE_COORD_W'(0), TILE_COORD_W'(0)});
      wait_quiet();
      dropped = 0;
      for (int k = 0; k < 8; k++) begin
        bit resident;
        resident = 1'b0;
        for (int l = 0; l < 128; l++) begin
          if (u_dut.line_state_q[l] != 0 && u_dut.line_surface_q[l] == 2 && u_dut.line_block_q[l] == 16 * k) begin
            resident = 1'b1;
          end
        end
        if (!resident) begin
          dropped++;
          check(line_write_errors[kept[k]] == 4, $sformatf(
                "dropped line %h failed %0d writes", kept[k], line_write_errors[kept[k]]));
          foreach (reference[key]) if (key / 64 == kept[k]) reference.delete(key);
        end
        fail_writes.delete(kept[k]);
      end
      check(dropped == 1, $sformatf("%0d kept lines dropped", dropped));
      check(u_dut.surface_lost_q == SURFACES'(4) && unreliable_marks == marks_before + 1, $sformatf(
            "dropped line marked surfaces %b with %0d HiZ marks", u_dut.surface_lost_q, unreliable_marks - marks_before));
      flush_and_compare(1'b1);
      fast_clear(2, 0, 0, 127, 63, 1'b0, 1'b1);
      foreach (reference[key]) begin
        if (key >= tile_key(2, 0) && key < tile_key(2, 0) + 64 + 16 * (addr_t'(1) << 13)) begin
          reference[key] = 2'd0;
          poison_allowed.delete(key);
        end
      end
      check(u_dut.surface_lost_q == '0, "a whole-surface clear ends the lost states of the dropped line");
      flush_and_compare(1'b1);
    end

    if (!CacheInOrder) begin
      $display("%0d depth-cache answers passed an older lookup", answers_passed);
      check(answers_passed > 100, "too few depth-cache answers out of order");
    end
    $display("lookups %0d, updates %0d, fills %0d, write-backs %0d, paired %0d", lookups_checked,
             updates_taken, fills, writebacks, merges_possible);
    $display("poisoned %0d, HiZ answers poisoned %0d, corrected %0d, ecc faults %0d", poisoned_seen,
             hiz_poisoned_seen, corrected_seen, faults_ecc);
    check(merges_possible != 0, "no write-back was followed by the other line of its beat");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "wz_tile_table_tb failed");
    end
    $finish;
  end

endmodule
