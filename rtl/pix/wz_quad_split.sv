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

    // Packet store
    output logic                              split_front_store_rd_valid,
    output logic            [STORE_IDX_W-1:0] split_front_store_rd_idx,
    input  wz_store_entry_t                   front_split_store_rd_data,

    // Hazard check and late slot
    output logic           [LANES-1:0]             split_order_hz_valid,
    output wz_hazard_req_t [LANES-1:0]             split_order_hz_req,
    input  logic           [LANES-1:0]             order_split_hz_grant,
    input  logic           [LANES-1:0][SLOT_W-1:0] order_split_slot,

    // Quads to the early test
    output logic                 split_early_valid,
    input  logic                 early_split_ready,
    output logic     [LANES-1:0] split_early_lane_valid,
    output wz_quad_t [LANES-1:0] split_early_quad,

    output logic split_ctrl_idle
);

  localparam int unsigned STORE_RD_LAT = 2;
  localparam int unsigned RingW = $clog2(order_ring_entries(QUADS_IN_FLIGHT));
  localparam int unsigned Queues = 2;
  localparam int unsigned OutW = LANES + LANES * $bits(wz_quad_t);

  // Tags are wider than the ring in the smaller builds, where the upper bits stay zero
  logic unused_ring_head_bits;
  assign unused_ring_head_bits = ^order_all_ring_head;

  if (MSAA_MAX > MAX_SAMPLES) begin : g_bad_msaa
    $error("wz_quad_split: MSAA_MAX above the supported sample count");
  end

  typedef enum logic [1:0] {
    CTX_IDLE    = 2'd0,
    CTX_READING = 2'd1,
    CTX_LOADED  = 2'd2
  } ctx_state_e;

  // ===========================================================================
  // Packet contexts, one per queue
  // ===========================================================================

  ctx_state_e      [Queues-1:0]                   ctx_state_q;
  logic            [Queues-1:0][STORE_RD_LAT-1:0] ctx_wait_q;
  logic            [Queues-1:0][  TILE_QUADS-1:0] ctx_mask_q;
  logic            [Queues-1:0][       TAG_W-1:0] ctx_tag_q;
  logic            [Queues-1:0][       TAG_W-1:0] ctx_tag_next_q;
  wz_store_entry_t [Queues-1:0]                   ctx_data_q;
  logic            [Queues-1:0]                   ctx_refused_q;

  logic            [Queues-1:0]                   ctx_arriving;
  logic            [Queues-1:0]                   ctx_ready;
  wz_store_entry_t [Queues-1:0]                   ctx_data;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      ctx_arriving[queue] = (ctx_state_q[queue] == CTX_READING) && ctx_wait_q[queue][STORE_RD_LAT-1];
      ctx_ready[queue]    = (ctx_state_q[queue] == CTX_LOADED) || ctx_arriving[queue];
      ctx_data[queue]     = ctx_arriving[queue] ? front_split_store_rd_data : ctx_data_q[queue];
    end
  end

  // ===========================================================================
  // Store reads, oldest head first
  // ===========================================================================

  logic [Queues-1:0][RingW-1:0] head_age;
  logic                         head_older;
  logic                         head_older_q;
  logic [Queues-1:0]            read_want;
  logic [Queues-1:0]            read_take;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      head_age[queue]  = RingW'(cache_split_head[queue].first_tag) - RingW'(order_all_ring_head);
      read_want[queue] = cache_split_head_valid[queue] && (ctx_state_q[queue] == CTX_IDLE);
    end
    // queue 1 is older than queue 0
    head_older = head_age[1] < head_age[0];
    read_take  = '0;
    if (read_want[1] && (head_older || !read_want[0])) begin
      read_take[1] = 1'b1;
    end else if (read_want[0]) begin
      read_take[0] = 1'b1;
    end
  end

  // Loaded contexts are ordered by the tag of their next quad, not by the first tag of
  // the packet, because the ring head moves into a packet once its first quads retire
  // and the first tag then looks like the youngest. Both the order and the ring-head
  // match are taken from the previous cycle to keep the subtract out of the grant path.
  // A late value changes only the priority for a cycle, never the result.
  logic [Queues-1:0][RingW-1:0] ctx_age;
  logic                         ctx_older;
  logic [Queues-1:0]            ctx_at_head_q;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      ctx_age[queue] = RingW'(ctx_tag_q[queue]) - RingW'(order_all_ring_head);
    end
    ctx_older = ctx_age[1] < ctx_age[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_older_q  <= 1'b0;
      ctx_at_head_q <= '0;
    end else begin
      head_older_q <= ctx_older;
      for (int queue = 0; queue < Queues; queue++) begin
        ctx_at_head_q[queue] <= ctx_age[queue] == '0;
      end
    end
  end

  assign split_front_store_rd_valid = |read_take;
  assign split_front_store_rd_idx   = read_take[1] ? cache_split_head[1].desc.store_idx
                                                   : cache_split_head[0].desc.store_idx;

  // ===========================================================================
  // Quad selection
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // grant and descriptor records are read in part

  logic                                             out_ready;
  logic                                             select_valid;
  logic                                             select_queue;
  wz_grant_t                                        select_head;
  wz_store_entry_t                                  select_data;
  logic            [TILE_QUADS-1:0]                 select_mask;
  logic            [     TAG_W-1:0]                 select_tag;
  logic            [     TAG_W-1:0]                 select_tag_next;
  logic            [     LANES-1:0]                 lane_present;
  logic            [     LANES-1:0][QUAD_IDX_W-1:0] lane_quad;
  logic            [     LANES-1:0]                 lane_granted;
  logic            [TILE_QUADS-1:0]                 mask_after;

  always_comb begin
    logic [Queues-1:0] candidate;
    logic [Queues-1:0] head_first;
    for (int queue = 0; queue < Queues; queue++) begin
      candidate[queue]  = ctx_ready[queue] && cache_split_head_valid[queue];
      head_first[queue] = ctx_at_head_q[queue] && !ctx_refused_q[queue];
    end
    select_valid = |candidate;
    if (candidate[0] && candidate[1]) begin
      // the ring head first, then the oldest, except that a refused head gives way
      if (head_first[0] != head_first[1]) begin
        select_queue = head_first[1];
      end else if (ctx_refused_q[1] && !ctx_refused_q[0]) begin
        select_queue = 1'b0;
      end else if (ctx_refused_q[0] && !ctx_refused_q[1]) begin
        select_queue = 1'b1;
      end else begin
        select_queue = head_older_q;
      end
    end else begin
      select_queue = candidate[1];
    end
    select_head     = cache_split_head[select_queue];
    select_data     = ctx_data[select_queue];
    select_mask     = ctx_mask_q[select_queue];
    select_tag      = ctx_tag_q[select_queue];
    select_tag_next = ctx_tag_next_q[select_queue];
  end

  // Lowest two quads left in each mask, found before the queue select
  logic [Queues-1:0][LANES-1:0]                 queue_present;
  logic [Queues-1:0][LANES-1:0][QUAD_IDX_W-1:0] queue_quad;

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      logic [TILE_QUADS-1:0] rest;
      queue_present[queue] = '0;
      queue_quad[queue]    = '0;
      rest                 = ctx_mask_q[queue];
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
    if (select_head.desc.samples_log2 == 2'd3) begin
      lane_present[1] = 1'b0;
    end
    if (!select_valid || !out_ready || select_mask == '0) begin
      lane_present = '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wz_desc_t desc;
      desc = select_head.desc;
      split_order_hz_valid[lane] = lane_present[lane];
      split_order_hz_req[lane].tag = (lane == 0) ? select_tag : select_tag_next;
      split_order_hz_req[lane].surface = desc.surface;
      split_order_hz_req[lane].tile_x = desc.tile_x;
      split_order_hz_req[lane].tile_y = desc.tile_y;
      split_order_hz_req[lane].quad_idx = lane_quad[lane];
      split_order_hz_req[lane].test_mode = desc.test_mode;
      split_order_hz_req[lane].needs_tile = desc.needs_tile;
      split_order_hz_req[lane].late_update = desc.needs_tile
                                          && (desc.test_mode == MODE_EARLY_REJECT || desc.test_mode == MODE_LATE);
    end
    lane_granted[0] = lane_present[0] && order_split_hz_grant[0];
    lane_granted[1] = lane_granted[0] && lane_present[1] && order_split_hz_grant[1];
    mask_after      = select_mask;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_granted[lane]) begin
        mask_after[lane_quad[lane]] = 1'b0;
      end
    end
  end

  // Quads in the order they were granted
  wz_quad_t [LANES-1:0] out_quad;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wz_desc_t desc;
      desc                        = select_head.desc;
      out_quad[lane].tag          = split_order_hz_req[lane].tag;
      out_quad[lane].cache_entry  = select_head.cache_entry;
      out_quad[lane].tile_x       = desc.tile_x;
      out_quad[lane].tile_y       = desc.tile_y;
      out_quad[lane].quad_idx     = lane_quad[lane];
      out_quad[lane].surface      = desc.surface;
      out_quad[lane].draw_idx     = desc.draw_idx;
      out_quad[lane].format       = desc.format;
      out_quad[lane].samples_log2 = desc.samples_log2;
      out_quad[lane].test_mode    = desc.test_mode;
      out_quad[lane].back_facing  = desc.back_facing;
      out_quad[lane].needs_tile   = desc.needs_tile;
      out_quad[lane].hiz_accept   = desc.hiz_accept;
      out_quad[lane].poisoned     = desc.poisoned || select_head.tile_poisoned;
      out_quad[lane].slot         = order_split_slot[lane];
      out_quad[lane].coverage     = select_data.coverage[{lane_quad[lane], 2'd0, 3'd0}+:QUAD_COV_W];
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

  logic [Queues-1:0] pop;

  always_comb begin
    pop = '0;
    for (int queue = 0; queue < Queues; queue++) begin
      if (ctx_ready[queue] && cache_split_head_valid[queue]) begin
        if (ctx_mask_q[queue] == '0) begin
          pop[queue] = 1'b1;
        end else if (select_valid && select_queue == queue[0] && out_ready && mask_after == '0) begin
          pop[queue] = lane_granted[0];
        end
      end
    end
  end

  assign split_cache_head_pop = pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q   <= {Queues{CTX_IDLE}};
      ctx_wait_q    <= '0;
      ctx_refused_q <= '0;
    end else begin
      for (int queue = 0; queue < Queues; queue++) begin
        ctx_wait_q[queue] <= {ctx_wait_q[queue][STORE_RD_LAT-2:0], read_take[queue]};
        if (read_take[queue]) begin
          ctx_state_q[queue] <= CTX_READING;
        end else if (pop[queue]) begin
          ctx_state_q[queue] <= CTX_IDLE;
        end else if (ctx_arriving[queue]) begin
          ctx_state_q[queue] <= CTX_LOADED;
        end
        // A context that reaches the ring head is tried again even if it was refused
        if (select_valid && select_queue == queue[0] && lane_present[0]) begin
          ctx_refused_q[queue] <= !lane_granted[0];
        end else if (pop[queue] || (ctx_age[queue] == '0 && !ctx_at_head_q[queue])) begin
          ctx_refused_q[queue] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int queue = 0; queue < Queues; queue++) begin
      if (read_take[queue]) begin
        ctx_mask_q[queue]     <= cache_split_head[queue].desc.quad_mask;
        ctx_tag_q[queue]      <= cache_split_head[queue].first_tag;
        ctx_tag_next_q[queue] <= cache_split_head[queue].first_tag + TAG_W'(1);
      end else if (select_valid && select_queue == queue[0] && lane_granted[0]) begin
        ctx_mask_q[queue] <= mask_after;
        if (lane_granted[1]) begin
          ctx_tag_q[queue]      <= ctx_tag_next_q[queue] + TAG_W'(1);
          ctx_tag_next_q[queue] <= ctx_tag_next_q[queue] + TAG_W'(2);
        end else begin
          ctx_tag_q[queue]      <= ctx_tag_next_q[queue];
          ctx_tag_next_q[queue] <= ctx_tag_next_q[queue] + TAG_W'(1);
        end
      end
      if (ctx_arriving[queue]) begin
        ctx_data_q[queue] <= front_split_store_rd_data;
      end
    end
  end

  assign split_ctrl_idle = (ctx_state_q[0] == CTX_IDLE) && (ctx_state_q[1] == CTX_IDLE) && (out_count == '0);

endmodule
