// =============================================================================
// wz_quad_split.sv : Data-stage arbitration and quad split
// =============================================================================

module wz_quad_split
  import wz_pkg::*;
#(
    parameter int unsigned MSAA_MAX        = MSAA_MAX_DEFAULT,
    parameter int unsigned QUADS_IN_FLIGHT = QUADS_IN_FLIGHT_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Queue heads from the depth cache
    input  logic      [LANES-1:0] cache_split_head_valid,
    input  wz_grant_t [LANES-1:0] cache_split_head,
    output logic      [LANES-1:0] split_cache_head_pop,
    input  logic      [TAG_W-1:0] order_all_ring_head,

    // Miss-queue packet fully granted
    output logic                     split_cache_miss_done_valid,
    output logic [CACHE_ENTRY_W-1:0] split_cache_miss_done_entry,

    // Pinless hit-queue packet fully granted
    output logic                     split_cache_hit_done_valid,
    output logic [CACHE_ENTRY_W-1:0] split_cache_hit_done_entry,

    // Packet store
    output logic                              split_front_store_rd_valid,
    output logic            [STORE_IDX_W-1:0] split_front_store_rd_idx,
    input  wz_store_entry_t                   front_split_store_rd_data,
    input  logic                              front_split_store_rd_poisoned,
    input  logic                              front_split_store_fwd_valid,
    input  wz_store_entry_t                   front_split_store_fwd_data,

    // Tile poisoned by a packet-store error
    output logic                     split_cache_poison_valid,
    output logic [CACHE_ENTRY_W-1:0] split_cache_poison_entry,

    // Hazard check and late slot
    output logic           [LANES-1:0]             split_order_hz_valid,
    output wz_hazard_req_t [LANES-1:0]             split_order_hz_req,
    input  logic           [LANES-1:0]             order_split_hz_grant,
    input  logic           [LANES-1:0][SLOT_W-1:0] order_split_slot,

    // Abort in discard mode
    input logic ctrl_all_abort_discard,

    // Quads to the early test
    output logic                 split_early_valid,
    input  logic                 early_split_ready,
    output logic     [LANES-1:0] split_early_lane_valid,
    output wz_quad_t [LANES-1:0] split_early_quad,

    // Confirmed provisional culls
    output logic                         split_ctrl_culled_tile,
    output logic [TILE_SAMPLE_CNT_W-1:0] split_ctrl_culled_samples,

    output logic split_ctrl_idle
);

  localparam int unsigned STORE_RD_LAT = 2;
  localparam int unsigned RingW = $clog2(order_ring_entries(QUADS_IN_FLIGHT));

  // Tags wrap at the ring size, which is below the tag width in the smaller builds
  function automatic logic [TAG_W-1:0] ring_step(input logic [TAG_W-1:0] tag, input logic [1:0] step);
    return TAG_W'(RingW'(tag + TAG_W'(step)));
  endfunction

  // A provisionally culled grant holds no pin, and its cache entry is valid only when it is
  // counted there, so only then can a poisoning of that entry reach it
  /* verilator lint_off UNUSEDSIGNAL */  // the grant is read in part
  function automatic logic grant_on_entry(input wz_grant_t grant);
    if (grant.desc.cull_pending) return grant.entry_counted && !grant.desc.poisoned;
    return desc_uses_tile(grant.desc);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Queues = 2;
  localparam int unsigned Contexts = STORE_RD_LAT + 2;
  localparam int unsigned CtxW = $clog2(Contexts);
  localparam int unsigned OutW = LANES + LANES * $bits(wz_quad_t);

  localparam int unsigned HIT = 0;
  localparam int unsigned MISS = 1;

  // Tags are wider than the ring in the smaller builds, where the upper bits stay zero
  logic unused_ring_head_bits;
  assign unused_ring_head_bits = ^order_all_ring_head;

  if (MSAA_MAX > MAX_SAMPLES) begin : g_bad_msaa
    $error("wz_quad_split: MSAA_MAX above the supported sample count");
  end

  // ===========================================================================
  // Packet contexts
  // ===========================================================================

  // Each queue is popped when its store entry is read, so up to four packets per queue
  // are read ahead and the next one is loaded before the current one is split. A miss
  // packet is reported done only when its last quad is granted, because the tag stage
  // sends later packets of that tile to the hit queue once it has none queued.
  function automatic logic [CtxW-1:0] ctx_next(input logic [CtxW-1:0] index);
    if (index == CtxW'(Contexts - 1)) return '0;
    return index + 1'b1;
  endfunction

  logic            [    Queues-1:0][  Contexts-1:0]                 ctx_valid_q;
  logic            [    Queues-1:0][  Contexts-1:0]                 ctx_loaded_q;
  wz_grant_t       [    Queues-1:0][  Contexts-1:0]                 ctx_grant_q;
  logic            [    Queues-1:0][  Contexts-1:0][TILE_QUADS-1:0] ctx_mask_q;
  logic            [    Queues-1:0][  Contexts-1:0][     TAG_W-1:0] ctx_tag_q;
  logic            [    Queues-1:0][  Contexts-1:0][     TAG_W-1:0] ctx_tag_next_q;
  wz_store_entry_t [    Queues-1:0][  Contexts-1:0]                 ctx_data_q;
  logic            [    Queues-1:0][  Contexts-1:0]                 ctx_data_bad_q;
  logic            [    Queues-1:0][      CtxW-1:0]                 ctx_front_q;
  logic            [    Queues-1:0][      CtxW-1:0]                 ctx_back_q;
  logic            [    Queues-1:0]                                 ctx_refused_q;

  // Store reads in flight. A read served from the store's forward window arrives one
  // cycle early, and its RAM copy is dropped.
  logic            [STORE_RD_LAT:1]                                 read_valid_q;
  logic                                                             read_fast_q;
  logic                                                             fast_arrive;
  logic                                                             slow_arrive;
  logic            [STORE_RD_LAT:1]                                 read_queue_q;
  logic            [STORE_RD_LAT:1][      CtxW-1:0]                 read_ctx_q;

  logic            [    Queues-1:0]                                 front_valid;
  logic            [    Queues-1:0]                                 front_arriving;
  logic            [    Queues-1:0]                                 front_ready;
  wz_grant_t       [    Queues-1:0]                                 front_grant;
  logic            [    Queues-1:0][TILE_QUADS-1:0]                 front_mask;
  logic            [    Queues-1:0][     TAG_W-1:0]                 front_tag;
  logic            [    Queues-1:0][     TAG_W-1:0]                 front_tag_next;
  wz_store_entry_t [    Queues-1:0]                                 front_data;
  logic            [    Queues-1:0]                                 front_data_bad;

  assign fast_arrive = read_valid_q[1] && front_split_store_fwd_valid;
  assign slow_arrive = read_valid_q[STORE_RD_LAT] && !read_fast_q;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      logic [CtxW-1:0] front;
      logic            front_fast;
      logic            front_slow;
      front = ctx_front_q[queue];
      front_fast = fast_arrive && read_queue_q[1] == queue[0] && read_ctx_q[1] == front;
      front_slow = slow_arrive && read_queue_q[STORE_RD_LAT] == queue[0] && read_ctx_q[STORE_RD_LAT] == front;
      front_valid[queue] = ctx_valid_q[queue][front];
      front_arriving[queue] = front_fast || front_slow;
      front_ready[queue] = front_valid[queue] && (ctx_loaded_q[queue][front] || front_arriving[queue]);
      front_grant[queue] = ctx_grant_q[queue][front];
      front_mask[queue] = ctx_mask_q[queue][front];
      front_tag[queue] = ctx_tag_q[queue][front];
      front_tag_next[queue] = ctx_tag_next_q[queue][front];
      if (front_fast) begin
        front_data[queue]     = front_split_store_fwd_data;
        front_data_bad[queue] = 1'b0;
      end else if (front_slow) begin
        front_data[queue]     = front_split_store_rd_data;
        front_data_bad[queue] = front_split_store_rd_poisoned;
      end else begin
        front_data[queue]     = ctx_data_q[queue][front];
        front_data_bad[queue] = ctx_data_bad_q[queue][front];
      end
    end
  end

  // ===========================================================================
  // Store reads, oldest head first
  // ===========================================================================

  logic [Queues-1:0][RingW-1:0] head_age;
  logic [Queues-1:0]            read_want;
  logic [Queues-1:0]            read_take;
  logic                         miss_first;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      head_age[queue]  = RingW'(cache_split_head[queue].first_tag) - RingW'(order_all_ring_head);
      read_want[queue] = cache_split_head_valid[queue] && !ctx_valid_q[queue][ctx_back_q[queue]];
    end

    // older head first
    miss_first = head_age[MISS] < head_age[HIT];
    read_take  = '0;
    if (read_want[MISS] && (miss_first || !read_want[HIT])) begin
      read_take[MISS] = 1'b1;
    end else if (read_want[HIT]) begin
      read_take[HIT] = 1'b1;
    end
  end

  assign split_front_store_rd_valid = |read_take;
  assign split_front_store_rd_idx   = read_take[MISS] ? cache_split_head[MISS].desc.store_idx
                                                      : cache_split_head[HIT].desc.store_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      read_fast_q  <= 1'b0;
    end else begin
      read_valid_q <= {read_valid_q[STORE_RD_LAT-1:1], |read_take};
      read_fast_q  <= fast_arrive;
    end
  end

  always_ff @(posedge clk) begin
    read_queue_q <= {read_queue_q[STORE_RD_LAT-1:1], read_take[MISS]};
    read_ctx_q   <= {read_ctx_q[STORE_RD_LAT-1:1], read_take[MISS] ? ctx_back_q[MISS] : ctx_back_q[HIT]};
  end

  // ===========================================================================
  // Queue order
  // ===========================================================================

  // Contexts are ordered by the tag of their next quad, not by the first tag of the
  // packet, because the ring head moves into a packet once its first quads retire
  // and the first tag then looks like the youngest. Both the order and the ring-head
  // match are taken from the previous cycle to keep the subtract out of the grant path.
  // A late value changes only the priority for a cycle, never the result.
  logic [Queues-1:0][RingW-1:0] front_age;
  logic                         miss_older_q;
  logic [Queues-1:0]            front_at_head_q;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      front_age[queue] = RingW'(front_tag[queue]) - RingW'(order_all_ring_head);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_older_q    <= 1'b0;
      front_at_head_q <= '0;
    end else begin
      miss_older_q <= front_age[MISS] < front_age[HIT];
      for (int queue = 0; queue < Queues; queue++) begin
        front_at_head_q[queue] <= front_valid[queue] && front_age[queue] == '0;
      end
    end
  end

  // ===========================================================================
  // Provisional culls
  // ===========================================================================

  // A cull is decided at the first granted quad of its packet and held until the packet
  // leaves, because a store error of a younger packet of the tile can still mark the
  // context poisoned
  logic [Queues-1:0] cull_held_q;
  logic [Queues-1:0] front_pending;
  logic [Queues-1:0] front_cull_kill;
  logic [Queues-1:0] front_cull_new;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      logic refused;
      refused                = front_grant[queue].desc.poisoned || front_grant[queue].tile_poisoned;
      front_pending[queue]   = front_grant[queue].desc.cull_pending;
      front_cull_kill[queue] = front_pending[queue] && (cull_held_q[queue] || !refused);
      front_cull_new[queue]  = front_pending[queue] && !cull_held_q[queue] && !refused && !front_data_bad[queue];
    end
  end

  // ===========================================================================
  // Quad selection
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // grant and descriptor records are read in part

  logic                                             out_ready;
  logic                                             select_valid;
  logic                                             select_queue;
  wz_grant_t                                        select_grant;
  wz_store_entry_t                                  select_data;
  logic                                             select_data_bad;
  logic            [TILE_QUADS-1:0]                 select_mask;
  logic            [     TAG_W-1:0]                 select_tag;
  logic            [     TAG_W-1:0]                 select_tag_next;
  logic            [     LANES-1:0]                 lane_present;
  logic            [     LANES-1:0][QUAD_IDX_W-1:0] lane_quad;
  logic            [     LANES-1:0]                 lane_granted;
  logic            [TILE_QUADS-1:0]                 mask_after;
  logic                                             select_pending;
  logic                                             select_culled;

  always_comb begin
    logic [Queues-1:0] candidate;
    logic [Queues-1:0] head_first;
    for (int queue = 0; queue < Queues; queue++) begin
      candidate[queue]  = front_ready[queue] && front_mask[queue] != '0;
      head_first[queue] = front_at_head_q[queue] && !ctx_refused_q[queue];
    end
    select_valid = |candidate;
    if (candidate[HIT] && candidate[MISS]) begin
      // the ring head first, then the oldest, except that a refused head gives way
      if (head_first[HIT] != head_first[MISS]) begin
        select_queue = head_first[MISS];
      end else if (ctx_refused_q[MISS] && !ctx_refused_q[HIT]) begin
        select_queue = 1'(HIT);
      end else if (ctx_refused_q[HIT] && !ctx_refused_q[MISS]) begin
        select_queue = 1'(MISS);
      end else begin
        select_queue = miss_older_q;
      end
    end else begin
      select_queue = candidate[MISS];
    end
    select_grant    = front_grant[select_queue];
    select_data     = front_data[select_queue];
    select_data_bad = front_data_bad[select_queue];
    select_mask     = front_mask[select_queue];
    select_tag      = front_tag[select_queue];
    select_tag_next = front_tag_next[select_queue];
    select_pending  = front_pending[select_queue];
    select_culled   = front_cull_kill[select_queue];
  end

  // Lowest two quads left in each mask, found before the queue select
  logic [Queues-1:0][LANES-1:0]                 queue_present;
  logic [Queues-1:0][LANES-1:0][QUAD_IDX_W-1:0] queue_quad;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      logic [TILE_QUADS-1:0] rest;
      queue_present[queue] = '0;
      queue_quad[queue]    = '0;
      rest                 = front_mask[queue];
      for (int lane = 0; lane < LANES; lane++) begin
        for (int quad = TILE_QUADS - 1; quad >= 0; quad--) begin
          if (rest[quad]) begin
            queue_present[queue][lane] = 1'b1;
            queue_quad[queue][lane]    = QUAD_IDX_W'(quad);
          end
        end
        if (queue_present[queue][lane]) begin
          rest[queue_quad[queue][lane]] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    lane_present = queue_present[select_queue];
    lane_quad    = queue_quad[select_queue];
    // one quad per clock at 8x
    if (select_grant.desc.samples_log2 == 2'd3) begin
      lane_present[1] = 1'b0;
    end
    if (!select_valid || !out_ready) begin
      lane_present = '0;
    end
  end

  // During a discard abort every quad still takes its slot, so that it retires through
  // the ring, but it neither waits on nor raises a hazard count. Neither does a quad of a
  // provisional cull, whichever way the cull is decided, because it reads and writes nothing.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wz_desc_t desc;
      desc = select_grant.desc;
      split_order_hz_valid[lane] = lane_present[lane];
      split_order_hz_req[lane].tag = (lane == 0) ? select_tag : select_tag_next;
      split_order_hz_req[lane].surface = desc.surface;
      split_order_hz_req[lane].tile_x = desc.tile_x;
      split_order_hz_req[lane].tile_y = desc.tile_y;
      split_order_hz_req[lane].quad_idx = lane_quad[lane];
      split_order_hz_req[lane].test_mode = desc.test_mode;
      split_order_hz_req[lane].needs_tile = desc.needs_tile && !select_pending && !ctrl_all_abort_discard;
      split_order_hz_req[lane].late_update = desc.needs_tile && !select_pending && !ctrl_all_abort_discard
                                          && (desc.test_mode == MODE_EARLY_REJECT || desc.test_mode == MODE_LATE);
    end
    lane_granted[0] = lane_present[0] && order_split_hz_grant[0];
    lane_granted[1] = lane_granted[0] && lane_present[1] && order_split_hz_grant[1];
    mask_after = select_mask;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_granted[lane]) begin
        mask_after[lane_quad[lane]] = 1'b0;
      end
    end
  end

  // Quads in the order they were granted
  wz_quad_t [LANES-1:0]                 out_quad;
  logic     [LANES-1:0][QUAD_COV_W-1:0] lane_coverage;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_coverage[lane] = select_data.coverage[{lane_quad[lane], 2'd0, 3'd0}+:QUAD_COV_W];
      // A quad whose store entry failed its check has no coverage to trust, so it retires
      // unissued, and so does every quad of a confirmed cull
      if (ctrl_all_abort_discard || select_data_bad || select_culled) begin
        lane_coverage[lane] = '0;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wz_desc_t desc;
      desc                        = select_grant.desc;
      out_quad[lane].tag          = split_order_hz_req[lane].tag;
      out_quad[lane].cache_entry  = select_grant.cache_entry;
      out_quad[lane].tile_x       = desc.tile_x;
      out_quad[lane].tile_y       = desc.tile_y;
      out_quad[lane].quad_idx     = lane_quad[lane];
      out_quad[lane].surface      = desc.surface;
      out_quad[lane].draw_idx     = desc.draw_idx;
      out_quad[lane].format       = desc.format;
      out_quad[lane].samples_log2 = desc.samples_log2;
      out_quad[lane].test_mode    = desc.test_mode;
      out_quad[lane].back_facing  = desc.back_facing;
      // A poisoned or provisionally culled grant holds no pin, so its quads read no line and unpin nothing
      out_quad[lane].needs_tile   = desc.needs_tile && !desc.poisoned && !desc.cull_pending;
      out_quad[lane].hiz_accept   = desc.hiz_accept;
      out_quad[lane].poisoned     = desc.poisoned || select_grant.tile_poisoned || select_data_bad;
      out_quad[lane].slot         = order_split_slot[lane];
      out_quad[lane].coverage     = lane_coverage[lane];
      out_quad[lane].plane_a      = select_data.plane_a;
      out_quad[lane].plane_b      = select_data.plane_b;
      out_quad[lane].plane_c      = select_data.plane_c;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  logic            out_push;
  logic            out_valid;
  logic [OutW-1:0] out_data;
  logic [     1:0] out_count;

  assign out_push = lane_granted[0];

  wz_fifo #(
      .WIDTH(OutW),
      .DEPTH(2)
  ) u_out_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (out_push),
      .fifo_in_ready (out_ready),
      .fifo_in_data  ({lane_granted, out_quad}),
      .fifo_out_valid(out_valid),
      .fifo_out_ready(early_split_ready),
      .fifo_out_data (out_data),
      .fifo_count    (out_count)
  );

  assign split_early_valid      = out_valid;
  assign split_early_lane_valid = out_valid ? out_data[OutW-1-:LANES] : '0;
  assign split_early_quad       = out_data[OutW-LANES-1:0];

  // ===========================================================================
  // Context update and head pop
  // ===========================================================================

  logic [Queues-1:0] advance;
  logic [Queues-1:0] split_here;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      split_here[queue] = select_valid && select_queue == queue[0] && lane_granted[0];
      advance[queue]    = front_ready[queue] && (front_mask[queue] == '0 || (split_here[queue] && mask_after == '0));
    end
  end

  assign split_cache_head_pop = read_take;

  assign split_cache_miss_done_valid = advance[MISS] && front_grant[MISS].entry_counted;
  assign split_cache_miss_done_entry = front_grant[MISS].cache_entry;
  assign split_cache_hit_done_valid  = advance[HIT] && front_grant[HIT].entry_counted;
  assign split_cache_hit_done_entry  = front_grant[HIT].cache_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q   <= '0;
      ctx_loaded_q  <= '0;
      ctx_front_q   <= '0;
      ctx_back_q    <= '0;
      ctx_refused_q <= '0;
    end else begin
      for (int queue = 0; queue < Queues; queue++) begin
        if (read_take[queue]) begin
          ctx_valid_q[queue][ctx_back_q[queue]]  <= 1'b1;
          ctx_loaded_q[queue][ctx_back_q[queue]] <= 1'b0;
          ctx_back_q[queue]                      <= ctx_next(ctx_back_q[queue]);
        end
        if (slow_arrive && read_queue_q[STORE_RD_LAT] == queue[0]) begin
          ctx_loaded_q[queue][read_ctx_q[STORE_RD_LAT]] <= 1'b1;
        end
        if (fast_arrive && read_queue_q[1] == queue[0]) begin
          ctx_loaded_q[queue][read_ctx_q[1]] <= 1'b1;
        end
        if (advance[queue]) begin
          ctx_valid_q[queue][ctx_front_q[queue]] <= 1'b0;
          ctx_front_q[queue]                     <= ctx_next(ctx_front_q[queue]);
        end

        // A context that reaches the ring head is tried again even if it was refused
        if (select_valid && select_queue == queue[0] && lane_present[0] && !advance[queue]) begin
          ctx_refused_q[queue] <= !lane_granted[0];
        end else if (advance[queue] || (front_valid[queue] && front_age[queue] == '0 && !front_at_head_q[queue])) begin
          ctx_refused_q[queue] <= 1'b0;
        end
      end
    end
  end

  // A store error poisons its tile before the tag entry shows it, so the packets of
  // that tile already read ahead, and heads read in the next two cycles, take the flag here.
  logic                     store_poison_now;
  logic [CACHE_ENTRY_W-1:0] store_poison_entry_now;

  always_ff @(posedge clk) begin
    for (int queue = 0; queue < Queues; queue++) begin
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        if (store_poison_now && ctx_valid_q[queue][ctx] && ctx_grant_q[queue][ctx].cache_entry == store_poison_entry_now
            && grant_on_entry(ctx_grant_q[queue][ctx])) begin
          ctx_grant_q[queue][ctx].tile_poisoned <= 1'b1;
        end
      end
      if (read_take[queue]) begin
        ctx_grant_q[queue][ctx_back_q[queue]] <= cache_split_head[queue];
        if ((store_poison_now && cache_split_head[queue].cache_entry == store_poison_entry_now) ||
            (split_cache_poison_valid && cache_split_head[queue].cache_entry == split_cache_poison_entry)) begin
          ctx_grant_q[queue][ctx_back_q[queue]].tile_poisoned <= cache_split_head[queue].tile_poisoned ||
              grant_on_entry(cache_split_head[queue]);
        end
        ctx_mask_q[queue][ctx_back_q[queue]]     <= cache_split_head[queue].desc.quad_mask;
        ctx_tag_q[queue][ctx_back_q[queue]]      <= cache_split_head[queue].first_tag;
        ctx_tag_next_q[queue][ctx_back_q[queue]] <= ring_step(cache_split_head[queue].first_tag, 2'd1);
      end
      if (split_here[queue]) begin
        ctx_mask_q[queue][ctx_front_q[queue]] <= mask_after;
        if (lane_granted[1]) begin
          ctx_tag_q[queue][ctx_front_q[queue]]      <= ring_step(front_tag_next[queue], 2'd1);
          ctx_tag_next_q[queue][ctx_front_q[queue]] <= ring_step(front_tag_next[queue], 2'd2);
        end else begin
          ctx_tag_q[queue][ctx_front_q[queue]]      <= front_tag_next[queue];
          ctx_tag_next_q[queue][ctx_front_q[queue]] <= ring_step(front_tag_next[queue], 2'd1);
        end
      end
      if (slow_arrive && read_queue_q[STORE_RD_LAT] == queue[0]) begin
        ctx_data_q[queue][read_ctx_q[STORE_RD_LAT]]     <= front_split_store_rd_data;
        ctx_data_bad_q[queue][read_ctx_q[STORE_RD_LAT]] <= front_split_store_rd_poisoned;
      end
      if (fast_arrive && read_queue_q[1] == queue[0]) begin
        ctx_data_q[queue][read_ctx_q[1]]     <= front_split_store_fwd_data;
        ctx_data_bad_q[queue][read_ctx_q[1]] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Confirmed culls
  // ===========================================================================

  logic cull_count;

  assign cull_count = |(split_here & front_cull_new);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cull_held_q               <= '0;
      split_ctrl_culled_tile    <= 1'b0;
      split_ctrl_culled_samples <= '0;
    end else begin
      for (int queue = 0; queue < Queues; queue++) begin
        if (advance[queue]) begin
          cull_held_q[queue] <= 1'b0;
        end else if (split_here[queue] && front_cull_new[queue]) begin
          cull_held_q[queue] <= 1'b1;
        end
      end
      split_ctrl_culled_tile    <= cull_count;
      split_ctrl_culled_samples <= cull_count ? select_grant.desc.sample_count : '0;
    end
  end

  // ===========================================================================
  // Store error poisons the tile
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // the entry and tile flags are taken
  wz_grant_t arriving_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      arriving_has_tile;

  assign arriving_grant    = ctx_grant_q[read_queue_q[STORE_RD_LAT]][read_ctx_q[STORE_RD_LAT]];
  assign arriving_has_tile = grant_on_entry(arriving_grant);

  assign store_poison_now = slow_arrive && front_split_store_rd_poisoned && arriving_has_tile;
  assign store_poison_entry_now = arriving_grant.cache_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_cache_poison_valid <= 1'b0;
    end else begin
      split_cache_poison_valid <= store_poison_now;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q[STORE_RD_LAT]) begin
      split_cache_poison_entry <= arriving_grant.cache_entry;
    end
  end

  assign split_ctrl_idle = (ctx_valid_q == '0) && (read_valid_q == '0) && (out_count == '0);

endmodule
