// =============================================================================
// wz_order_tb.sv : Ordering tracker unit testbench
// =============================================================================

module wz_order_tb
  import wz_pkg::*;
#(
    parameter int unsigned QUADS_IN_FLIGHT = 64
);

  localparam int unsigned Ring = 2 * QUADS_IN_FLIGHT;
  localparam int unsigned RingW = $clog2(Ring);
  localparam int unsigned SlotW = $clog2(QUADS_IN_FLIGHT);
  localparam int unsigned HazardW = $clog2(QUADS_IN_FLIGHT);
  localparam int unsigned MaxEntries = 1 << 17;
  localparam int unsigned MaxPackets = 1 << 15;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned WatchdogBound = 1000;
  localparam int unsigned OverdueLatency = 3000;
  // Three flips per thousand cycles reach every bit of every copy many times per run. The
  // earlier rate of thirty spent most of the test's time in the votes that each flip wakes.
  localparam int unsigned RingFlipPerMille = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                                          cache_order_alloc_valid;
  logic                                          order_cache_alloc_ready;
  wz_desc_t                                      cache_order_alloc_desc;
  logic              [TAG_W-1:0]                 order_cache_alloc_tag;
  logic              [TAG_W-1:0]                 order_all_ring_head;
  logic              [LANES-1:0]                 split_order_hz_valid;
  wz_hazard_req_t    [LANES-1:0]                 split_order_hz_req;
  logic              [LANES-1:0]                 order_split_hz_grant;
  logic              [LANES-1:0][    SLOT_W-1:0] order_split_slot;
  logic              [LANES-1:0]                 early_order_result_valid;
  logic                                          order_early_result_ready;
  wz_early_result_t  [LANES-1:0]                 early_order_result;
  logic                                          shd_issue_valid;
  logic                                          shd_issue_ready;
  logic              [LANES-1:0]                 shd_issue_lane_valid;
  wz_shader_issue_t  [LANES-1:0]                 shd_issue_quad;
  logic                                          shd_return_valid;
  logic                                          shd_return_ready;
  logic              [LANES-1:0]                 shd_return_lane_valid;
  wz_shader_return_t [LANES-1:0]                 shd_return_quad;
  logic              [LANES-1:0]                 order_late_req_valid;
  logic                                          late_order_req_ready;
  wz_late_req_t      [LANES-1:0]                 order_late_req;
  logic              [LANES-1:0]                 late_order_result_valid;
  wz_late_result_t   [LANES-1:0]                 late_order_result;
  logic              [LANES-1:0]                 late_order_hz_dec_valid;
  wz_hazard_req_t    [LANES-1:0]                 late_order_hz_dec;
  logic                                          cbe_valid;
  logic                                          cbe_ready;
  logic              [LANES-1:0]                 cbe_lane_valid;
  wz_cbe_quad_t      [LANES-1:0]                 cbe_quad;
  logic              [LANES-1:0]                 order_front_release_valid;
  logic              [LANES-1:0][DRAW_IDX_W-1:0] order_front_release_draw;
  logic                                          order_ctrl_marker_valid;
  wz_event_e                                     order_ctrl_marker_code;
  logic                                          order_ctrl_marker_flag;
  logic              [     31:0]                 order_ctrl_marker_arg;
  logic                                          order_ctrl_passed_valid;
  logic              [      6:0]                 order_ctrl_passed_samples;
  logic              [     31:0]                 ctrl_all_watchdog_bound;
  logic                                          ctrl_all_abort_discard;
  logic                                          order_ctrl_fault_valid;
  logic                                          ctrl_order_fault_ready;
  wz_fault_rec_t                                 order_ctrl_fault;
  logic              [      1:0]                 order_ctrl_fault_lost;
  logic              [      7:0]                 order_ctrl_quads_issued;
  logic                                          order_ctrl_ecc_corrected;
  logic                                          order_ctrl_idle;

  // Reset-done flag, as the top level's reset synchronizer gives it
  logic reset_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done <= 1'b0;
    end else begin
      reset_done <= 1'b1;
    end
  end

  wz_order_tracker #(
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .reset_done               (reset_done),
      .cache_order_alloc_valid  (cache_order_alloc_valid),
      .order_cache_alloc_ready  (order_cache_alloc_ready),
      .cache_order_alloc_desc   (cache_order_alloc_desc),
      .order_cache_alloc_tag    (order_cache_alloc_tag),
      .order_all_ring_head      (order_all_ring_head),
      .split_order_hz_valid     (split_order_hz_valid),
      .split_order_hz_req       (split_order_hz_req),
      .order_split_hz_grant     (order_split_hz_grant),
      .order_split_slot         (order_split_slot),
      .early_order_result_valid (early_order_result_valid),
      .order_early_result_ready (order_early_result_ready),
      .early_order_result       (early_order_result),
      .shd_issue_valid          (shd_issue_valid),
      .shd_issue_ready          (shd_issue_ready),
      .shd_issue_lane_valid     (shd_issue_lane_valid),
      .shd_issue_quad           (shd_issue_quad),
      .shd_return_valid         (shd_return_valid),
      .shd_return_ready         (shd_return_ready),
      .shd_return_lane_valid    (shd_return_lane_valid),
      .shd_return_quad          (shd_return_quad),
      .order_late_req_valid     (order_late_req_valid),
      .late_order_req_ready     (late_order_req_ready),
      .order_late_req           (order_late_req),
      .late_order_result_valid  (late_order_result_valid),
      .late_order_result        (late_order_result),
      .late_order_hz_dec_valid  (late_order_hz_dec_valid),
      .late_order_hz_dec        (late_order_hz_dec),
      .cbe_valid                (cbe_valid),
      .cbe_ready                (cbe_ready),
      .cbe_lane_valid           (cbe_lane_valid),
      .cbe_quad                 (cbe_quad),
      .order_front_release_valid(order_front_release_valid),
      .order_front_release_draw (order_front_release_draw),
      .order_ctrl_marker_valid  (order_ctrl_marker_valid),
      .order_ctrl_marker_code   (order_ctrl_marker_code),
      .order_ctrl_marker_flag   (order_ctrl_marker_flag),
      .order_ctrl_marker_arg    (order_ctrl_marker_arg),
      .order_ctrl_passed_valid  (order_ctrl_passed_valid),
      .order_ctrl_passed_samples(order_ctrl_passed_samples),
      .ctrl_all_watchdog_bound  (ctrl_all_watchdog_bound),
      .ctrl_all_abort_discard   (ctrl_all_abort_discard),
      .order_ctrl_fault_valid   (order_ctrl_fault_valid),
      .ctrl_order_fault_ready   (ctrl_order_fault_ready),
      .order_ctrl_fault         (order_ctrl_fault),
      .order_ctrl_fault_lost    (order_ctrl_fault_lost),
      .order_ctrl_quads_issued  (order_ctrl_quads_issued),
      .order_ctrl_ecc_corrected (order_ctrl_ecc_corrected),
      .order_ctrl_idle          (order_ctrl_idle)
  );

  // ===========================================================================
  // Test configuration
  // ===========================================================================

  typedef struct {
    string       name;
    int unsigned packets;
    int unsigned marker_pct;
    int unsigned early_pct;
    int unsigned reject_pct;
    int unsigned kill_pct;
    int unsigned tile_span;
    int unsigned needs_tile_pct;
    int unsigned one_quad_pct;
    int unsigned fill_max;
    int unsigned shader_max;
    int unsigned issue_ready_pct;
    int unsigned late_ready_pct;
    int unsigned cbe_ready_pct;
    int unsigned fault_ready_pct;
    int unsigned alloc_pct;
    bit          alias_tiles;
    bit          old_packet_first;
    int unsigned bad_returns;
    int unsigned overdue_quads;
    int unsigned payload_errors;
    int unsigned return_errors;
    bit          hazard_error;
    bit          recovery;
    int unsigned reset_at;
    int unsigned abort_at;
    int unsigned watchdog_bound;
    bit          stale_returns;
  } test_cfg_t;

  test_cfg_t cfg;

  // ===========================================================================
  // Reference state, indexed by sequence number from the last reset
  // ===========================================================================

  typedef struct {
    bit                             marker;
    wz_event_e                      marker_code;
    bit                             marker_flag;
    logic [31:0]                    marker_arg;
    logic [SURF_IDX_W-1:0]          surface;
    logic [TILE_COORD_W-1:0]        tile_x;
    logic [TILE_COORD_W-1:0]        tile_y;
    logic [QUAD_IDX_W-1:0]          quad_idx;
    wz_test_mode_e                  mode;
    bit                             needs_tile;
    bit                             counted;
    logic [DRAW_IDX_W-1:0]          draw_idx;
    bit                             granted;
    bit                             resulted;
    bit                             killed;
    wz_early_result_t               result;
    bit                             issued;
    bit                             returned;
    int unsigned                    latency;
    logic [QUAD_PIXELS*FLOAT_W-1:0] depth;
    logic [QUAD_PIXELS-1:0]         discard;
    bit                             corrupt;
    bit                             late_done;
    logic [QUAD_COV_W-1:0]          final_cov;
    bit                             final_poison;
    longint unsigned                issue_cycle;
    bit                             abort_window;
    bit                             late_aborted;
    logic [SHADER_TAG_W-1:0]        shader_tag;
  } entry_t;

  typedef struct {
    int unsigned     first_seq;
    int unsigned     quads;
    int unsigned     next_rank;
    int unsigned     queue;
    longint unsigned ready_cycle;
    bit              single;
  } packet_t;

  entry_t          entry                [MaxEntries];
  packet_t         packet               [MaxPackets];
  int unsigned     queue_list           [         2]   [$];
  int unsigned     seq_tail;
  int unsigned     packets_sent;
  longint unsigned queue_ready          [         2];
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned     errors;
  int unsigned     test_errors_at_start;
  bit              running;
  bit              verbose;

  // Checks on the order of accesses per exact position
  int unsigned     pending_counted      [int unsigned] [$];
  int unsigned     last_late_update     [int unsigned];

  // Expected faults
  typedef struct {
    wz_fault_cause_e   cause;
    logic [ADDR_W-1:0] addr;
  } fault_exp_t;
  fault_exp_t      fault_expected        [          $];
  fault_exp_t      fault_allowed         [          $];
  int unsigned     faults_seen;
  int unsigned     faults_lost;
  longint unsigned watchdog_late_max;

  // A hazard record names the quad that read the entry, so any position of that entry matches
  function automatic bit fault_matches(input fault_exp_t expected, input wz_fault_rec_t record);
    if (expected.cause != record.cause) return 1'b0;
    if (record.cause != FAULT_PARITY_HAZARD) return expected.addr == record.addr;
    return record.addr[ADDR_W-1:QUAD_IDX_W] == '0 && record.draw_idx == '0 &&
        ADDR_W'(spec_hash(record.surface, record.tile_x, record.tile_y, record.addr[QUAD_IDX_W-1:0])) ==
        expected.addr;
  endfunction

  // Counters
  int unsigned     cbe_seq;
  int unsigned     late_seq;
  int unsigned     marker_seq;
  longint unsigned passed_expected;
  longint unsigned passed_seen;
  int unsigned     release_expected      [DRAW_STATES];
  int unsigned     release_seen          [DRAW_STATES];
  int unsigned     cover_alloc_full;
  int unsigned     cover_window_refused;
  int unsigned     cover_hazard_wait;
  int unsigned     cover_head_pass;
  int unsigned     cover_lane1_forward;
  int unsigned     cover_return_one_lane;
  int unsigned     cover_early_conflict;
  int unsigned     cover_recovery;
  int unsigned     cover_aborted;
  int unsigned     cover_abort_killed;
  bit              abort_seen;

  // Recovery episode: 1 packet allocated, 2 head entry corrupted, 3 second entry corrupted
  int unsigned     episode_step;
  int unsigned     episode_seq;

  function automatic entry_t blank_entry();
    entry_t e;
    e.marker       = 1'b0;
    e.marker_code  = EVT_NOP;
    e.marker_flag  = 1'b0;
    e.marker_arg   = '0;
    e.surface      = '0;
    e.tile_x       = '0;
    e.tile_y       = '0;
    e.quad_idx     = '0;
    e.mode         = MODE_EARLY;
    e.needs_tile   = 1'b0;
    e.counted      = 1'b0;
    e.draw_idx     = '0;
    e.granted      = 1'b0;
    e.resulted     = 1'b0;
    e.killed       = 1'b0;
    e.result       = '0;
    e.issued       = 1'b0;
    e.returned     = 1'b0;
    e.latency      = 0;
    e.depth        = '0;
    e.discard      = '0;
    e.corrupt      = 1'b0;
    e.late_done    = 1'b0;
    e.final_cov    = '0;
    e.final_poison = 1'b0;
    e.issue_cycle  = 0;
    e.abort_window = 1'b0;
    e.late_aborted = 1'b0;
    e.shader_tag   = '0;
    return e;
  endfunction

  function automatic void fail(input string message);
    errors++;
    $display("[%0d] ERROR %s: %s", cycle, cfg.name, message);
  endfunction

  function automatic int unsigned position_key(input int unsigned seq);
    return {entry[seq].surface, entry[seq].tile_x, entry[seq].tile_y, entry[seq].quad_idx};
  endfunction

  // Seq of the youngest allocated entry carrying this tag
  function automatic int unsigned seq_of_tag(input logic [TAG_W-1:0] tag);
    int unsigned distance;
    distance = (seq_tail - 1 - int'(tag)) % Ring;
    return seq_tail - 1 - distance;
  endfunction

  function automatic int unsigned urange(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Hash written from the specification of the hazard table index
  function automatic logic [HazardW-1:0] spec_hash(
      input logic [SURF_IDX_W-1:0] surface, input logic [TILE_COORD_W-1:0] tile_x,
      input logic [TILE_COORD_W-1:0] tile_y, input logic [QUAD_IDX_W-1:0] quad_idx);
    logic [29:0] key;
    logic [HazardW-1:0] hash;
    key = '0;
    key[3:0] = quad_idx;
    for (int b = 0; b < 12; b++) begin
      key[4+2*b] = tile_x[b];
      key[5+2*b] = tile_y[b];
    end
    key[29:28] = surface;
    hash = '0;
    for (int b = 0; b < 30; b++) begin
      hash[b%HazardW] ^= key[b];
    end
    return hash;
  endfunction

  // ===========================================================================
  // Allocation driver
  // ===========================================================================

  logic [TILE_COORD_W-1:0] alias_tile_x[2];
  logic [TILE_COORD_W-1:0] alias_tile_y[2];

  function automatic void pick_tile(output logic [TILE_COORD_W-1:0] tile_x,
                                    output logic [TILE_COORD_W-1:0] tile_y,
                                    output logic [SURF_IDX_W-1:0] surface);
    if (cfg.alias_tiles) begin
      int unsigned which;
      which   = $urandom % 2;
      tile_x  = alias_tile_x[which];
      tile_y  = alias_tile_y[which];
      surface = '0;
    end else begin
      tile_x  = TILE_COORD_W'(100 + ($urandom % cfg.tile_span));
      tile_y  = TILE_COORD_W'(40 + ($urandom % cfg.tile_span));
      surface = SURF_IDX_W'($urandom % 2);
    end
  endfunction

  // The key bits 4 and 4 + HazardW cancel in the hash, and bit 4 is tile_x[0],
  // so the two alias tiles land in different queues
  function automatic void make_alias_tiles();
    logic [29:0] key;
    alias_tile_x[0] = 12'd200;
    alias_tile_y[0] = 12'd64;
    key = '0;
    for (int b = 0; b < 12; b++) begin
      key[4+2*b] = alias_tile_x[0][b];
      key[5+2*b] = alias_tile_y[0][b];
    end
    key[4] ^= 1'b1;
    key[4+HazardW] ^= 1'b1;
    for (int b = 0; b < 12; b++) begin
      alias_tile_x[1][b] = key[4+2*b];
      alias_tile_y[1][b] = key[5+2*b];
    end
  endfunction

  wz_desc_t    alloc_desc_next;
  int unsigned alloc_quads     [$];
  bit          alloc_pending;

  function automatic void build_descriptor();
    wz_desc_t desc;
    logic [TILE_QUADS-1:0] mask;
    int unsigned count;
    int unsigned roll;
    desc = '0;
    alloc_quads.delete();
    if (cfg.recovery) begin
      // Even tile coordinates keep the packet in queue 0, with no fill wait
      desc.tile_x     = TILE_COORD_W'(2 * (30 + 3 * packets_sent));
      desc.tile_y     = TILE_COORD_W'(2 * (packets_sent % 8));
      mask            = 16'h0003 << (2 * (packets_sent % 8));
      desc.test_mode  = MODE_LATE;
      desc.needs_tile = 1'b1;
    end else if (cfg.old_packet_first && packets_sent == 0) begin
      desc.tile_x = 12'd7;
      desc.tile_y = 12'd0;
      mask = 16'hFFFF;
      desc.test_mode = MODE_LATE;
      desc.needs_tile = 1'b1;
    end else if (chance(cfg.marker_pct)) begin
      desc.is_marker   = 1'b1;
      roll             = $urandom % 3;
      desc.marker_code = (roll == 0) ? EVT_QUERY_BEGIN : ((roll == 1) ? EVT_QUERY_END : EVT_FENCE);
      desc.marker_flag = 1'($urandom);
      desc.marker_arg  = $urandom;
      desc.quad_count  = 5'd1;
      alloc_desc_next  = desc;
      return;
    end else begin
      logic [SURF_IDX_W-1:0] surface;
      pick_tile(desc.tile_x, desc.tile_y, surface);
      desc.surface = surface;
      count = chance(20) ? 16 : urange(1, 16);
      mask = '0;
      while ($countones(
          mask
      ) < count) begin
        mask[$urandom%16] = 1'b1;
      end

      // Single-quad packets on two quads put one position in both lanes of a cycle
      if (chance(cfg.one_quad_pct)) mask = 16'(1) << ($urandom % 2);
      roll = $urandom % 100;
      desc.test_mode = (roll < cfg.early_pct) ? MODE_EARLY :
          ((roll < cfg.early_pct + cfg.reject_pct) ? MODE_EARLY_REJECT : MODE_LATE);
      desc.needs_tile = chance(cfg.needs_tile_pct);
    end
    desc.quad_mask    = mask;
    desc.quad_count   = 5'($countones(mask));
    desc.draw_idx     = DRAW_IDX_W'($urandom);
    desc.samples_log2 = 2'($urandom);
    for (int q = 0; q < TILE_QUADS; q++) begin
      if (mask[q]) alloc_quads.push_back(q);
    end
    alloc_desc_next = desc;
  endfunction

  task automatic drive_alloc();
    if (cache_order_alloc_valid && order_cache_alloc_ready) begin
      wz_desc_t desc;
      desc = cache_order_alloc_desc;
      if (order_cache_alloc_tag != TAG_W'(seq_tail % Ring)) begin
        fail($sformatf("allocation tag %0d, expected %0d", order_cache_alloc_tag, seq_tail % Ring));
      end
      if (desc.is_marker) begin
        entry[seq_tail]             = blank_entry();
        entry[seq_tail].marker      = 1'b1;
        entry[seq_tail].marker_code = desc.marker_code;
        entry[seq_tail].marker_flag = desc.marker_flag;
        entry[seq_tail].marker_arg  = desc.marker_arg;
        seq_tail++;
      end else begin
        int unsigned pkt;
        int unsigned queue;
        pkt                   = packets_sent;
        queue                 = (desc.tile_x[0] ^ desc.tile_y[0]);
        packet[pkt].first_seq = seq_tail;
        packet[pkt].quads     = desc.quad_count;
        packet[pkt].next_rank = 0;
        packet[pkt].queue     = queue;
        packet[pkt].single    = (desc.samples_log2 == 2'd3);
        if (queue == 1) begin
          longint unsigned fill;
          fill = (cfg.old_packet_first && pkt == 0) ? 64'(4 * QUADS_IN_FLIGHT) : 64'(urange(0, cfg.fill_max));
          queue_ready[1] = (cycle + fill > queue_ready[1]) ? cycle + fill : queue_ready[1];
        end else begin
          queue_ready[0] = cycle;
        end
        packet[pkt].ready_cycle = queue_ready[queue];
        foreach (alloc_quads[r]) begin
          entry[seq_tail]            = blank_entry();
          entry[seq_tail].surface    = desc.surface;
          entry[seq_tail].tile_x     = desc.tile_x;
          entry[seq_tail].tile_y     = desc.tile_y;
          entry[seq_tail].quad_idx   = QUAD_IDX_W'(alloc_quads[r]);
          entry[seq_tail].mode       = desc.test_mode;
          entry[seq_tail].needs_tile = desc.needs_tile;
          entry[seq_tail].counted    = desc.needs_tile && (desc.test_mode != MODE_EARLY);
          entry[seq_tail].draw_idx   = desc.draw_idx;
          entry[seq_tail].abort_window = abort_seen;
          seq_tail++;
        end
        queue_list[queue].push_back(pkt);
        packets_sent++;
        if (cfg.recovery) begin
          episode_seq  = packet[pkt].first_seq;
          episode_step = 1;
        end
      end
      alloc_pending = 1'b0;
    end else if (cache_order_alloc_valid) begin
      cover_alloc_full++;
    end

    if (!alloc_pending && packets_sent < cfg.packets && seq_tail + 16 < MaxEntries &&
        (!cfg.recovery || drained())) begin
      build_descriptor();
      alloc_pending = 1'b1;
    end
    if (alloc_pending && (cache_order_alloc_valid || chance(cfg.alloc_pct))) begin
      cache_order_alloc_valid <= 1'b1;
      cache_order_alloc_desc  <= alloc_desc_next;
    end else begin
      cache_order_alloc_valid <= 1'b0;
    end
  endtask

  // ===========================================================================
  // Split model: two queues, oldest head first, switch after a refusal
  // ===========================================================================

  logic        [LANES-1:0] present_valid;
  int unsigned             present_seq   [LANES];
  int                      present_queue;
  int                      refused_queue;

  task automatic split_grant_sample();
    for (int l = 0; l < LANES; l++) begin
      if (present_valid[l] && order_split_hz_grant[l]) begin
        int unsigned seq;
        int unsigned key;
        int unsigned pkt;
        seq = present_seq[l];
        key = position_key(seq);
        if (order_split_slot[l] != SLOT_W'(seq % QUADS_IN_FLIGHT)) begin
          fail($sformatf("slot %0d for seq %0d", order_split_slot[l], seq));
        end
        if (entry[seq].granted) fail($sformatf("seq %0d granted twice", seq));
        entry[seq].granted = 1'b1;

        // An access must follow every older pending late update of its position
        if (entry[seq].needs_tile && pending_counted.exists(key)) begin
          foreach (pending_counted[key][i]) begin
            int unsigned older;
            older = pending_counted[key][i];
            if (older < seq && !entry[older].corrupt && !entry[older].abort_window) begin
              fail($sformatf("seq %0d granted before the late update of seq %0d at its position", seq, older
                   ));
            end
          end
        end
        if (entry[seq].counted) pending_counted[key].push_back(seq);
        if (dut.u_hazard.req_busy[l]) fail("grant of a lane the table holds");
        if (entry[seq].needs_tile && dut.u_hazard.req_nonzero[l]) cover_head_pass++;
        early_accept(seq);
        last_progress = cycle;
        pkt = queue_list[present_queue][0];
        packet[pkt].next_rank++;
        if (packet[pkt].next_rank == packet[pkt].quads) begin
          void'(queue_list[present_queue].pop_front());
        end
      end
    end
    if (present_valid[1] && order_split_hz_grant[0] && !order_split_hz_grant[1] &&
        dut.u_hazard.lane1_forward) begin
      cover_lane1_forward++;
    end
    if (present_valid[0] && !order_split_hz_grant[0]) begin
      refused_queue = present_queue;
      if (dut.u_hazard.req_busy[0]) cover_hazard_wait++;
      if (!dut.u_hazard.req_in_window[0]) cover_window_refused++;
    end else begin
      refused_queue = -1;
    end
  endtask

  function automatic bit queue_available(input int unsigned queue);
    if (queue_list[queue].size() == 0) return 1'b0;
    return packet[queue_list[queue][0]].ready_cycle <= cycle;
  endfunction

  function automatic int unsigned queue_next_seq(input int unsigned queue);
    int unsigned pkt;
    pkt = queue_list[queue][0];
    return packet[pkt].first_seq + packet[pkt].next_rank;
  endfunction

  task automatic split_present();
    int choice;
    wz_hazard_req_t [LANES-1:0] req;
    logic [LANES-1:0] valid;
    choice = -1;
    if (queue_available(0) && queue_available(1)) begin
      choice = (queue_next_seq(0) < queue_next_seq(1)) ? 0 : 1;
      if (refused_queue == choice) choice = 1 - choice;
    end else if (queue_available(0)) begin
      choice = 0;
    end else if (queue_available(1)) begin
      choice = 1;
    end
    valid = '0;
    req   = '0;
    if (choice >= 0 && chance(90)) begin
      int unsigned pkt;
      pkt = queue_list[choice][0];
      for (int l = 0; l < LANES; l++) begin
        int unsigned rank;
        int unsigned seq;
        bit          usable;
        rank   = packet[pkt].next_rank + l;
        usable = rank < packet[pkt].quads && !(l == 1 && packet[pkt].single);
        seq    = packet[pkt].first_seq + rank;

        // Lane 1 may carry the first quad of the next packet of the same queue
        if (l == 1 && !usable && !packet[pkt].single && rank == packet[pkt].quads &&
            queue_list[choice].size() > 1 && chance(
                50
            )) begin
          int unsigned next_pkt;
          next_pkt = queue_list[choice][1];
          if (packet[next_pkt].ready_cycle <= cycle && !packet[next_pkt].single) begin
            usable = 1'b1;
            seq    = packet[next_pkt].first_seq;
          end
        end
        if (usable) begin
          valid[l]           = 1'b1;
          present_seq[l]     = seq;
          req[l].tag         = TAG_W'(seq % Ring);
          req[l].surface     = entry[seq].surface;
          req[l].tile_x      = entry[seq].tile_x;
          req[l].tile_y      = entry[seq].tile_y;
          req[l].quad_idx    = entry[seq].quad_idx;
          req[l].test_mode   = entry[seq].mode;
          req[l].needs_tile  = entry[seq].needs_tile;
          req[l].late_update = entry[seq].counted;
        end
      end
      present_queue = choice;
    end
    present_valid = valid;
    split_order_hz_valid <= valid;
    split_order_hz_req   <= req;
  endtask

  // ===========================================================================
  // Early test model: in order, random latency and kills
  // ===========================================================================

  typedef struct {
    int unsigned     seq;
    longint unsigned ready_cycle;
  } timed_t;

  timed_t                  early_fifo       [    $];
  logic        [LANES-1:0] early_present;
  int unsigned             early_present_seq[LANES];

  function automatic void early_accept(input int unsigned seq);
    wz_early_result_t result;
    timed_t item;
    bit killed;
    killed             = chance(cfg.kill_pct);
    result             = '0;
    result.tag         = TAG_W'(seq % Ring);
    result.slot        = SLOT_W'(seq % QUADS_IN_FLIGHT);
    result.killed      = killed;
    result.needs_late  = (entry[seq].mode != MODE_EARLY);
    result.cache_entry = CACHE_ENTRY_W'($urandom);
    result.tile_x      = entry[seq].tile_x;
    result.tile_y      = entry[seq].tile_y;
    result.quad_idx    = entry[seq].quad_idx;
    result.surface     = entry[seq].surface;
    result.draw_idx    = entry[seq].draw_idx;
    result.test_mode   = entry[seq].mode;
    result.back_facing = 1'($urandom);
    result.poisoned    = chance(2);
    result.pinned      = 1'($urandom);
    result.coverage    = killed ? '0 : ($urandom | 32'h1);
    result.plane_a     = {4'($urandom), 32'($urandom)};
    result.plane_b     = $urandom;
    result.plane_c     = $urandom;
    entry[seq].killed  = killed;
    entry[seq].result  = result;
    item.seq           = seq;
    item.ready_cycle   = cycle + urange(2, 10);
    early_fifo.push_back(item);
  endfunction

  task automatic early_drive();
    wz_early_result_t [LANES-1:0] data;
    logic [LANES-1:0] valid;
    if (early_present != '0 && order_early_result_ready) begin
      for (int l = 0; l < LANES; l++) begin
        if (early_present[l]) begin
          int unsigned seq;
          seq = early_present_seq[l];
          entry[seq].resulted = 1'b1;
          void'(early_fifo.pop_front());
          if (entry[seq].killed && entry[seq].counted) begin
            int unsigned key;
            key = position_key(seq);
            foreach (pending_counted[key][i]) begin
              if (pending_counted[key][i] == seq) begin
                pending_counted[key].delete(i);
                break;
              end
            end
          end
        end
      end
      if (early_present == 2'b11 && !entry[early_present_seq[0]].killed &&
          !entry[early_present_seq[1]].killed &&
          (early_present_seq[0] % 2) == (early_present_seq[1] % 2)) begin
        cover_early_conflict++;
      end
      early_present = '0;
      last_progress = cycle;
    end
    if (early_present == '0) begin
      valid = '0;
      data  = '0;
      for (int l = 0; l < LANES; l++) begin
        if (early_fifo.size() > l && early_fifo[l].ready_cycle <= cycle && (l == 0 || chance(70))) begin
          if (l == 0 || valid[0]) begin
            if (ctrl_all_abort_discard && !entry[early_fifo[l].seq].killed) begin
              entry[early_fifo[l].seq].killed          = 1'b1;
              entry[early_fifo[l].seq].result.killed   = 1'b1;
              entry[early_fifo[l].seq].result.coverage = '0;
              cover_abort_killed++;
            end
            valid[l]             = 1'b1;
            data[l]              = entry[early_fifo[l].seq].result;
            early_present_seq[l] = early_fifo[l].seq;
          end
        end
      end
      early_present = valid;
      early_order_result_valid <= valid;
      early_order_result       <= data;
    end
  endtask

  // ===========================================================================
  // Shader model: random latency, out-of-order return, bad tags
  // ===========================================================================

  timed_t          shader_pending [$];
  logic [SHADER_TAG_W-1:0] stale_tags[$];
  longint unsigned stale_deadline;
  int unsigned     cover_stale_alias;
  logic [TAG_EPOCH_W-1:0] epoch_seen;
  logic [TAG_EPOCH_W-1:0] epoch_before;
  bit              epoch_known;
  bit              epoch_before_known;

  // Every quad of one reset segment carries the same epoch, and a new segment a different one
  function automatic void check_epoch(input logic [SHADER_TAG_W-1:0] tag);
    logic [TAG_EPOCH_W-1:0] epoch;
    epoch = tag[SHADER_TAG_W-1:TAG_W];
    if (!epoch_known) begin
      if (epoch_before_known && epoch == epoch_before) begin
        fail($sformatf("tag epoch %0d unchanged across a reset", epoch));
      end
      epoch_seen  = epoch;
      epoch_known = 1'b1;
    end else if (epoch != epoch_seen) begin
      fail($sformatf("tag epoch %0d, earlier quads of this segment had %0d", epoch, epoch_seen));
    end
  endfunction
  int unsigned     bad_left;
  int unsigned     overdue_left;
  longint unsigned bad_next_cycle;

  task automatic shader_issue_sample();
    if (shd_issue_valid && shd_issue_ready) begin
      last_progress = cycle;
      for (int l = 0; l < LANES; l++) begin
        if (shd_issue_lane_valid[l]) begin
          int unsigned seq;
          timed_t item;
          seq = seq_of_tag(shd_issue_quad[l].tag);
          if (!entry[seq].resulted || entry[seq].killed || entry[seq].marker) begin
            fail($sformatf("issue of seq %0d, which has no surviving early result", seq));
          end
          if (entry[seq].issued) fail($sformatf("seq %0d issued twice", seq));
          if (shd_issue_quad[l].coverage != entry[seq].result.coverage ||
              shd_issue_quad[l].tile_x != entry[seq].tile_x || shd_issue_quad[l].tile_y != entry[seq].tile_y ||
              shd_issue_quad[l].quad_idx != entry[seq].quad_idx ||
              shd_issue_quad[l].draw_idx != entry[seq].draw_idx) begin
            fail($sformatf("issue payload of seq %0d", seq));
          end
          check_epoch(shd_issue_quad[l].tag);
          entry[seq].issued      = 1'b1;
          entry[seq].issue_cycle = cycle;
          entry[seq].shader_tag  = shd_issue_quad[l].tag;
          if (overdue_left > 0 && chance(5)) begin
            overdue_left--;
            entry[seq].latency = OverdueLatency;
            fault_expected.push_back('{FAULT_WATCHDOG, ADDR_W'(shd_issue_quad[l].tag)});
          end else begin
            entry[seq].latency = urange(1, cfg.shader_max);
          end
          item.seq         = seq;
          item.ready_cycle = cycle + entry[seq].latency;
          shader_pending.push_back(item);
        end
      end
    end
    shd_issue_ready <= chance(cfg.issue_ready_pct);
  endtask

  task automatic shader_return_drive();
    int unsigned due[$];
    wz_shader_return_t [LANES-1:0] quad;
    logic [LANES-1:0] lanes;
    foreach (shader_pending[i]) begin
      if (shader_pending[i].ready_cycle <= cycle && due.size() < 8) due.push_back(i);
    end
    due.shuffle();
    lanes = '0;
    quad  = '0;
    if (due.size() > 0 && chance(85)) begin
      int unsigned take;
      int unsigned chosen[$];
      take = (due.size() > 1 && chance(60)) ? 2 : 1;
      for (int k = 0; k < take; k++) chosen.push_back(due[k]);
      for (int k = 0; k < take; k++) begin
        int unsigned lane;
        int unsigned seq;
        lane = (take == 2) ? k : ($urandom % 2);
        seq  = shader_pending[chosen[k]].seq;
        if (take == 1 && lane == 1) cover_return_one_lane++;
        entry[seq].returned = 1'b1;
        entry[seq].depth    = {$urandom, $urandom, $urandom, $urandom};
        entry[seq].discard  = chance(30) ? 4'($urandom) : 4'd0;
        lanes[lane]         = 1'b1;
        quad[lane].tag      = entry[seq].shader_tag;
        quad[lane].depth    = entry[seq].depth;
        quad[lane].discard  = entry[seq].discard;
        schedule_return_error(seq, lane);
      end
      chosen.sort();
      for (int k = take - 1; k >= 0; k--) shader_pending.delete(chosen[k]);
      last_progress = cycle;
    end
    // A duplicate goes on lane 1 behind its good copy; a quad not yet granted or a
    // tag beyond the ring stands for a tag that is not outstanding
    if (bad_left > 0 && cycle >= bad_next_cycle && lanes != 2'b11 && lanes != 2'b10 && chance(20)) begin
      int unsigned lane;
      logic [SHADER_TAG_W-1:0] tag;
      bit usable;
      usable = 1'b1;
      if (lanes == 2'b01) begin
        lane = 1;
        tag  = quad[0].tag;
      end else if (Ring < (1 << TAG_W) && chance(50)) begin
        lane = $urandom % 2;
        tag  = {epoch_seen, TAG_W'(Ring + ($urandom % ((1 << TAG_W) - Ring)))};
      end else begin
        lane   = $urandom % 2;
        tag    = {epoch_seen, TAG_W'((seq_tail - 1) % Ring)};
        usable = seq_tail > 0 && !entry[seq_tail-1].marker && !entry[seq_tail-1].granted;
      end
      if (usable) begin
        lanes[lane]        = 1'b1;
        quad[lane].tag     = tag;
        quad[lane].depth   = '1;
        quad[lane].discard = '1;
        fault_expected.push_back('{FAULT_BAD_RETURN, ADDR_W'(tag)});
        bad_left--;
        bad_next_cycle = cycle + urange(1, 40);
      end
    end

    // A return from before the reset goes out once a new quad holds its ring tag, or late in the run
    if (stale_tags.size() != 0 && cycle >= bad_next_cycle && lanes != 2'b11 && lanes != 2'b10) begin
      int unsigned             seq;
      logic [SHADER_TAG_W-1:0] tag;
      bit                      aliased;
      tag     = stale_tags[0];
      seq     = seq_of_tag(TAG_W'(tag));
      aliased = seq_tail > 0 && seq < seq_tail && entry[seq].issued && !entry[seq].returned &&
          entry[seq].shader_tag[TAG_W-1:0] == tag[TAG_W-1:0];
      if (aliased || cycle >= stale_deadline) begin
        int unsigned lane;
        lane               = (lanes == 2'b01) ? 1 : 0;
        lanes[lane]        = 1'b1;
        quad[lane].tag     = tag;
        quad[lane].depth   = '1;
        quad[lane].discard = '0;
        fault_expected.push_back('{FAULT_BAD_RETURN, ADDR_W'(tag)});
        void'(stale_tags.pop_front());
        if (aliased) cover_stale_alias++;
        bad_next_cycle = cycle + urange(2, 12);
      end
    end

    shd_return_valid      <= (lanes != '0);
    shd_return_lane_valid <= lanes;
    shd_return_quad       <= quad;
  endtask

  // ===========================================================================
  // Parity injection
  // ===========================================================================

  typedef struct {
    longint unsigned at_cycle;
    int unsigned     seq;
    int unsigned     lane;
  } inject_t;

  inject_t     inject_list  [$];
  int unsigned ring_flips;
  int unsigned ring_fixed_seen;
  bit          ring_flip_on;
  bit [2:0][7:0] ring_flip_bits;
  int unsigned packet_pct;
  int unsigned payload_left;
  int unsigned return_left;
  bit          hazard_left;

  function automatic bit older_unreturned(input int unsigned seq);
    for (int unsigned s = (seq > Ring) ? seq - Ring : 0; s < seq; s++) begin
      if (!entry[s].marker && !entry[s].killed && !entry[s].returned) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void schedule_return_error(input int unsigned seq, input int unsigned lane);
    if (return_left > 0 && !entry[seq].corrupt && entry[seq].result.needs_late && older_unreturned(
            seq
        ) && chance(
            20
        )) begin
      inject_t item;
      item.at_cycle = cycle + 3;
      item.seq      = seq;
      item.lane     = lane;
      inject_list.push_back(item);
      entry[seq].corrupt = 1'b1;
      fault_expected.push_back('{FAULT_PARITY_ORDER, ADDR_W'(seq % Ring)});
      return_left--;
      if (verbose) $display("[%0d] return error seq %0d lane %0d", cycle, seq, lane);
    end
  endfunction

  task automatic inject_errors();
    // One or two bits of one copy of a random slot word, in every copy and flag over a run.
    // Each flip must be outvoted and rewritten, so it is counted once and changes nothing.
    if (order_ctrl_ecc_corrected) ring_fixed_seen++;
    if (ring_flip_on && ($urandom % 1000) < RingFlipPerMille) begin
      int unsigned       slot;
      int unsigned       copy;
      logic        [7:0] mask;
      slot = $urandom % QUADS_IN_FLIGHT;
      copy = $urandom % 3;
      mask = 8'(1) << ($urandom % 8);
      if (chance(50)) mask = mask | (8'(1) << ($urandom % 8));
      // On the falling edge, so that no write of the same edge overwrites the flip
      fork
        begin
          @(negedge clk);
          dut.u_ring.inject_error(copy, slot, mask);
        end
      join_none
      ring_flips++;
      ring_flip_bits[copy] = ring_flip_bits[copy] | mask;
    end

    // Early result words of quads still at the shader
    if (payload_left > 0 && shader_pending.size() > 0 && chance(2)) begin
      int unsigned seq;
      int unsigned addr;
      seq = shader_pending[$urandom%shader_pending.size()].seq;
      if (!entry[seq].corrupt && !entry[seq].returned && entry[seq].latency < OverdueLatency) begin
        addr = (seq % QUADS_IN_FLIGHT) / 2;
        if (seq % 2 == 0) dut.u_slots.g_bank[0].u_result_ram.inject_error(addr, 'h20);
        else dut.u_slots.g_bank[1].u_result_ram.inject_error(addr, 'h20);
        entry[seq].corrupt = 1'b1;
        fault_expected.push_back('{FAULT_PARITY_ORDER, ADDR_W'(seq % Ring)});
        payload_left--;
        if (verbose) $display("[%0d] payload error seq %0d", cycle, seq);
      end
    end

    // Shader return words a few cycles after their write
    foreach (inject_list[i]) begin
      if (inject_list[i].at_cycle == cycle) begin
        int unsigned seq;
        int unsigned addr;
        seq  = inject_list[i].seq;
        addr = (seq % QUADS_IN_FLIGHT) / 2;
        case ({
          seq[0], inject_list[i].lane[0]
        })
          2'b00:   dut.u_slots.g_bank[0].g_lane[0].u_return_ram.inject_error(addr, 'h4);
          2'b01:   dut.u_slots.g_bank[0].g_lane[1].u_return_ram.inject_error(addr, 'h4);
          2'b10:   dut.u_slots.g_bank[1].g_lane[0].u_return_ram.inject_error(addr, 'h4);
          default: dut.u_slots.g_bank[1].g_lane[1].u_return_ram.inject_error(addr, 'h4);
        endcase
      end
    end

    // The ring head finds a bad entry and is granted, so only the recovery ends the
    // fault; the second quad of its packet then reads another bad entry while the
    // recovery waits for the head's late update
    if (episode_step == 1) begin
      logic [HazardW-1:0] idx;
      if (order_all_ring_head != TAG_W'(episode_seq % Ring)) begin
        fail($sformatf("ring head %0d, expected seq %0d", order_all_ring_head, episode_seq));
      end
      idx = spec_hash(
          entry[episode_seq].surface,
          entry[episode_seq].tile_x,
          entry[episode_seq].tile_y,
          entry[episode_seq].quad_idx
      );
      dut.u_hazard.inject_error(idx);
      fault_expected.push_back('{FAULT_PARITY_HAZARD, ADDR_W'(idx)});
      episode_step = 2;
    end else if (episode_step == 2 && entry[episode_seq].granted) begin
      logic [HazardW-1:0] idx;
      int unsigned second;
      second = episode_seq + 1;
      if (entry[second].granted) fail($sformatf("seq %0d granted beside a parity error", second));
      idx = spec_hash(entry[second].surface, entry[second].tile_x, entry[second].tile_y,
                      entry[second].quad_idx);
      dut.u_hazard.inject_error(idx);

      // Found during the recovery, which clears every entry, so a record of its own is allowed but not required
      fault_allowed.push_back('{FAULT_PARITY_HAZARD, ADDR_W'(idx)});
      cover_recovery++;
      episode_step = 3;
    end

    // One hazard entry, at the position of a quad about to be presented
    if (hazard_left && queue_available(0) && cycle > 500) begin
      int unsigned seq;
      logic [HazardW-1:0] idx;
      seq = queue_next_seq(0);
      if (entry[seq].needs_tile || entry[seq].counted) begin
        idx = spec_hash(entry[seq].surface, entry[seq].tile_x, entry[seq].tile_y, entry[seq].quad_idx);
        dut.u_hazard.inject_error(idx);
        fault_expected.push_back('{FAULT_PARITY_HAZARD, ADDR_W'(idx)});
        hazard_left = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Late test model
  // ===========================================================================

  typedef struct {
    int unsigned     seq;
    longint unsigned dec_cycle;
    longint unsigned result_cycle;
  } late_item_t;

  late_item_t    late_fifo[$];
  late_item_t    late_dec_fifo[$];
  late_item_t    late_result_fifo[$];
  longint unsigned late_last_result;

  function automatic bit entry_needs_late(input int unsigned seq);
    return !entry[seq].marker && !entry[seq].killed && entry[seq].result.needs_late;
  endfunction

  // A quad whose slot word failed parity goes to the late test poisoned, with no coverage and
  // its mode sent as early, carrying only the tile identity from the slot's copy
  function automatic wz_early_result_t corrupt_late_quad(input int unsigned seq);
    wz_early_result_t quad;
    quad             = '0;
    quad.tag         = TAG_W'(seq % Ring);
    quad.slot        = SLOT_W'(seq % QUADS_IN_FLIGHT);
    quad.needs_late  = 1'b1;
    quad.cache_entry = entry[seq].result.cache_entry;
    quad.surface     = entry[seq].result.surface;
    quad.tile_x      = entry[seq].result.tile_x;
    quad.tile_y      = entry[seq].result.tile_y;
    quad.draw_idx    = entry[seq].result.draw_idx;
    quad.pinned      = entry[seq].result.pinned;
    quad.test_mode   = MODE_EARLY;
    quad.poisoned    = 1'b1;
    return quad;
  endfunction

  task automatic late_sample();
    if ((order_late_req_valid != '0) && late_order_req_ready) begin
      last_progress = cycle;
      for (int l = 0; l < LANES; l++) begin
        if (order_late_req_valid[l]) begin
          late_item_t  item;
          int unsigned seq;
          while (late_seq < seq_tail && !entry_needs_late(late_seq)) late_seq++;
          seq = late_seq;
          late_seq++;
          if (order_late_req[l].quad.tag != TAG_W'(seq % Ring)) begin
            fail($sformatf("late request tag %0d, expected seq %0d", order_late_req[l].quad.tag, seq));
          end else if (entry[seq].corrupt) begin
            if (order_late_req[l].quad != corrupt_late_quad(seq)) begin
              fail($sformatf("late quad of corrupted seq %0d", seq));
            end
            if (!entry[seq].returned) fail($sformatf("late request of seq %0d before its return", seq));
          end else begin
            if (order_late_req[l].quad != entry[seq].result) fail($sformatf("late quad of seq %0d", seq));
            if (!entry[seq].returned) fail($sformatf("late request of seq %0d before its return", seq));
            if (order_late_req[l].shader_depth != entry[seq].depth ||
                order_late_req[l].discard != entry[seq].discard) begin
              fail($sformatf("late request shader data of seq %0d", seq));
            end
          end
          if (order_late_req[l].aborted && !entry[seq].abort_window) begin
            fail($sformatf("late request of seq %0d aborted outside an abort", seq));
          end
          entry[seq].late_aborted = order_late_req[l].aborted;
          item.seq          = seq;
          item.dec_cycle    = cycle + urange(1, 8);
          item.result_cycle = item.dec_cycle + urange(0, 6);
          if (item.result_cycle < late_last_result) item.result_cycle = late_last_result;
          late_last_result = item.result_cycle;
          late_dec_fifo.push_back(item);
          late_result_fifo.push_back(item);
        end
      end
    end
    late_order_req_ready <= chance(cfg.late_ready_pct);
  endtask

  task automatic late_drive();
    logic [LANES-1:0] dec_valid;
    wz_hazard_req_t [LANES-1:0] dec;
    logic [LANES-1:0] result_valid;
    wz_late_result_t [LANES-1:0] result;
    dec_valid    = '0;
    dec          = '0;
    result_valid = '0;
    result       = '0;

    // Hazard release, in request order, when the update takes the line
    for (int l = 0; l < LANES; l++) begin
      if (late_dec_fifo.size() > 0 && late_dec_fifo[0].dec_cycle <= cycle) begin
        int unsigned seq;
        int unsigned key;
        seq = late_dec_fifo[0].seq;
        void'(late_dec_fifo.pop_front());
        key = position_key(seq);
        if (entry[seq].needs_tile && !entry[seq].corrupt) begin
          if (last_late_update.exists(key) && last_late_update[key] > seq) begin
            fail($sformatf(
                 "late update of seq %0d after seq %0d at the same position", seq, last_late_update[key]));
          end
          last_late_update[key] = seq;
        end
        if (entry[seq].counted && !entry[seq].corrupt) begin
          dec_valid[l]       = 1'b1;
          dec[l].tag         = TAG_W'(seq % Ring);
          dec[l].surface     = entry[seq].surface;
          dec[l].tile_x      = entry[seq].tile_x;
          dec[l].tile_y      = entry[seq].tile_y;
          dec[l].quad_idx    = entry[seq].quad_idx;
          dec[l].test_mode   = entry[seq].mode;
          dec[l].needs_tile  = 1'b1;
          dec[l].late_update = 1'b1;
          foreach (pending_counted[key][i]) begin
            if (pending_counted[key][i] == seq) begin
              pending_counted[key].delete(i);
              break;
            end
          end
        end
      end
    end

    // Results in request order, after their release
    for (int l = 0; l < LANES; l++) begin
      if (late_result_fifo.size() > 0 && late_result_fifo[0].result_cycle <= cycle &&
          !(late_dec_fifo.size() > 0 && late_dec_fifo[0].seq <= late_result_fifo[0].seq)) begin
        int unsigned seq;
        logic [QUAD_COV_W-1:0] keep;
        seq = late_result_fifo[0].seq;
        void'(late_result_fifo.pop_front());
        keep = $urandom | $urandom;
        for (int p = 0; p < QUAD_PIXELS; p++) begin
          if (entry[seq].discard[p]) keep[p*8+:8] = '0;
        end
        entry[seq].final_cov    = entry[seq].corrupt ? '0 : entry[seq].result.coverage & keep;
        entry[seq].final_poison = entry[seq].corrupt || entry[seq].result.poisoned;
        entry[seq].late_done    = 1'b1;
        result_valid[l]         = 1'b1;
        result[l].tag           = TAG_W'(seq % Ring);
        result[l].coverage      = entry[seq].final_cov;
        result[l].poisoned      = entry[seq].final_poison;
      end
    end
    late_order_hz_dec_valid <= dec_valid;
    late_order_hz_dec       <= dec;
    late_order_result_valid <= result_valid;
    late_order_result       <= result;
  endtask

  // ===========================================================================
  // Color back end, markers, releases and faults
  // ===========================================================================

  // A quad caught by a discard before issue retires silently
  function automatic bit entry_reported(input int unsigned seq);
    return !entry[seq].marker && !entry[seq].killed && !(entry[seq].abort_window && !entry[seq].issued);
  endfunction

  task automatic cbe_sample();
    if (cbe_valid && cbe_ready) begin
      last_progress = cycle;
      if (verbose) begin
        $display("[%0d] cbe lanes %b tags %0d %0d cov %h %h", cycle, cbe_lane_valid, cbe_quad[0].tag,
                 cbe_quad[1].tag, cbe_quad[0].coverage, cbe_quad[1].coverage);
      end
      if (cbe_lane_valid[1] && !cbe_lane_valid[0]) fail("color back end lane 1 without lane 0");
      for (int l = 0; l < LANES; l++) begin
        if (cbe_lane_valid[l]) begin
          int unsigned seq;
          logic [QUAD_COV_W-1:0] coverage;
          bit poisoned;
          while (cbe_seq < seq_tail && !entry_reported(
              cbe_seq
          )) begin
            if (!entry[cbe_seq].marker && !entry[cbe_seq].resulted) begin
              fail($sformatf("color back end passed seq %0d before its early result", cbe_seq));
            end
            cbe_seq++;
          end
          seq = cbe_seq;
          cbe_seq++;
          if (entry[seq].corrupt) begin
            coverage = '0;
            poisoned = 1'b1;
          end else if (entry[seq].result.needs_late) begin
            coverage = entry[seq].final_cov;
            poisoned = entry[seq].final_poison;
          end else begin
            coverage = entry[seq].result.coverage;
            poisoned = entry[seq].result.poisoned;
          end
          // An aborted quad still has its late test, which releases its tile and hazard count
          if (entry[seq].result.needs_late && !entry[seq].late_done) begin
            fail($sformatf("seq %0d reported before its late result", seq));
          end

          // The late test must have acted on the same discard decision as the report
          if ((entry[seq].result.needs_late || entry[seq].corrupt) && entry[seq].late_done &&
              cbe_quad[l].tag == TAG_W'(seq % Ring) && cbe_quad[l].aborted != entry[seq].late_aborted) begin
            fail($sformatf("seq %0d reported aborted %0d after a late request aborted %0d", seq,
                           cbe_quad[l].aborted, entry[seq].late_aborted));
          end
          if (entry[seq].abort_window && cbe_quad[l].aborted) begin
            coverage = '0;
            poisoned = entry[seq].corrupt || poisoned;
            cover_aborted++;
            if (cbe_quad[l].tag == TAG_W'(seq % Ring) &&
                (cbe_quad[l].coverage != coverage || cbe_quad[l].poisoned != poisoned)) begin
              fail($sformatf("aborted seq %0d coverage %h/%0d", seq, cbe_quad[l].coverage, cbe_quad[l].poisoned));
            end
          end
          if (!entry[seq].returned) fail($sformatf("seq %0d reported before its shader return", seq));
          if (cbe_quad[l].tag != TAG_W'(seq % Ring)) begin
            fail($sformatf("color back end tag %0d, expected seq %0d", cbe_quad[l].tag, seq));
          end else if (cbe_quad[l].aborted) begin
            if (!entry[seq].abort_window) fail($sformatf("seq %0d reported aborted outside an abort", seq));
          end else if (cbe_quad[l].coverage != coverage || cbe_quad[l].poisoned != poisoned ||
                       cbe_quad[l].aborted) begin
            fail($sformatf(
                 "color back end seq %0d coverage %h/%0d, expected %h/%0d",
                 seq,
                 cbe_quad[l].coverage,
                 cbe_quad[l].poisoned,
                 coverage,
                 poisoned
                 ));
          end
          passed_expected += $countones(coverage);
          release_expected[entry[seq].draw_idx]++;
        end
      end
    end
    cbe_ready <= chance(cfg.cbe_ready_pct);
  endtask

  task automatic side_sample();
    if (order_ctrl_marker_valid) begin
      last_progress = cycle;
      while (marker_seq < seq_tail && !entry[marker_seq].marker) marker_seq++;
      if (marker_seq >= seq_tail) begin
        fail("marker retired with none expected");
      end else begin
        if (order_ctrl_marker_code != entry[marker_seq].marker_code ||
            order_ctrl_marker_flag != entry[marker_seq].marker_flag ||
            order_ctrl_marker_arg != entry[marker_seq].marker_arg) begin
          fail($sformatf("marker of seq %0d", marker_seq));
        end
        marker_seq++;
      end
    end
    if (order_ctrl_passed_valid) passed_seen += order_ctrl_passed_samples;
    for (int l = 0; l < LANES; l++) begin
      if (order_front_release_valid[l]) release_seen[order_front_release_draw[l]]++;
    end
    if (order_ctrl_fault_valid && ctrl_order_fault_ready) begin
      bit found;
      if (verbose)
        $display("[%0d] fault cause %0d address %0d", cycle, order_ctrl_fault.cause, order_ctrl_fault.addr);
      found = 1'b0;
      faults_seen++;
      foreach (fault_expected[i]) begin
        if (fault_matches(fault_expected[i], order_ctrl_fault)) begin
          fault_expected.delete(i);
          found = 1'b1;
          break;
        end
      end
      foreach (fault_allowed[i]) begin
        if (!found && fault_matches(fault_allowed[i], order_ctrl_fault)) begin
          fault_allowed.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        fail($sformatf("unexpected fault cause %0d address %0d", order_ctrl_fault.cause, order_ctrl_fault.addr
             ));
      end

      // Reported no earlier than the bound and within the logging bound after it
      if (order_ctrl_fault.cause == FAULT_WATCHDOG) begin
        int unsigned seq;
        longint unsigned age;
        seq = seq_of_tag(TAG_W'(order_ctrl_fault.addr));
        age = cycle - entry[seq].issue_cycle;
        if (order_ctrl_fault.tile_x != entry[seq].tile_x || order_ctrl_fault.tile_y != entry[seq].tile_y ||
            order_ctrl_fault.draw_idx != entry[seq].draw_idx || order_ctrl_fault.surface != '0) begin
          fail($sformatf("overdue record of seq %0d names another quad", seq));
        end
        if (age < longint'(ctrl_all_watchdog_bound) || age > longint'(ctrl_all_watchdog_bound) + 64) begin
          fail($sformatf("seq %0d reported overdue at age %0d with bound %0d", seq, age, ctrl_all_watchdog_bound));
        end
        if (age - longint'(ctrl_all_watchdog_bound) > watchdog_late_max) begin
          watchdog_late_max = age - longint'(ctrl_all_watchdog_bound);
        end
      end
    end
    faults_lost += int'(order_ctrl_fault_lost);
    ctrl_order_fault_ready <= chance(cfg.fault_ready_pct);
  endtask

  // ===========================================================================
  // Reset of the testbench models
  // ===========================================================================

  function automatic void reset_models();
    seq_tail     = 0;
    packets_sent = 0;
    queue_list[0].delete();
    queue_list[1].delete();
    queue_ready[0] = 0;
    queue_ready[1] = 0;
    pending_counted.delete();
    last_late_update.delete();
    fault_expected.delete();
    fault_allowed.delete();
    episode_step    = 0;
    episode_seq     = 0;
    cbe_seq         = 0;
    late_seq        = 0;
    marker_seq      = 0;
    passed_expected = 0;
    passed_seen     = 0;
    for (int d = 0; d < DRAW_STATES; d++) begin
      release_expected[d] = 0;
      release_seen[d]     = 0;
    end
    early_fifo.delete();
    shader_pending.delete();
    stale_tags.delete();
    cover_stale_alias  = 0;
    epoch_before       = epoch_seen;
    epoch_before_known = epoch_known;
    epoch_known        = 1'b0;
    late_fifo.delete();
    late_dec_fifo.delete();
    late_result_fifo.delete();
    present_valid = '0;
    early_present = '0;
    refused_queue = -1;
    bad_left      = cfg.bad_returns;
    overdue_left  = cfg.overdue_quads;
    payload_left  = cfg.payload_errors;
    return_left   = cfg.return_errors;
    hazard_left   = cfg.hazard_error;
    inject_list.delete();
    cover_alloc_full      = 0;
    cover_window_refused  = 0;
    cover_hazard_wait     = 0;
    cover_head_pass       = 0;
    cover_lane1_forward   = 0;
    cover_return_one_lane = 0;
    cover_early_conflict  = 0;
    cover_recovery        = 0;
    cover_aborted         = 0;
    cover_abort_killed    = 0;
    abort_seen            = 1'b0;
    faults_seen           = 0;
    faults_lost           = 0;
    watchdog_late_max     = 0;
  endfunction

  // ===========================================================================
  // Main loop
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && running) begin
      cycle++;
      drive_alloc();
      split_grant_sample();
      early_drive();
      shader_issue_sample();
      cbe_sample();
      late_sample();
      side_sample();
      inject_errors();
      split_present();
      shader_return_drive();
      late_drive();
    end
  end

  task automatic idle_inputs();
    cache_order_alloc_valid  <= 1'b0;
    cache_order_alloc_desc   <= '0;
    split_order_hz_valid     <= '0;
    split_order_hz_req       <= '0;
    early_order_result_valid <= '0;
    early_order_result       <= '0;
    shd_issue_ready          <= 1'b0;
    shd_return_valid         <= 1'b0;
    shd_return_lane_valid    <= '0;
    shd_return_quad          <= '0;
    late_order_req_ready     <= 1'b0;
    late_order_result_valid  <= '0;
    late_order_result        <= '0;
    late_order_hz_dec_valid  <= '0;
    late_order_hz_dec        <= '0;
    cbe_ready                <= 1'b0;
    ctrl_order_fault_ready   <= 1'b0;
    ctrl_all_abort_discard   <= 1'b0;
  endtask

  function automatic bit all_done();
    if (packets_sent < cfg.packets || alloc_pending) return 1'b0;
    return drained();
  endfunction

  // Every allocated entry reported or killed, every marker retired, every fault seen
  function automatic bit drained();
    while (cbe_seq < seq_tail && !entry_reported(cbe_seq) && entry[cbe_seq].marker) cbe_seq++;
    for (int unsigned s = cbe_seq; s < seq_tail; s++) begin
      if (entry_reported(s)) return 1'b0;
      if (!entry[s].marker && !entry[s].resulted) return 1'b0;
    end
    if (marker_seq < seq_tail) begin
      for (int unsigned s = marker_seq; s < seq_tail; s++) begin
        if (entry[s].marker) return 1'b0;
      end
    end
    return (fault_expected.size() == 0) && (stale_tags.size() == 0);
  endfunction

  task automatic apply_reset(input int unsigned cycles);
    rst_n   = 1'b0;
    running = 1'b0;
    idle_inputs();
    repeat (cycles) @(posedge clk);
    reset_models();
    alloc_pending = 1'b0;
    bad_next_cycle = 0;
    late_last_result = 0;
    @(negedge clk);
    rst_n           = 1'b1;
    running         = 1'b1;
    ring_flips      = 0;
    ring_fixed_seen = 0;
    ring_flip_on    = 1'b1;
  endtask

  task automatic run_test(input test_cfg_t test_cfg);
    longint unsigned start;
    cfg = test_cfg;
    test_errors_at_start = errors;

    // Traffic runs are shortened by +packet_pct, to no fewer than 100 packets. Runs that
    // abort or reset at a fixed cycle keep their length, so the event still meets traffic.
    if (cfg.abort_at == 0 && cfg.reset_at == 0 && cfg.packets > 100) begin
      cfg.packets = cfg.packets * packet_pct / 100;
      if (cfg.packets < 100) cfg.packets = 100;
    end
    if (cfg.alias_tiles) make_alias_tiles();
    ctrl_all_watchdog_bound = (cfg.overdue_quads == 0) ? 32'd0 :
        (cfg.watchdog_bound != 0) ? cfg.watchdog_bound : WatchdogBound;
    apply_reset(3);
    start = cycle;
    last_progress = cycle;

    // Reset in the middle of traffic, then the test runs again from the first cycle
    if (cfg.reset_at > 0) begin
      logic [SHADER_TAG_W-1:0] stale[$];
      while (cycle - start < cfg.reset_at) @(posedge clk);
      while (cfg.stale_returns && shader_pending.size() < 8 && cycle - start < cfg.reset_at + 20000) @(posedge clk);
      foreach (shader_pending[i]) stale.push_back(entry[shader_pending[i].seq].shader_tag);
      $display("[%0d] %s: reset with %0d entries allocated, %0d quads at the shader", cycle, cfg.name, seq_tail,
               stale.size());
      apply_reset(2);
      if (cfg.stale_returns) begin
        // Lowest ring index first, so that the first stale return meets a new quad early
        stale.sort() with (item[TAG_W-1:0]);
        stale_tags     = stale;
        stale_deadline = cycle + 3000;
      end
      last_progress = cycle;
    end

    // Discard from the abort cycle: allocation stops and every quad not yet reported is in the window
    if (cfg.abort_at > 0) begin
      while (cycle - start < cfg.abort_at) @(posedge clk);
      for (int unsigned s = cbe_seq; s < seq_tail; s++) entry[s].abort_window = 1'b1;
      cfg.packets = packets_sent + (alloc_pending ? 1 : 0);
      abort_seen = 1'b1;
      ctrl_all_abort_discard <= 1'b1;
      $display("[%0d] %s: discard with %0d entries allocated, %0d reported", cycle, cfg.name, seq_tail, cbe_seq);
    end

    while (!all_done()) begin
      @(posedge clk);
      if (cycle - last_progress > StallLimit) begin
        fail($sformatf(
             "no progress for %0d cycles: cbe seq %0d of %0d, late seq %0d",
             StallLimit,
             cbe_seq,
             seq_tail,
             late_seq
             ));
        break;
      end
    end
    ring_flip_on = 1'b0;
    repeat (50) @(posedge clk);
    ctrl_all_abort_discard <= 1'b0;
    @(posedge clk);

    // Each directed case must reach the state it is named for
    if (cfg.name == "alias" && cover_head_pass == 0) fail("no quad passed a held entry as the ring head");
    if (cfg.name == "ring_full" && cover_alloc_full == 0) fail("ring never full");
    if (cfg.name == "slots_full" && cover_window_refused == 0) fail("no quad refused for lack of a slot");
    if (cfg.name == "alias" && cover_lane1_forward == 0) fail("lane 1 never held by lane 0's increment");
    if (cfg.stale_returns && (cover_stale_alias == 0 || stale_tags.size() != 0)) begin
      fail($sformatf("%0d returns from before the reset met a new quad on their tag, %0d not sent",
                     cover_stale_alias, stale_tags.size()));
    end
    if (cfg.abort_at > 0 && (cover_aborted == 0 || cover_abort_killed == 0)) begin
      fail($sformatf("abort reported %0d quads aborted and killed %0d", cover_aborted, cover_abort_killed));
    end
    if (cfg.watchdog_bound != 0) begin
      $display("[%0d] %s: overdue records at most %0d cycles after the bound of %0d", cycle, cfg.name,
               watchdog_late_max, cfg.watchdog_bound);
    end
    if (cfg.recovery && cover_recovery != cfg.packets) begin
      fail($sformatf("%0d of %0d recoveries saw a second bad entry", cover_recovery, cfg.packets));
    end

    // Drained: idle, counts balanced, table empty
    if (ring_fixed_seen != ring_flips) begin
      fail($sformatf("%0d order-ring slot flips, %0d corrections counted", ring_flips, ring_fixed_seen));
    end
    if (!order_ctrl_idle) fail("tracker not idle after the last report");
    if (passed_seen != passed_expected) begin
      fail($sformatf("passed samples %0d, expected %0d", passed_seen, passed_expected));
    end
    for (int d = 0; d < DRAW_STATES; d++) begin
      if (release_seen[d] != release_expected[d]) begin
        fail($sformatf("draw %0d releases %0d, expected %0d", d, release_seen[d], release_expected[d]));
      end
    end
    for (int e = 0; e < QUADS_IN_FLIGHT; e++) begin
      if (dut.u_hazard.peek_count(HazardW'(e)) != 0 || !dut.u_hazard.peek_parity_ok(HazardW'(e))) begin
        fail($sformatf("hazard entry %0d holds %0d after drain", e, dut.u_hazard.peek_count(HazardW'(e))));
      end
    end
    foreach (fault_expected[i]) begin
      fail($sformatf(
           "fault cause %0d address %0d not reported", fault_expected[i].cause, fault_expected[i].addr));
    end
    if (faults_lost != 0) fail($sformatf("%0d fault records lost in ordinary traffic", faults_lost));
    $display(
        "[%0d] %s: %0d entries, %0d errors, cover: full %0d window %0d wait %0d head %0d fwd %0d lane1ret %0d conflict %0d",
        cycle, cfg.name, seq_tail, errors - test_errors_at_start, cover_alloc_full, cover_window_refused,
        cover_hazard_wait, cover_head_pass, cover_lane1_forward, cover_return_one_lane, cover_early_conflict);
  endtask

  // Two bad returns in every cycle while the fault port stalls: each record is sent or counted lost
  task automatic test_bad_flood(input int unsigned flood_cycles);
    int unsigned sent;
    int unsigned seen;
    int unsigned lost;
    int unsigned start_errors;
    cfg = base_cfg("bad_flood");
    cfg.packets = 0;
    start_errors = errors;
    apply_reset(3);
    running = 1'b0;
    sent = 0;
    seen = 0;
    lost = 0;
    for (int unsigned c = 0; c < flood_cycles + 200; c++) begin
      wz_shader_return_t [LANES-1:0] quad;
      @(posedge clk);
      if (order_ctrl_fault_valid && ctrl_order_fault_ready) begin
        if (order_ctrl_fault.cause != FAULT_BAD_RETURN) fail("flood record with another cause");
        seen++;
      end
      lost += int'(order_ctrl_fault_lost);
      quad = '0;
      quad[0].tag = TAG_W'($urandom % Ring);
      quad[1].tag = TAG_W'($urandom % Ring);
      shd_return_valid      <= (c < flood_cycles);
      shd_return_lane_valid <= (c < flood_cycles) ? 2'b11 : 2'b00;
      shd_return_quad       <= quad;
      if (c < flood_cycles) sent += 2;
      ctrl_order_fault_ready <= (c > flood_cycles / 2) && chance(50);
    end
    if (seen + lost != sent) fail($sformatf("%0d bad returns, %0d records and %0d lost", sent, seen, lost));
    if (lost == 0 || seen == 0) fail($sformatf("flood saw %0d records and %0d lost", seen, lost));
    if (!order_ctrl_idle) fail("tracker not idle after the flood");
    $display("[%0d] bad_flood: %0d bad returns, %0d records, %0d lost, %0d errors", cycle, sent, seen, lost,
             errors - start_errors);
    idle_inputs();
  endtask

  function automatic test_cfg_t base_cfg(input string name);
    test_cfg_t c;
    c                 = '{name: name, default: 0};
    c.packets         = 600;
    c.marker_pct      = 3;
    c.early_pct       = 40;
    c.reject_pct      = 30;
    c.kill_pct        = 15;
    c.tile_span       = 4;
    c.needs_tile_pct  = 90;
    c.fill_max        = 200;
    c.shader_max      = 300;
    c.issue_ready_pct = 80;
    c.late_ready_pct  = 80;
    c.cbe_ready_pct   = 70;
    c.fault_ready_pct = 70;
    c.alloc_pct       = 80;
    return c;
  endfunction

  initial begin
    int unsigned seed;
    test_cfg_t c;
    string only;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", only)) only = "";
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 1'b0;
    if (!$value$plusargs("packet_pct=%d", packet_pct)) packet_pct = 100;
    void'($urandom(seed));
    $display("wz_order_tb: QUADS_IN_FLIGHT %0d seed %0d", QUADS_IN_FLIGHT, seed);
    errors  = 0;
    ring_flip_bits = '0;
    cycle   = 0;
    running = 1'b0;
    rst_n   = 1'b1;
    cfg     = base_cfg("init");
    #1 rst_n = 1'b0;
    idle_inputs();
    repeat (2) @(posedge clk);

    // Mixed traffic
    c = base_cfg("random");
    c.packets = 1500;
    if (only == "" || only == c.name) run_test(c);

    // Two tiles whose positions alias, in different queues, mostly late
    c = base_cfg("alias");
    c.alias_tiles = 1'b1;
    c.one_quad_pct = 40;
    c.early_pct   = 20;
    c.reject_pct  = 20;
    c.fill_max    = 300;
    if (only == "" || only == c.name) run_test(c);

    // Slow shader and color back end fill the ring and the slots
    c               = base_cfg("ring_full");
    c.shader_max    = 400;
    c.cbe_ready_pct = 25;
    c.kill_pct      = 5;
    if (only == "" || only == c.name) run_test(c);

    // An older late packet waits behind a fill while younger quads take every slot
    c                  = base_cfg("slots_full");
    c.old_packet_first = 1'b1;
    c.early_pct        = 0;
    c.reject_pct       = 50;
    c.fill_max         = 0;
    c.tile_span        = 64;
    c.needs_tile_pct   = 20;
    c.shader_max       = 600;
    if (only == "" || only == c.name) run_test(c);

    // Returns with tags that are not outstanding
    c = base_cfg("bad_return");
    c.bad_returns = 12;
    if (only == "" || only == c.name) run_test(c);

    // Overdue quads reported once each
    c               = base_cfg("watchdog");
    c.packets       = 400;
    c.overdue_quads = 4;
    if (only == "" || only == c.name) run_test(c);

    // Parity errors in the slots and the hazard table
    c                = base_cfg("parity");
    c.payload_errors = 4;
    c.return_errors  = 3;
    c.hazard_error   = 1'b1;
    c.early_pct      = 20;
    if (only == "" || only == c.name) run_test(c);

    // Hazard parity errors found by the ring head, each with a second one during the recovery
    c                 = base_cfg("hazard_recovery");
    c.recovery        = 1'b1;
    c.packets         = 6;
    c.marker_pct      = 0;
    c.kill_pct        = 0;
    c.shader_max      = 60;
    c.fault_ready_pct = 100;
    if (only == "" || only == c.name) run_test(c);

    // Overdue quads at a programmable bound, each record checked against the bound
    c                 = base_cfg("watchdog_bound");
    c.packets         = 400;
    c.overdue_quads   = 6;
    c.watchdog_bound  = urange(400, 2800);
    c.fault_ready_pct = 100;
    if (only == "" || only == c.name) run_test(c);

    // Bad returns faster than the fault port takes them
    if (only == "" || only == "bad_flood") test_bad_flood(300);

    // Discard in the middle of traffic, with parity errors and bad returns
    c                = base_cfg("abort");
    c.abort_at       = 900;
    c.shader_max     = 200;
    c.payload_errors = 2;
    c.bad_returns    = 4;
    if (only == "" || only == c.name) run_test(c);

    // Reset in the middle of traffic
    c = base_cfg("reset");
    c.reset_at = 700;
    if (only == "" || only == c.name) run_test(c);

    // Returns of quads issued before a reset, sent while new quads hold their tags
    c                = base_cfg("reset_old_return");
    c.reset_at       = 700;
    c.tile_span      = 64;
    c.needs_tile_pct = 20;
    c.shader_max     = 600;
    c.stale_returns  = 1'b1;
    if (only == "" || only == c.name) run_test(c);

    // Every bit of every copy must have been flipped over the whole run
    if (only == "" && ring_flip_bits != '1) begin
      fail($sformatf("order-ring flips missed copy and bit pairs: %b", ~ring_flip_bits));
    end

    if (errors == 0) begin
      $display("wz_order_tb: PASS");
    end else begin
      $display("wz_order_tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
