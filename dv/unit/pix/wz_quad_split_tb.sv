// =============================================================================
// wz_quad_split_tb.sv : Data-stage split with queue, store and tracker models
// =============================================================================

module wz_quad_split_tb;
  import wz_pkg::*;

  localparam int unsigned QuadsInFlight = 512;
  // The testbench allocates tags without a ring window, so its ring spans the whole tag space
  localparam int unsigned RingW         = $clog2(2 * QuadsInFlight);
  localparam int unsigned StoreEntries = 512;
  localparam int unsigned StoreRdLat = 2;

  logic                                          clk;
  logic                                          rst_n;
  logic            [      LANES-1:0]             head_valid;
  wz_grant_t       [      LANES-1:0]             head;
  logic            [      LANES-1:0]             head_pop;
  logic                                          miss_done_valid;
  logic            [  CACHE_ENTRY_W-1:0]         miss_done_entry;
  logic            [      TAG_W-1:0]             ring_head;
  logic                                          store_rd_valid;
  logic            [STORE_IDX_W-1:0]             store_rd_idx;
  wz_store_entry_t                               store_rd_data;
  logic                                          store_fwd_valid;
  wz_store_entry_t                               store_fwd_data;
  logic                                          fwd_roll;
  logic            [      LANES-1:0]             hz_valid;
  wz_hazard_req_t  [      LANES-1:0]             hz_req;
  logic            [      LANES-1:0]             hz_grant;
  logic            [      LANES-1:0][SLOT_W-1:0] hz_slot;
  logic                                          out_valid;
  logic                                          out_ready;
  logic            [      LANES-1:0]             out_lane_valid;
  wz_quad_t        [      LANES-1:0]             out_quad;
  logic                                          idle;
  logic                                          abort_discard;
  logic                                          store_rd_poisoned;
  logic                                          poison_valid;
  logic            [  CACHE_ENTRY_W-1:0]         poison_entry;
  logic                                          culled_tile;
  logic            [TILE_SAMPLE_CNT_W-1:0]       culled_samples;

  wz_quad_split #(
      .MSAA_MAX       (8),
      .QUADS_IN_FLIGHT(QuadsInFlight)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cache_split_head_valid    (head_valid),
      .cache_split_head          (head),
      .split_cache_head_pop      (head_pop),
      .split_cache_miss_done_valid(miss_done_valid),
      .split_cache_miss_done_entry(miss_done_entry),
      .order_all_ring_head       (ring_head),
      .split_front_store_rd_valid(store_rd_valid),
      .split_front_store_rd_idx  (store_rd_idx),
      .front_split_store_rd_data (store_rd_data),
      .front_split_store_fwd_valid(store_fwd_valid),
      .front_split_store_fwd_data(store_fwd_data),
      .front_split_store_rd_poisoned(store_rd_poisoned),
      .split_cache_poison_valid  (poison_valid),
      .split_cache_poison_entry  (poison_entry),
      .split_order_hz_valid      (hz_valid),
      .split_order_hz_req        (hz_req),
      .order_split_hz_grant      (hz_grant),
      .order_split_slot          (hz_slot),
      .ctrl_all_abort_discard    (abort_discard),
      .split_early_valid         (out_valid),
      .early_split_ready         (out_ready),
      .split_early_lane_valid    (out_lane_valid),
      .split_early_quad          (out_quad),
      .split_ctrl_culled_tile    (culled_tile),
      .split_ctrl_culled_samples (culled_samples),
      .split_ctrl_idle           (idle)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  wz_pix_watchdog u_watchdog (.clk(clk));

  // ===========================================================================
  // Packets, queues and the store
  // ===========================================================================

  typedef struct {
    wz_grant_t       grant;
    wz_store_entry_t data;
    int              queue;
    bit              store_bad;
  } packet_t;

  // Miss packets popped and not yet reported done
  packet_t miss_open[$];

  packet_t                      queue_q             [           2]               [$];
  logic            [ TAG_W-1:0] granted_last        [           2];
  wz_store_entry_t              store               [StoreEntries];
  int                           store_reads         [StoreEntries];
  logic            [ TAG_W-1:0] next_tag;
  int                           next_store;
  int                           errors;
  int                           quads_out;
  int                           quads_expected;
  int                           blocked_queue;
  int                           grant_percent;
  int                           ready_percent;
  int                           resident_percent;
  int                           refusals;
  int                           quads_while_blocked;
  bit                           head_only;
  int                           force_samples;
  int                           force_quads;
  longint                       cycle;
  longint                       first_out_cycle;
  longint                       last_out_cycle;
  int                           window_quads;
  logic            [ TAG_W-1:0] retire_tag;
  int                           retire_wait;
  int                           pending_percent;
  int                           store_bad_percent;
  bit                           store_bad           [StoreEntries];
  bit                           entry_poisoned      [1 << CACHE_ENTRY_W];
  logic            [TILE_SAMPLE_CNT_W-1:0] cull_samples_at   [logic [TAG_W-1:0]];
  int                           poison_expected     [logic [CACHE_ENTRY_W-1:0]];
  bit                           count_due;
  logic            [TILE_SAMPLE_CNT_W-1:0] count_due_samples;
  int                           culls_expected;
  int                           culls_seen;
  longint                       cull_samples_expected;
  longint                       cull_samples_seen;
  int                           pending_refused;
  bit                           late_mark_ok;
  int                           late_marks;
  logic            [ TAG_W-1:0] watch_tag;
  bit                           watch_seen;
  bit                           poisoned_free       [logic [TAG_W-1:0]];

  // Expected quads by tag
  wz_quad_t                     expect_quad         [logic          [TAG_W-1:0]];
  bit                           expect_hz_tile      [logic          [TAG_W-1:0]];
  int                           expect_queue        [logic          [TAG_W-1:0]];
  logic            [SLOT_W-1:0] granted_slot        [logic          [TAG_W-1:0]];
  int                           last_quad_of_queue  [           2];
  logic            [ TAG_W-1:0] last_tag_of_queue   [           2];
  bit                           seen_any            [           2];

  // Random packet, not yet given a store entry or tags
  function automatic packet_t random_packet(input int queue);
    packet_t packet;
    int      samples_log2;
    packet.queue                   = queue;
    packet.grant                   = '0;
    packet.grant.desc.tile_x       = TILE_COORD_W'($urandom());
    packet.grant.desc.tile_y       = TILE_COORD_W'($urandom());
    packet.grant.desc.surface      = SURF_IDX_W'($urandom());
    packet.grant.desc.draw_idx     = DRAW_IDX_W'($urandom());
    packet.grant.desc.format       = wz_format_e'($urandom_range(0, 2));
    samples_log2                   = (force_samples >= 0) ? force_samples : $urandom_range(0, 3);
    packet.grant.desc.samples_log2 = 2'(samples_log2);
    packet.grant.desc.test_mode    = wz_test_mode_e'($urandom_range(0, 2));
    packet.grant.desc.back_facing  = $urandom_range(0, 1);
    packet.grant.desc.needs_tile   = ($urandom_range(0, 4) != 0);
    packet.grant.desc.hiz_accept   = $urandom_range(0, 1);
    packet.grant.desc.poisoned     = ($urandom_range(0, 19) == 0);
    packet.grant.cache_entry       = CACHE_ENTRY_W'($urandom());
    packet.grant.tile_poisoned     = ($urandom_range(0, 19) == 0);
    packet.data                    = wz_store_entry_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    packet.data.coverage           = '0;
    while (packet.grant.desc.quad_mask == '0) begin
      int first_quad;
      first_quad = $urandom_range(0, TILE_QUADS - 1);
      for (int quad = 0; quad < TILE_QUADS; quad++) begin
        if (force_quads > 0 ? ((quad - first_quad + TILE_QUADS) % TILE_QUADS < force_quads) : ($urandom_range(
                0, 2
            ) == 0 || ($urandom_range(
                0, 9
            ) == 0))) begin
          packet.grant.desc.quad_mask[quad] = 1'b1;
          for (int pixel = 0; pixel < 4; pixel++) begin
            packet.data.coverage[(quad*4+pixel)*8+:8] = 8'($urandom()) & 8'((1 << (1 << samples_log2)) - 1);
          end
          packet.data.coverage[quad*32] = 1'b1;
        end
      end
    end
    packet.grant.desc.quad_count   = QUAD_COUNT_W'($countones(packet.grant.desc.quad_mask));
    packet.grant.desc.sample_count = TILE_SAMPLE_CNT_W'($countones(packet.data.coverage));
    packet.store_bad               = 1'b0;

    // A provisionally culled packet holds no pin, and its store entry fails its check now and then
    if (pending_percent > 0 && $urandom_range(0, 99) < pending_percent) begin
      packet.grant.desc.cull_pending   = 1'b1;
      packet.grant.desc.writes_depth   = $urandom_range(0, 1);
      packet.grant.desc.test_mode      = wz_test_mode_e'($urandom_range(0, 1));
      packet.grant.desc.poisoned       = ($urandom_range(0, 9) == 0);
      packet.grant.tile_poisoned       = ($urandom_range(0, 9) == 0);
      packet.store_bad                 = ($urandom_range(0, 99) < store_bad_percent);
    end

    // A miss packet is counted at its tag entry when it uses the tile, and a packet that needs no
    // tile access is counted there when its tile has an entry
    packet.grant.entry_counted = (queue == 1) && (has_entry(packet.grant) || $urandom_range(0, 1) == 0);
    // A store error of a counted pending packet poisons its entry for every later random packet
    // that shares it, so here it stays uncounted and store_poison_round tests the counted case
    if (packet.store_bad && !packet.grant.desc.poisoned) packet.grant.entry_counted = 1'b0;
    return packet;
  endfunction

  // Whether a poisoning of the grant's cache entry reaches it
  function automatic bit has_entry(input wz_grant_t grant);
    if (grant.desc.cull_pending) return grant.entry_counted && !grant.desc.poisoned;
    return desc_uses_tile(grant.desc);
  endfunction

  // Gives the packet its store entry and tags and records what must come out. A marked packet
  // follows a store error of its tile in its queue.
  function automatic void book_packet(ref packet_t packet, input bit marked);
    bit poisoned;
    bit confirmed;
    packet.grant.desc.store_idx = STORE_IDX_W'(next_store);
    packet.grant.first_tag      = next_tag;
    next_tag                    = TAG_W'(RingW'(next_tag + TAG_W'(packet.grant.desc.quad_count)));
    store[next_store]           = packet.data;
    store_reads[next_store]     = 0;
    store_bad[next_store]       = packet.store_bad;
    next_store                  = (next_store + 1) % StoreEntries;

    poisoned  = packet.grant.desc.poisoned || packet.grant.tile_poisoned || packet.store_bad || marked;
    confirmed = packet.grant.desc.cull_pending && !poisoned;
    if (confirmed) begin
      cull_samples_at[packet.grant.first_tag] = packet.grant.desc.sample_count;
      culls_expected++;
      cull_samples_expected += packet.grant.desc.sample_count;
    end else if (packet.grant.desc.cull_pending) begin
      pending_refused++;
    end
    if (packet.store_bad && has_entry(packet.grant)) begin
      if (!poison_expected.exists(packet.grant.cache_entry)) poison_expected[packet.grant.cache_entry] = 0;
      poison_expected[packet.grant.cache_entry]++;
    end

    // expected quads, in ascending quad order
    begin
      int rank;
      rank = 0;
      for (int quad = 0; quad < TILE_QUADS; quad++) begin
        if (packet.grant.desc.quad_mask[quad]) begin
          wz_quad_t want;
          logic [TAG_W-1:0] tag;
          tag               = TAG_W'(RingW'(packet.grant.first_tag + TAG_W'(rank)));
          want              = '0;
          want.tag          = tag;
          want.cache_entry  = packet.grant.cache_entry;
          want.tile_x       = packet.grant.desc.tile_x;
          want.tile_y       = packet.grant.desc.tile_y;
          want.quad_idx     = QUAD_IDX_W'(quad);
          want.surface      = packet.grant.desc.surface;
          want.draw_idx     = packet.grant.desc.draw_idx;
          want.format       = packet.grant.desc.format;
          want.samples_log2 = packet.grant.desc.samples_log2;
          want.test_mode    = packet.grant.desc.test_mode;
          want.back_facing  = packet.grant.desc.back_facing;
          // A poisoned or provisionally culled grant holds no pin, so its quads read no line
          want.needs_tile   = packet.grant.desc.needs_tile && !packet.grant.desc.poisoned &&
              !packet.grant.desc.cull_pending;
          want.hiz_accept   = packet.grant.desc.hiz_accept;
          want.poisoned     = poisoned;
          want.coverage     = (abort_discard || packet.store_bad || confirmed) ? '0 : packet.data.coverage[quad*32+:32];
          want.plane_a      = packet.data.plane_a;
          want.plane_b      = packet.data.plane_b;
          want.plane_c      = packet.data.plane_c;
          expect_quad[tag]  = want;
          // a confirmed cull stands when a younger packet poisons the tile while it is split
          if (confirmed && late_mark_ok) poisoned_free[tag] = 1'b1;
          expect_hz_tile[tag] = packet.grant.desc.needs_tile && !packet.grant.desc.cull_pending;
          pending_tags[packet.queue].push_back(tag);
          expect_queue[tag] = packet.queue;
          quads_expected++;
          rank++;
        end
      end
    end
  endfunction

  function automatic packet_t make_packet(input int queue);
    packet_t packet;
    packet = random_packet(queue);
    book_packet(packet, 1'b0);
    return packet;
  endfunction

  // Heads, with the miss queue head not always resident
  logic [LANES-1:0] resident_q;
  always_comb begin
    for (int queue = 0; queue < 2; queue++) begin
      head_valid[queue] = rst_n && queue_q[queue].size() != 0 && (queue == 0 || resident_q[queue]);
      head[queue]       = (queue_q[queue].size() != 0) ? queue_q[queue][0].grant : '0;
      // the tag entry shows a store-error poisoning from the cycle after the split reports it
      if (queue_q[queue].size() != 0 && has_entry(head[queue]) && entry_poisoned[head[queue].cache_entry]) begin
        head[queue].tile_poisoned = 1'b1;
      end
    end
  end

  // Oldest tag still to come out, or in the head-only phase the oldest quad not yet retired
  logic [TAG_W-1:0] pending_tags[2][$];

  always_comb begin
    ring_head = head_only ? retire_tag : next_tag;
    for (int queue = 0; queue < 2; queue++) begin
      if (!head_only && pending_tags[queue].size() != 0
          && RingW'(next_tag - pending_tags[queue][0]) > RingW'(next_tag - ring_head)) begin
        ring_head = pending_tags[queue][0];
      end
    end
  end

  // Store read latency
  logic [StoreRdLat:1]                  store_pipe_valid;
  logic                                 store_pipe_fwd_q;
  logic [StoreRdLat:1][STORE_IDX_W-1:0] store_pipe_idx;
  // About half the reads are answered a cycle early from the store's forward window, and
  // their RAM data two cycles after the read is then garbage that the split must drop
  // An entry that fails its check is never forwarded, and its RAM read is flagged
  assign store_fwd_valid = store_pipe_valid[1] && fwd_roll && !store_bad[store_pipe_idx[1]];
  assign store_rd_poisoned = store_pipe_valid[StoreRdLat] && !store_pipe_fwd_q && store_bad[store_pipe_idx[StoreRdLat]];
  assign store_fwd_data  = store_fwd_valid ? store[store_pipe_idx[1]] : wz_store_entry_t'({$urandom(), $urandom()});
  assign store_rd_data = (store_pipe_valid[StoreRdLat] && !store_pipe_fwd_q) ? store[store_pipe_idx[StoreRdLat]]
                                                      : wz_store_entry_t'({$urandom(), $urandom()});

  // Tracker model: grants in the same cycle, lane 1 only with lane 0
  always_comb begin
    hz_grant = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      hz_slot[lane] = SLOT_W'(hz_req[lane].tag * 5 + 3);
    end
    if (head_only) begin
      // every position is busy, so only the ring head passes, one quad at a time
      hz_grant[0] = hz_valid[0] && hz_req[0].tag == ring_head && retire_wait == 0;
    end else if (hz_valid[0] && expect_queue.exists(
            hz_req[0].tag
        ) && expect_queue[hz_req[0].tag] != blocked_queue && grant_roll[0]) begin
      hz_grant[0] = 1'b1;
      hz_grant[1] = hz_valid[1] && grant_roll[1];
    end
  end

  logic [1:0] grant_roll;

  always @(posedge clk) begin
    grant_roll    <= {($urandom_range(0, 99) < grant_percent), ($urandom_range(0, 99) < grant_percent)};
    out_ready     <= ($urandom_range(0, 99) < ready_percent);
    resident_q[1] <= ($urandom_range(0, 99) < resident_percent);
    fwd_roll      <= ($urandom_range(0, 1) == 0);
    store_pipe_fwd_q <= store_fwd_valid;
    resident_q[0] <= 1'b1;
    if (!rst_n) begin
      store_pipe_valid <= '0;
    end else begin
      store_pipe_valid <= {store_pipe_valid[StoreRdLat-1:1], store_rd_valid};
      store_pipe_idx   <= {store_pipe_idx[StoreRdLat-1:1], store_rd_idx};
      if (store_rd_valid) begin
        store_reads[store_rd_idx]++;
        if (!((head_valid[0] && head[0].desc.store_idx == store_rd_idx)
              || (head_valid[1] && head[1].desc.store_idx == store_rd_idx))) begin
          $error("store read of entry %0d, not a head", store_rd_idx);
          errors++;
        end
        if (store_reads[store_rd_idx] > 1) begin
          $error("store entry %0d read twice", store_rd_idx);
          errors++;
        end
      end
      if (hz_valid[0] && !hz_grant[0]) refusals++;
      // the ring head retires a few cycles after its grant
      if (head_only) begin
        if (hz_grant[0]) begin
          retire_wait = 3;
        end else if (retire_wait > 0) begin
          retire_wait--;
          if (retire_wait == 0) retire_tag++;
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (hz_grant[lane]) begin
          granted_slot[hz_req[lane].tag] = hz_slot[lane];
          if (expect_queue.exists(hz_req[lane].tag)) granted_last[expect_queue[hz_req[lane].tag]] = hz_req[lane].tag;
          if (!expect_quad.exists(hz_req[lane].tag)) begin
            $error("grant for unknown tag %0d", hz_req[lane].tag);
            errors++;
          end else if (hz_req[lane].quad_idx != expect_quad[hz_req[lane].tag].quad_idx
                       || hz_req[lane].tile_x != expect_quad[hz_req[lane].tag].tile_x
                       || hz_req[lane].late_update != (expect_hz_tile[hz_req[lane].tag] && !abort_discard
                                                       && expect_quad[hz_req[lane].tag].test_mode != MODE_EARLY)
                       || hz_req[lane].needs_tile != (expect_hz_tile[hz_req[lane].tag] && !abort_discard)) begin
            $error("hazard request for tag %0d has the wrong position: quad %0d tile %0d late %0d needs %0d, expected %0d %0d tile %0d mode %0d",
                   hz_req[lane].tag, hz_req[lane].quad_idx, hz_req[lane].tile_x, hz_req[lane].late_update,
                   hz_req[lane].needs_tile, expect_quad[hz_req[lane].tag].quad_idx, expect_hz_tile[hz_req[lane].tag],
                   expect_quad[hz_req[lane].tag].tile_x, expect_quad[hz_req[lane].tag].test_mode);
            errors++;
          end
        end
      end
      for (int queue = 0; queue < 2; queue++) begin
        if (head_pop[queue]) begin
          packet_t packet;
          packet = queue_q[queue].pop_front();
          if (!(store_rd_valid && store_rd_idx == packet.grant.desc.store_idx)) begin
            $error("queue %0d popped without its store read", queue);
            errors++;
          end
          if (queue == 1 && packet.grant.entry_counted) miss_open.push_back(packet);
        end
      end
      // a miss packet is done only after its last quad
      if (miss_done_valid) begin
        if (miss_open.size() == 0) begin
          $error("miss packet done with none open");
          errors++;
        end else begin
          packet_t packet;
          packet = miss_open.pop_front();
          if (granted_last[1] != TAG_W'(RingW'(packet.grant.first_tag + TAG_W'(packet.grant.desc.quad_count) - 1'b1))
              || miss_done_entry != packet.grant.cache_entry) begin
            $error("miss packet at tag %0d done before its last quad left", packet.grant.first_tag);
            errors++;
          end
        end
      end
      // a confirmed cull is counted once, in the cycle after its first quad is granted
      if (count_due) begin
        if (!culled_tile || culled_samples != count_due_samples) begin
          $error("confirmed cull counted as %0d tiles and %0d samples, expected 1 and %0d", culled_tile,
                 culled_samples, count_due_samples);
          errors++;
        end
      end else if (culled_tile) begin
        $error("cull counted with no confirmed packet");
        errors++;
      end
      if (!culled_tile && culled_samples != '0) begin
        $error("culled samples %0d without a culled tile", culled_samples);
        errors++;
      end
      if (culled_tile) begin
        culls_seen++;
        cull_samples_seen += culled_samples;
      end
      if (hz_grant[0] && hz_req[0].tag == watch_tag) watch_seen = 1'b1;
      count_due = hz_grant[0] && cull_samples_at.exists(hz_req[0].tag);
      if (count_due) begin
        count_due_samples = cull_samples_at[hz_req[0].tag];
        cull_samples_at.delete(hz_req[0].tag);
      end
      if (poison_valid) begin
        if (!poison_expected.exists(poison_entry) || poison_expected[poison_entry] == 0) begin
          $error("store poisoning of entry %0d, expected none", poison_entry);
          errors++;
        end else begin
          poison_expected[poison_entry]--;
        end
        entry_poisoned[poison_entry] = 1'b1;
      end
      cycle++;
      // output checks
      if (out_valid && out_ready) begin
        if (window_quads == 0) first_out_cycle = cycle;
        last_out_cycle = cycle;
        window_quads += $countones(out_lane_valid);
        if (!out_lane_valid[0]) begin
          $error("output without lane 0");
          errors++;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_lane_valid[lane]) begin
            wz_quad_t             want;
            logic     [TAG_W-1:0] tag;
            int                   queue;
            tag = out_quad[lane].tag;
            if (!expect_quad.exists(tag)) begin
              $error("unexpected quad tag %0d", tag);
              errors++;
            end else begin
              want      = expect_quad[tag];
              want.slot = granted_slot[tag];
              if (poisoned_free.exists(tag)) begin
                want.poisoned = out_quad[lane].poisoned;
                if (out_quad[lane].poisoned) late_marks++;
                poisoned_free.delete(tag);
              end
              queue     = expect_queue[tag];
              if (out_quad[lane] !== want) begin
                $error("quad tag %0d differs: %h, expected %h", tag, out_quad[lane], want);
                errors++;
              end
              if (seen_any[queue] && (RingW'(tag - last_tag_of_queue[queue]) == '0
                                      || RingW'(tag - last_tag_of_queue[queue]) > RingW'(QuadsInFlight))) begin
                $error("queue %0d out of order at tag %0d", queue, tag);
                errors++;
              end
              if (queue == blocked_queue) begin
                $error("quad of the blocked queue left");
                errors++;
              end else if (blocked_queue >= 0) begin
                quads_while_blocked++;
              end
              if (pending_tags[queue].size() != 0 && pending_tags[queue][0] == tag) begin
                void'(pending_tags[queue].pop_front());
              end
              seen_any[queue]          = 1'b1;
              last_tag_of_queue[queue] = tag;
              expect_quad.delete(tag);
              expect_queue.delete(tag);
              quads_out++;
            end
          end
        end
        if (out_lane_valid == 2'b11 && out_quad[0].samples_log2 == 2'd3) begin
          $error("two quads at 8x");
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  // Testbench state changes at the falling edge, away from the sampling edge
  task automatic fill_queues(input int packets, input int queue_pick);
    @(negedge clk);
    for (int count = 0; count < packets; count++) begin
      int queue;
      queue = (queue_pick >= 0) ? queue_pick : $urandom_range(0, 1);
      queue_q[queue].push_back(make_packet(queue));
    end
  endtask

  task automatic drain(input string name, input int limit);
    int cycles;
    cycles = 0;
    while ((expect_quad.size() != 0 || !idle) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    if (expect_quad.size() != 0) begin
      $error("%s: %0d quads never came out", name, expect_quad.size());
      errors++;
    end
    if (miss_open.size() != 0) begin
      $error("%s: %0d miss packets never reported done", name, miss_open.size());
      errors++;
    end
    $display("%s: %0d quads out in %0d cycles, %0d refusals", name, quads_out, cycles, refusals);
    @(negedge clk);
  endtask

  // Quads per clock from the first to the last quad out of a full-rate burst
  task automatic rate_check(input string name, input int packets, input int queue, input real want);
    real rate;
    window_quads = 0;
    // the other queue's last tag is too old to compare with once this burst has run
    seen_any = '{0, 0};
    fill_queues(packets, queue);
    drain(name, 4000);
    rate = real'(window_quads) / real'(last_out_cycle - first_out_cycle + 1);
    $display("%s: %0d quads in %0d cycles, %0.2f quads per clock", name, window_quads,
             last_out_cycle - first_out_cycle + 1, rate);
    if (rate < want) begin
      $error("%s: %0.2f quads per clock, expected at least %0.2f", name, rate, want);
      errors++;
    end
  endtask

  // Every confirmed cull counted exactly once, every refusal seen, every store poisoning sent
  task automatic check_culls(input string name);
    if (culls_seen != culls_expected || cull_samples_seen != cull_samples_expected) begin
      $error("%s: %0d culls of %0d samples counted, expected %0d of %0d", name, culls_seen, cull_samples_seen,
             culls_expected, cull_samples_expected);
      errors++;
    end
    if (cull_samples_at.size() != 0 || count_due) begin
      $error("%s: %0d confirmed culls never counted", name, cull_samples_at.size());
      errors++;
    end
    foreach (poison_expected[entry]) begin
      if (poison_expected[entry] != 0) begin
        $error("%s: store poisoning of entry %0d never sent", name, entry);
        errors++;
      end
    end
    $display("%s: %0d culls confirmed (%0d samples), %0d refused", name, culls_seen, cull_samples_seen,
             pending_refused);
  endtask

  // Pending packet of the given entry with no refusal cause of its own
  function automatic packet_t pending_packet(input int queue, input logic [CACHE_ENTRY_W-1:0] entry,
                                             input bit counted);
    packet_t packet;
    packet                           = random_packet(queue);
    packet.grant.desc.cull_pending   = 1'b1;
    packet.grant.desc.test_mode      = wz_test_mode_e'($urandom_range(0, 1));
    packet.grant.desc.poisoned       = 1'b0;
    packet.grant.tile_poisoned       = 1'b0;
    packet.grant.cache_entry         = entry;
    packet.grant.entry_counted       = counted;
    packet.store_bad                 = 1'b0;
    return packet;
  endfunction

  // Ordinary packet that uses the tile of the given entry
  function automatic packet_t tile_packet(input int queue, input logic [CACHE_ENTRY_W-1:0] entry);
    packet_t packet;
    packet                           = random_packet(queue);
    packet.grant.desc.cull_pending   = 1'b0;
    packet.grant.desc.needs_tile     = 1'b1;
    packet.grant.desc.poisoned       = 1'b0;
    packet.grant.tile_poisoned       = 1'b0;
    packet.grant.cache_entry         = entry;
    packet.grant.entry_counted       = (queue == 1);
    packet.store_bad                 = 1'b0;
    return packet;
  endfunction

  // A store error in a miss packet poisons its tile, and the pending packets of that tile behind
  // it are refused, whether the split holds them read ahead or reads them later. A pending packet
  // that is counted at no entry, and one of another tile, are still confirmed. The failing packet
  // is a tile packet or a pending packet counted at the entry.
  task automatic store_poison_round(input logic [CACHE_ENTRY_W-1:0] entry, input logic [CACHE_ENTRY_W-1:0] other,
                                    input bit pending_error);
    packet_t packet;
    @(negedge clk);
    for (int count = 0; count < 3; count++) begin
      packet = pending_packet(count % 2, other, count % 2 == 1);
      book_packet(packet, 1'b0);
      queue_q[packet.queue].push_back(packet);
    end
    // a full 8x pending packet of the tile, still being split when the error arrives
    force_samples = 3;
    force_quads = 16;
    packet = pending_packet(1, entry, 1'b1);
    force_samples = -1;
    force_quads = 0;
    late_mark_ok = 1'b1;
    book_packet(packet, 1'b0);
    late_mark_ok = 1'b0;
    queue_q[1].push_back(packet);
    // the error is queued once that packet is confirmed, so its outcome does not hang on timing
    watch_tag  = packet.grant.first_tag;
    watch_seen = 1'b0;
    while (!watch_seen) @(negedge clk);
    packet = pending_error ? pending_packet(1, entry, 1'b1) : tile_packet(1, entry);
    packet.store_bad = 1'b1;
    book_packet(packet, 1'b0);
    queue_q[1].push_back(packet);
    // read ahead beside the error, with an entry field that the poisoning must not reach
    packet = pending_packet(1, entry, 1'b0);
    book_packet(packet, 1'b0);
    queue_q[1].push_back(packet);
    for (int count = 0; count < 2; count++) begin
      packet = pending_packet(1, entry, 1'b1);
      book_packet(packet, 1'b1);
      queue_q[1].push_back(packet);
    end
    packet = tile_packet(0, other);
    book_packet(packet, 1'b0);
    queue_q[0].push_back(packet);
    packet = tile_packet(1, entry);
    book_packet(packet, 1'b1);
    queue_q[1].push_back(packet);
    packet = pending_packet(1, entry, 1'b1);
    book_packet(packet, 1'b1);
    queue_q[1].push_back(packet);
    packet = pending_packet(1, other, 1'b1);
    book_packet(packet, 1'b0);
    queue_q[1].push_back(packet);
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    #0.2;
    queue_q[0].delete();
    queue_q[1].delete();
    pending_tags[0].delete();
    pending_tags[1].delete();
    miss_open.delete();
    cull_samples_at.delete();
    poisoned_free.delete();
    count_due = 1'b0;
    expect_quad.delete();
    expect_queue.delete();
    granted_slot.delete();
    seen_any = '{0, 0};
    blocked_queue = -1;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    quads_out = 0;
    quads_expected = 0;
    refusals = 0;
    quads_while_blocked = 0;
    next_tag = '0;
    next_store = 0;
    blocked_queue = -1;
    head_only = 1'b0;
    retire_wait = 0;
    abort_discard = 1'b0;
    force_samples = -1;
    force_quads = 0;
    pending_percent = 0;
    store_bad_percent = 0;
    count_due = 1'b0;
    culls_expected = 0;
    culls_seen = 0;
    cull_samples_expected = 0;
    cull_samples_seen = 0;
    pending_refused = 0;
    late_mark_ok = 1'b0;
    late_marks = 0;
    cycle = 0;
    window_quads = 0;
    grant_percent = 100;
    ready_percent = 100;
    resident_percent = 100;
    seen_any = '{0, 0};
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Latency from a head appearing to its first quad at the output, every port ready
    begin
      int cycles;
      repeat (3) @(posedge clk);
      @(negedge clk);
      fill_queues(1, 0);
      cycles = 0;
      do begin
        @(negedge clk);
        cycles++;
      end while (!out_valid);
      $display("latency: head to split output %0d cycles", cycles);
      if (cycles > 3) begin
        $error("split latency %0d cycles, budget 3", cycles);
        errors++;
      end
      drain("latency", 100);
    end

    // Full rate
    fill_queues(60, -1);
    drain("full_rate", 4000);

    // Random refusals, backpressure and miss heads not resident
    grant_percent = 70;
    ready_percent = 70;
    resident_percent = 60;
    fill_queues(120, -1);
    drain("random", 8000);

    // One queue refused throughout: the other queue keeps flowing
    grant_percent = 100;
    ready_percent = 100;
    resident_percent = 100;
    blocked_queue = 1;
    fill_queues(10, 1);
    fill_queues(40, 0);
    repeat (400) @(posedge clk);
    @(negedge clk);
    if (quads_while_blocked == 0) begin
      $error("the hit queue did not move while the miss queue was refused");
      errors++;
    end
    blocked_queue = -1;
    drain("blocked_miss", 4000);
    blocked_queue = 0;
    quads_while_blocked = 0;
    fill_queues(10, 0);
    fill_queues(40, 1);
    repeat (400) @(posedge clk);
    @(negedge clk);
    if (quads_while_blocked == 0) begin
      $error("the miss queue did not move while the hit queue was refused");
      errors++;
    end
    blocked_queue = -1;
    drain("blocked_hit", 4000);

    // Every position busy, so only the ring head is granted. Once the first quads of a
    // packet retire, the ring head lies inside that packet while the other queue's head
    // is refused, and the packet must still be offered.
    head_only   = 1'b1;
    retire_wait = 0;
    retire_tag  = next_tag;
    for (int packet = 0; packet < 8; packet++) begin
      fill_queues(1, packet % 2);
    end
    drain("ring_head", 2000);
    head_only = 1'b0;

    // Resident stream in the hit queue: two quads per clock at 4x with no gap between
    // packets, even for packets of one split cycle, and one quad per clock at 8x
    force_samples = 2;
    force_quads = 2;
    rate_check("rate_4x_two_quads", 60, 0, 1.9);
    force_quads = 16;
    rate_check("rate_4x_full_tiles", 12, 0, 1.9);
    force_quads = 3;
    rate_check("rate_4x_three_quads", 40, 0, 1.4);
    // The same from the miss queue with every tile resident, so miss packets follow
    // each other with no idle cycle
    resident_percent = 100;
    force_quads = 2;
    rate_check("rate_4x_miss_two_quads", 60, 1, 1.9);
    force_quads = 16;
    rate_check("rate_4x_miss_full_tiles", 12, 1, 1.9);
    force_samples = 3;
    force_quads   = 4;
    rate_check("rate_8x", 30, 0, 0.95);
    force_samples = -1;
    force_quads = 0;

    // Discard abort: every quad still takes a slot, without hazard fields, and leaves
    // with empty coverage
    abort_discard = 1'b1;
    seen_any = '{0, 0};
    fill_queues(30, -1);
    drain("abort_discard", 4000);
    abort_discard = 1'b0;

    // Provisional culls among ordinary packets of both queues. A confirmed cull comes out with
    // no coverage and no tile access and is counted once, and a refused one (descriptor
    // poisoned, tile poisoned, store entry failing its check) comes out as a poisoned packet.
    pending_percent = 40;
    store_bad_percent = 15;
    grant_percent = 75;
    ready_percent = 75;
    resident_percent = 70;
    seen_any = '{0, 0};
    for (int round = 0; round < 2; round++) begin
      fill_queues(90, -1);
      drain("provisional_culls", 8000);
      check_culls("provisional_culls");
    end
    force_quads = 16;
    force_samples = 3;
    fill_queues(12, -1);
    drain("provisional_culls_8x_full", 4000);
    check_culls("provisional_culls_8x_full");
    force_quads = 0;
    force_samples = -1;
    pending_percent = 0;
    store_bad_percent = 0;
    if (culls_seen == 0 || pending_refused == 0) begin
      $error("provisional culls: %0d confirmed and %0d refused, both expected", culls_seen, pending_refused);
      errors++;
    end

    // Store errors that poison a tile behind and ahead of its pending packets
    for (int round = 0; round < 6; round++) begin
      grant_percent    = (round < 3) ? 100 : 70;
      ready_percent    = (round < 3) ? 100 : 70;
      resident_percent = (round < 3) ? 100 : 60;
      seen_any = '{0, 0};
      store_poison_round(CACHE_ENTRY_W'(10 + 2 * round), CACHE_ENTRY_W'(11 + 2 * round), round % 2 == 1);
      drain($sformatf("store_poison_%0d", round), 4000);
      check_culls($sformatf("store_poison_%0d", round));
    end
    for (int entry = 0; entry < (1 << CACHE_ENTRY_W); entry++) entry_poisoned[entry] = 1'b0;
    $display("store_poison: %0d quads of confirmed culls marked poisoned while their packet was split", late_marks);
    if (late_marks == 0) begin
      $error("store_poison: no store error arrived while a confirmed cull was split");
      errors++;
    end

    // During a discard abort a clean pending packet is still confirmed and counted
    grant_percent = 100;
    ready_percent = 100;
    resident_percent = 100;
    abort_discard = 1'b1;
    pending_percent = 50;
    seen_any = '{0, 0};
    fill_queues(30, -1);
    drain("provisional_culls_abort", 4000);
    check_culls("provisional_culls_abort");
    abort_discard = 1'b0;
    pending_percent = 0;

    // Reset in mid-traffic, then packets from the first cycle after it
    grant_percent = 80;
    ready_percent = 80;
    fill_queues(40, -1);
    repeat (50) @(posedge clk);
    reset_all();
    for (int entry = 0; entry < StoreEntries; entry++) store_reads[entry] = 0;
    fill_queues(40, -1);
    drain("after_reset", 4000);

    if (quads_out < 500) begin
      $error("only %0d quads out", quads_out);
      errors++;
    end
    if (errors != 0) $fatal(1, "wz_quad_split_tb FAILED: %0d errors", errors);
    $display("wz_quad_split_tb PASSED: %0d quads checked", quads_out);
    $finish;
  end

endmodule
