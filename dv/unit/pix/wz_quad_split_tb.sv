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
      .front_split_store_rd_poisoned(1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .split_cache_poison_valid  (),
      .split_cache_poison_entry  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .split_order_hz_valid      (hz_valid),
      .split_order_hz_req        (hz_req),
      .order_split_hz_grant      (hz_grant),
      .order_split_slot          (hz_slot),
      .ctrl_all_abort_discard    (abort_discard),
      .split_early_valid         (out_valid),
      .early_split_ready         (out_ready),
      .split_early_lane_valid    (out_lane_valid),
      .split_early_quad          (out_quad),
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

  // Expected quads by tag
  wz_quad_t                     expect_quad         [logic          [TAG_W-1:0]];
  bit                           expect_hz_tile      [logic          [TAG_W-1:0]];
  int                           expect_queue        [logic          [TAG_W-1:0]];
  logic            [SLOT_W-1:0] granted_slot        [logic          [TAG_W-1:0]];
  int                           last_quad_of_queue  [           2];
  logic            [ TAG_W-1:0] last_tag_of_queue   [           2];
  bit                           seen_any            [           2];

  function automatic packet_t make_packet(input int queue);
    packet_t packet;
    int      samples_log2;
    packet.queue                   = queue;
    packet.grant                   = '0;
    packet.grant.desc.store_idx    = STORE_IDX_W'(next_store);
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
    packet.grant.desc.quad_count = QUAD_COUNT_W'($countones(packet.grant.desc.quad_mask));
    packet.grant.first_tag       = next_tag;
    next_tag                     = TAG_W'(RingW'(next_tag + TAG_W'(packet.grant.desc.quad_count)));
    store[next_store]            = packet.data;
    store_reads[next_store]      = 0;
    next_store                   = (next_store + 1) % StoreEntries;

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
          // A poisoned grant holds no pin, so its quads read no line and unpin nothing
          want.needs_tile   = packet.grant.desc.needs_tile && !packet.grant.desc.poisoned;
          want.hiz_accept   = packet.grant.desc.hiz_accept;
          want.poisoned     = packet.grant.desc.poisoned || packet.grant.tile_poisoned;
          want.coverage     = abort_discard ? '0 : packet.data.coverage[quad*32+:32];
          want.plane_a      = packet.data.plane_a;
          want.plane_b      = packet.data.plane_b;
          want.plane_c      = packet.data.plane_c;
          expect_quad[tag]  = want;
          expect_hz_tile[tag] = packet.grant.desc.needs_tile;
          pending_tags[queue].push_back(tag);
          expect_queue[tag] = queue;
          quads_expected++;
          rank++;
        end
      end
    end

    // A miss packet is counted at its tag entry when it uses the tile, and a packet that needs no
    // tile access is counted there when its tile has an entry
    packet.grant.entry_counted = (queue == 1) && (desc_uses_tile(packet.grant.desc) || $urandom_range(0, 1) == 0);
    return packet;
  endfunction

  // Heads, with the miss queue head not always resident
  logic [LANES-1:0] resident_q;
  always_comb begin
    for (int queue = 0; queue < 2; queue++) begin
      head_valid[queue] = rst_n && queue_q[queue].size() != 0 && (queue == 0 || resident_q[queue]);
      head[queue]       = (queue_q[queue].size() != 0) ? queue_q[queue][0].grant : '0;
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
  assign store_fwd_valid = store_pipe_valid[1] && fwd_roll;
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
                       || (abort_discard && hz_req[lane].needs_tile)) begin
            $error("hazard request for tag %0d has the wrong position", hz_req[lane].tag);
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
