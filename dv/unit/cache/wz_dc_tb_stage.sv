// =============================================================================
// wz_dc_tb_stage.sv : Descriptor source, order ring and data stage models
// =============================================================================

module wz_dc_tb_stage
  import wz_pkg::*;
  import wz_dc_tb_pkg::*;
#(
    parameter int unsigned QUADS_IN_FLIGHT = 512
) (
    input logic                       clk,
    input logic                       rst_n,
    input wz_surface_t [SURFACES-1:0] front_all_surface,
    input bit                         gen_enable,
    input int unsigned                ready_pct,
    input bit                         expect_faults,
    input bit                         hiz_marks,
    input logic                       hiz_take_valid,
    input wz_tile_ref_t               hiz_take_tile,

    output logic                                           front_cache_desc_valid,
    input  logic                                           cache_front_desc_ready,
    output wz_desc_t                                       front_cache_desc,
    output logic                                           front_cache_desc_direct,
    output logic                                           front_cache_peek_valid,
    output wz_tile_ref_t                                   front_cache_peek,
    input  logic                                           cache_order_alloc_valid,
    output logic                                           order_cache_alloc_ready,
    input  wz_desc_t                                       cache_order_alloc_desc,
    output logic            [TAG_W-1:0]                    order_cache_alloc_tag,
    input  logic            [LANES-1:0]                    cache_split_head_valid,
    input  wz_grant_t       [LANES-1:0]                    cache_split_head,
    output logic            [LANES-1:0]                    split_cache_head_pop,
    output logic            [LANES-1:0]                    early_cache_rd_valid,
    output wz_line_rd_req_t [LANES-1:0]                    early_cache_rd_req,
    input  logic            [LANES-1:0]                    cache_early_rd_ready,
    input  logic            [LANES-1:0]                    cache_early_rd_rsp_valid,
    input  wz_line_rd_rsp_t [LANES-1:0]                    cache_early_rd_rsp,
    output logic            [LANES-1:0]                    early_cache_wr_valid,
    output wz_line_wr_req_t [LANES-1:0]                    early_cache_wr_req,
    input  logic            [LANES-1:0]                    cache_early_wr_ready,
    output logic            [LANES-1:0]                    late_cache_rd_valid,
    output wz_line_rd_req_t [LANES-1:0]                    late_cache_rd_req,
    input  logic            [LANES-1:0]                    cache_late_rd_ready,
    input  logic            [LANES-1:0]                    cache_late_rd_rsp_valid,
    input  wz_line_rd_rsp_t [LANES-1:0]                    cache_late_rd_rsp,
    output logic            [LANES-1:0]                    late_cache_wr_valid,
    output wz_line_wr_req_t [LANES-1:0]                    late_cache_wr_req,
    input  logic            [LANES-1:0]                    cache_late_wr_ready,
    output logic            [LANES-1:0]                    early_cache_unpin_valid,
    output logic            [LANES-1:0][CACHE_ENTRY_W-1:0] early_cache_unpin_entry,
    output logic            [LANES-1:0]                    late_cache_unpin_valid,
    output logic            [LANES-1:0][CACHE_ENTRY_W-1:0] late_cache_unpin_entry,
    input  logic                                           cache_ctrl_fault_valid,
    output logic                                           ctrl_cache_fault_ready,
    input  wz_fault_rec_t                                  cache_ctrl_fault,
    input  logic            [CORRECTED_W-1:0]              cache_ctrl_ecc_corrected
);

  localparam int unsigned RdLat = 3;
  localparam int unsigned Agents = 4;
  localparam int unsigned RingSize = 2 * QUADS_IN_FLIGHT;
  localparam int unsigned WatchdogCycles = 20000;

  longint last_progress;

  initial begin
    front_cache_desc = '0;
    front_cache_peek = '0;
    ag_rd_req        = '0;
    ag_wr_req        = '0;
    ag_unpin_entry   = '0;
    seq_next         = 0;
    writer_count     = 0;
    min_hit_latency  = 1000000;
    inval_done_flag  = 1'b0;
  end

  // ===========================================================================
  // Descriptor source and order ring
  // ===========================================================================

  typedef struct {
    wz_desc_t    desc;
    int unsigned seq;
    longint      accepted;
  } alloc_t;

  wz_desc_t    sent            [$];
  longint      sent_cycle      [$];
  wz_desc_t    backlog         [$];
  wz_desc_t    peek_desc;
  bit          peek_on;
  longint      min_hit_latency;
  int          head_seen_tag;
  alloc_t      by_tag          [int unsigned];
  int unsigned seq_next;
  int unsigned tag_next;
  int unsigned quads_out;
  int unsigned last_seq        [longint];
  int unsigned poisoned_heads  [longint];
  longint      marked_since    [longint];
  int unsigned no_access_heads;
  int unsigned pending_heads;
  int unsigned pinless_heads;
  int unsigned packets_sent;
  int unsigned packets_popped;
  int unsigned writer_count;
  int unsigned tile_writer     [longint];
  bit          seq_sent        [longint]      [int];

  function automatic wz_desc_t make_desc();
    wz_desc_t d;
    tile_id_t t;
    wz_surface_t surf;
    d = '0;
    if (chance(4)) begin
      d.is_marker   = 1'b1;
      d.marker_code = EVT_FENCE;
      d.marker_arg  = rand32();
      d.quad_count  = 1;
      return d;
    end
    t              = pool[rand32()%pool.size()];
    surf           = front_all_surface[t.surface];
    d.store_idx    = STORE_IDX_W'(rand32());
    d.tile_x       = t.tile_x;
    d.tile_y       = t.tile_y;
    d.surface      = t.surface;
    d.draw_idx     = DRAW_IDX_W'(rand32());
    d.format       = surf.format;
    d.samples_log2 = surf.samples_log2;
    d.range_lo     = 16'(rand32());
    d.range_hi     = 16'(rand32());
    while (d.quad_mask == '0) begin
      d.quad_mask = chance(20) ? 16'(rand32()) : (16'd1 << (rand32() % 16)) | (16'd1 << (rand32() % 16));
    end
    if (hot_quad) begin
      d.quad_mask = '0;
      for (int unsigned q = 0; q < 16; q++) begin
        if ((q * 4 * samples(d.samples_log2) * bytes_per_sample(d.format) / LINE_BYTES) % wz_dc_pkg::DC_BANKS == 0) begin
          d.quad_mask[q] = 1'b1;
        end
      end
    end
    d.quad_count     = QUAD_COUNT_W'($countones(d.quad_mask));
    d.test_mode      = wz_test_mode_e'(rand32() % 3);
    d.back_facing    = 1'(rand32());
    d.writes_depth   = chance(70);
    d.writes_stencil = (surf.format != FMT_D16) && chance(30);
    d.stencil_test   = d.writes_stencil || ((surf.format != FMT_D16) && chance(20));
    d.needs_tile     = chance(92);
    if (no_access_pct != 0 && chance(no_access_pct)) begin
      d.writes_depth   = 1'b0;
      d.writes_stencil = 1'b0;
      d.stencil_test   = 1'b0;
      d.needs_tile     = 1'b0;
    end
    // A provisional cull keeps the bits of its draw but is no writer
    d.cull_pending   = (cull_pending_pct != 0) && chance(cull_pending_pct);
    d.poisoned       = marked_since.exists(tkey(t));
    // Record numbers as HiZ gives them: a writer takes the next number, any other packet
    // carries its tile's last writer, or without one a number half the space behind the count
    if (d.writes_depth && !d.cull_pending) begin
      writer_count++;
      tile_writer[tkey(t)] = writer_count;
    end
    if (tile_writer.exists(tkey(t))) begin
      d.hiz_seq = HIZ_SEQ_W'(tile_writer[tkey(t)]);
      seq_sent[tkey(t)][int'(d.hiz_seq)] = 1;
    end else begin
      d.hiz_seq = HIZ_SEQ_W'(writer_count + 1 + (1 << (HIZ_SEQ_W - 1)));
    end
    return d;
  endfunction

  function automatic bit same_tile(input wz_desc_t d, input tile_id_t t);
    return !d.is_marker && d.surface == t.surface && d.tile_x == t.tile_x && d.tile_y == t.tile_y;
  endfunction

  // ===========================================================================
  // Data stage model: heads, quads and line agents
  // ===========================================================================

  typedef struct {
    tile_id_t                 tile;
    logic [CACHE_ENTRY_W-1:0] entry;
    logic                     plane;
    int unsigned              line;
    logic                     lock;
    logic                     pair;
    int unsigned              pair_line;
  } line_op_t;

  typedef struct {
    tile_id_t                 tile;
    logic [CACHE_ENTRY_W-1:0] entry;
    line_op_t                 ops[$];
  } quad_item_t;

  typedef enum int {
    AG_IDLE,
    AG_READ,
    AG_WAIT,
    AG_WRITE,
    AG_UNPIN,
    AG_FLUSH
  } agent_state_e;

  // Lines kept locked by the holding agent, and the quads whose unpin waits for them
  typedef struct {
    line_op_t          op;
    logic [LINE_W-1:0] data;
  } held_line_t;

  held_line_t                  held          [$];
  logic [CACHE_ENTRY_W-1:0]    held_unpins   [$];
  int unsigned                 hold_wait;
  bit                          resv_valid;
  line_op_t                    resv_op;

  quad_item_t                                      work           [Agents] [$];
  agent_state_e                                    ag_state       [Agents];
  quad_item_t                                      ag_item        [Agents];
  line_op_t                                        ag_op          [Agents];
  longint                                          ag_due         [Agents];
  logic            [LINE_W-1:0]                    ag_expect      [Agents];
  bit                                              ag_check       [Agents];
  logic            [ LANES-1:0]                    pop_enable;

  logic            [Agents-1:0]                    ag_rd_valid;
  wz_line_rd_req_t [Agents-1:0]                    ag_rd_req;
  logic            [Agents-1:0]                    ag_wr_valid;
  wz_line_wr_req_t [Agents-1:0]                    ag_wr_req;
  logic            [Agents-1:0]                    ag_unpin_valid;
  logic            [Agents-1:0][CACHE_ENTRY_W-1:0] ag_unpin_entry;

  assign early_cache_rd_valid    = ag_rd_valid[1:0];
  assign early_cache_rd_req      = ag_rd_req[1:0];
  assign late_cache_rd_valid     = ag_rd_valid[3:2];
  assign late_cache_rd_req       = ag_rd_req[3:2];
  assign early_cache_wr_valid    = ag_wr_valid[1:0];
  assign early_cache_wr_req      = ag_wr_req[1:0];
  assign late_cache_wr_valid     = ag_wr_valid[3:2];
  assign late_cache_wr_req       = ag_wr_req[3:2];
  assign early_cache_unpin_valid = ag_unpin_valid[1:0];
  assign early_cache_unpin_entry = ag_unpin_entry[1:0];
  assign late_cache_unpin_valid  = ag_unpin_valid[3:2];
  assign late_cache_unpin_entry  = ag_unpin_entry[3:2];
  assign split_cache_head_pop    = cache_split_head_valid & pop_enable;

  logic            [Agents-1:0] rd_ready;
  logic            [Agents-1:0] wr_ready;
  logic            [Agents-1:0] rsp_valid;
  wz_line_rd_rsp_t [Agents-1:0] rsp;

  assign rd_ready  = {cache_late_rd_ready, cache_early_rd_ready};
  assign wr_ready  = {cache_late_wr_ready, cache_early_wr_ready};
  assign rsp_valid = {cache_late_rd_rsp_valid, cache_early_rd_rsp_valid};
  assign rsp       = {cache_late_rd_rsp, cache_early_rd_rsp};

  // Lines a quad touches, with the lock taken when it writes them
  function automatic quad_item_t make_item(input wz_grant_t g, input int unsigned quad);
    quad_item_t item;
    tile_id_t t;
    int unsigned quad_bytes;
    int unsigned first;
    int unsigned count;
    bit depth_lock;
    t.surface  = g.desc.surface;
    t.tile_x   = g.desc.tile_x;
    t.tile_y   = g.desc.tile_y;
    item.tile  = t;
    item.entry = g.cache_entry;
    if (g.tile_poisoned || tainted.exists(tkey(t))) begin
      return item;
    end
    quad_bytes = 4 * samples(g.desc.samples_log2) * bytes_per_sample(g.desc.format);
    first      = quad * quad_bytes / LINE_BYTES;
    count      = (quad_bytes < LINE_BYTES) ? 1 : quad_bytes / LINE_BYTES;
    depth_lock = g.desc.writes_depth || (g.desc.writes_stencil && g.desc.format == FMT_D24S8);
    if (g.desc.needs_tile || depth_lock) begin
      for (int unsigned l = first; l < first + count; l++) begin
        line_op_t op;
        op.tile  = t;
        op.entry = g.cache_entry;
        op.plane = 1'b0;
        op.line  = l;
        op.lock  = depth_lock;
        op.pair  = 1'b0;
        op.pair_line = 0;
        item.ops.push_back(op);
      end
    end
    if (g.desc.format == FMT_D32FS8 && (g.desc.writes_stencil || g.desc.stencil_test)) begin
      line_op_t op;
      op.tile  = t;
      op.entry = g.cache_entry;
      op.plane = 1'b1;
      op.line  = quad * 4 * samples(g.desc.samples_log2) / LINE_BYTES;
      op.lock  = g.desc.writes_stencil;
      op.pair  = 1'b0;
      op.pair_line = 0;
      // Depth and stencil locks of one quad are taken together, the stencil line in reserve
      if (op.lock && item.ops.size() != 0 && item.ops[0].lock && pair_locks) begin
        item.ops[0].pair      = 1'b1;
        item.ops[0].pair_line = op.line;
      end
      item.ops.push_back(op);
    end
    return item;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] value;
    for (int unsigned i = 0; i < LINE_W / 32; i++) begin
      value[i*32+:32] = rand32();
    end
    return value;
  endfunction

  function automatic bit agents_idle();
    for (int unsigned a = 0; a < Agents; a++) begin
      if (ag_state[a] != AG_IDLE || work[a].size() != 0) begin
        return 1'b0;
      end
    end
    return held.size() == 0 && held_unpins.size() == 0;
  endfunction

  function automatic bit line_held(input line_op_t op);
    foreach (held[i]) begin
      if (held[i].op.entry == op.entry && held[i].op.plane == op.plane && held[i].op.line == op.line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit entry_held(input logic [CACHE_ENTRY_W-1:0] entry);
    foreach (held[i]) begin
      if (held[i].op.entry == entry) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An item whose lines are still held unpins only after the held writes, because
  // a clean unpinned entry can be dropped before they land
  function automatic agent_state_e next_after_op(input int a);
    if (ag_item[a].ops.size() != 0) return AG_READ;
    if (a == 0 && entry_held(ag_item[a].entry)) begin
      held_unpins.push_back(ag_item[a].entry);
      return AG_IDLE;
    end
    return AG_UNPIN;
  endfunction

  // ===========================================================================
  // Per-cycle models
  // ===========================================================================

  int unsigned faults_by_cause [16];
  bit          inval_done_flag;
  int unsigned touched_after   [longint];
  int unsigned heads_hit;
  int unsigned heads_miss;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      front_cache_desc_valid  <= 1'b0;
      front_cache_desc_direct <= 1'b0;
      front_cache_peek_valid  <= 1'b0;
      peek_on = 1'b0;
      backlog.delete();
      order_cache_alloc_ready <= 1'b0;
      pop_enable              <= '0;
      ag_rd_valid             <= '0;
      ag_wr_valid             <= '0;
      ag_unpin_valid          <= '0;
      ctrl_cache_fault_ready  <= 1'b0;
      sent.delete();
      sent_cycle.delete();
      head_seen_tag = -1;
      by_tag.delete();
      last_seq.delete();
      tag_next  = 0;
      quads_out = 0;
      for (int unsigned a = 0; a < Agents; a++) begin
        work[a].delete();
        ag_state[a] = AG_IDLE;
      end
      held.delete();
      held_unpins.delete();
      hold_wait  = 0;
      resv_valid = 1'b0;
      last_progress = cycle;
    end else begin

      // -----------------------------------------------------------------------
      // HiZ marks
      // -----------------------------------------------------------------------

      // Once HiZ takes a poison request, every descriptor of the tile that it still holds or
      // sends later carries the poisoned flag
      if (hiz_marks && hiz_take_valid) begin
        tile_id_t t;
        t.surface = hiz_take_tile.surface;
        t.tile_x  = hiz_take_tile.tile_x;
        t.tile_y  = hiz_take_tile.tile_y;
        if (!marked_since.exists(tkey(t))) begin
          marked_since[tkey(t)] = cycle;
        end
        foreach (backlog[i]) begin
          if (same_tile(backlog[i], t)) backlog[i].poisoned = 1'b1;
        end
        if (peek_on && same_tile(peek_desc, t)) begin
          peek_desc.poisoned = 1'b1;
        end
        if (front_cache_desc_valid && !cache_front_desc_ready && same_tile(front_cache_desc, t)) begin
          front_cache_desc.poisoned <= 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Descriptor input
      // -----------------------------------------------------------------------

      if (front_cache_desc_valid && cache_front_desc_ready) begin
        sent.push_back(front_cache_desc);
        sent_cycle.push_back(cycle);
        front_cache_desc_valid <= 1'b0;
        last_progress = cycle;
      end
      // Descriptors as HiZ sends them: the key of each is shown a cycle ahead, and one
      // that finds the port free is offered as direct. A shown key with no descriptor
      // behind it stands for a culled packet.
      front_cache_desc_direct <= 1'b0;
      if (!front_cache_desc_valid || cache_front_desc_ready) begin
        if (backlog.size() != 0) begin
          front_cache_desc_valid <= 1'b1;
          front_cache_desc       <= backlog.pop_front();
          if (peek_on) begin
            backlog.push_back(peek_desc);
          end
        end else if (peek_on) begin
          front_cache_desc_valid  <= 1'b1;
          front_cache_desc        <= peek_desc;
          front_cache_desc_direct <= !peek_desc.is_marker;
        end
      end else if (peek_on) begin
        backlog.push_back(peek_desc);
      end
      // Like HiZ's output queue, the backlog holds back the next descriptor while it is not empty
      peek_on = 1'b0;
      front_cache_peek_valid <= 1'b0;
      if (gen_enable && backlog.size() == 0 && chance(60)) begin
        if (chance(5)) begin
          tile_id_t t;
          t = pool[rand32()%pool.size()];
          front_cache_peek_valid <= 1'b1;
          front_cache_peek       <= '{t.surface, t.tile_x, t.tile_y};
        end else begin
          peek_desc = make_desc();
          peek_on   = 1'b1;
          packets_sent++;
          front_cache_peek_valid <= !peek_desc.is_marker;
          front_cache_peek       <= '{peek_desc.surface, peek_desc.tile_x, peek_desc.tile_y};
        end
      end

      // -----------------------------------------------------------------------
      // Order ring allocation
      // -----------------------------------------------------------------------

      if (cache_order_alloc_valid && order_cache_alloc_ready) begin
        alloc_t a;
        if (sent.size() == 0) begin
          fail("ring allocation before the descriptor was accepted");
        end else begin
          if (sent[0] != cache_order_alloc_desc) begin
            fail("ring allocation out of descriptor order");
          end
          void'(sent.pop_front());
          a.accepted = sent_cycle.pop_front();
        end
        a.desc = cache_order_alloc_desc;
        a.seq  = seq_next++;
        if (!cache_order_alloc_desc.is_marker) begin
          if (by_tag.exists(tag_next)) begin
            fail($sformatf("tag %0d reused while in flight", tag_next));
          end
          by_tag[tag_next] = a;
          quads_out += cache_order_alloc_desc.quad_count;
        end
        tag_next = (tag_next + (cache_order_alloc_desc.is_marker ? 1 : cache_order_alloc_desc.quad_count)) % RingSize;
      end
      order_cache_alloc_ready <= chance(ready_pct) && (quads_out + 2 * TILE_QUADS < RingSize / 2);
      order_cache_alloc_tag   <= TAG_W'(tag_next);

      // -----------------------------------------------------------------------
      // Queue heads
      // -----------------------------------------------------------------------

      // Hit latency: descriptor accepted to the first cycle its hit-queue head is offered
      if (cache_split_head_valid[0] && int'(cache_split_head[0].first_tag) != head_seen_tag) begin
        head_seen_tag = int'(cache_split_head[0].first_tag);
        if (by_tag.exists(head_seen_tag) && (cycle - by_tag[head_seen_tag].accepted) < min_hit_latency) begin
          min_hit_latency = cycle - by_tag[head_seen_tag].accepted;
        end
      end

      for (int unsigned q = 0; q < LANES; q++) begin
        if (split_cache_head_pop[q]) begin
          wz_grant_t g;
          tile_id_t t;
          bit has_tile;
          g = cache_split_head[q];
          last_progress = cycle;
          packets_popped++;
          if (q == 0) heads_hit++;
          else heads_miss++;
          if (!by_tag.exists(int'(g.first_tag))) begin
            fail($sformatf("head %0d with unknown tag %0d", q, g.first_tag));
          end else begin
            alloc_t   a;
            wz_desc_t want;
            a = by_tag[int'(g.first_tag)];
            by_tag.delete(int'(g.first_tag));
            t.surface = g.desc.surface;
            t.tile_x  = g.desc.tile_x;
            t.tile_y  = g.desc.tile_y;
            // A packet that met its tile poisoned at the tag stage leaves marked, with no tile access
            want = a.desc;
            if (g.desc.poisoned && !a.desc.poisoned) begin
              want.poisoned      = 1'b1;
              want.direct_update = 1'b0;
              poisoned_heads[tkey(t)] = 1;
              if (!tainted.exists(tkey(t))) begin
                taint(t);
              end
            end
            if (g.desc.poisoned) begin
              no_access_heads++;
            end
            if (want != g.desc) begin
              fail($sformatf("head %0d descriptor differs from its allocation", q));
            end
            has_tile  = desc_uses_tile(g.desc) && !g.desc.cull_pending;
            if (g.desc.cull_pending) begin
              pending_heads++;
            end
            if (q == 0 && g.entry_counted) begin
              pinless_heads++;
            end
            // Packets of one tile leave in order, including those that need no tile access
            if (last_seq.exists(tkey(t)) && last_seq[tkey(t)] > a.seq) begin
              fail($sformatf("tile (%0d,%0d,%0d) packet passed an older one", t.surface, t.tile_x, t.tile_y));
            end
            last_seq[tkey(t)] = a.seq;
            if (has_tile) begin
              if (inval_done_flag) begin
                touched_after[tkey(t)] = 1;
              end
              if (g.tile_poisoned) begin
                poisoned_heads[tkey(t)] = 1;
                if (!tainted.exists(tkey(t))) begin
                  taint(t);
                end
              end else if (tainted.exists(tkey(t))) begin
                // A clean head after poisoning means a fresh fill
                tainted.delete(tkey(t));
              end
              for (int unsigned quad = 0; quad < TILE_QUADS; quad++) begin
                if (g.desc.quad_mask[quad]) begin
                  work[(hold_locks && chance(50)) ? 0 : rand32() % Agents].push_back(make_item(g, quad));
                end
              end
            end else begin
              quads_out -= g.desc.quad_count;
            end
          end
        end
      end
      pop_enable <= {chance(miss_pop_pct), chance(hit_pop_pct)};

      // -----------------------------------------------------------------------
      // Line agents
      // -----------------------------------------------------------------------

      for (int unsigned a = 0; a < Agents; a++) begin
        ag_unpin_valid[a] <= 1'b0;
        case (ag_state[a])
          AG_IDLE: begin
            if (a == 0 && work[a].size() == 0) begin
              hold_wait++;
            end
            // Lines held while the agent has no work are released after a short wait
            if (a == 0 && (held.size() != 0 || held_unpins.size() != 0) && work[a].size() == 0 && hold_wait > 40) begin
              ag_state[a] = AG_FLUSH;
            end else if (work[a].size() != 0 && chance(75)) begin
              hold_wait  = 0;
              ag_item[a] = work[a].pop_front();
              if (ag_item[a].ops.size() == 0) begin
                ag_state[a] = AG_UNPIN;
              end else begin
                ag_state[a] = AG_READ;
              end
            end
          end
          AG_READ: begin
            if (a == 0 && hold_locks && ag_rd_valid[a] && !rd_ready[a]) begin
              hold_wait++;
            end
            if (a == 0 && hold_locks && ag_rd_valid[a] && rd_ready[a] && ag_op[a].lock) begin
              bit claim;
              claim = resv_valid && resv_op.entry == ag_op[a].entry && resv_op.plane == ag_op[a].plane
                   && resv_op.line == ag_op[a].line;
              if (!claim && held.size() + int'(resv_valid) + (ag_op[a].pair ? 2 : 1) > DC_PORT_LOCKS) begin
                fail($sformatf("lock granted with %0d of %0d locks held", held.size() + int'(resv_valid),
                               DC_PORT_LOCKS));
              end
              if (claim) begin
                resv_valid = 1'b0;
              end
              if (ag_op[a].pair) begin
                resv_valid    = 1'b1;
                resv_op       = ag_op[a];
                resv_op.plane = 1'b1;
                resv_op.line  = ag_op[a].pair_line;
                resv_op.pair  = 1'b0;
              end
            end
            if (a == 0 && hold_locks && !ag_rd_valid[a] && line_held(ag_item[a].ops[0])) begin
              ag_state[a] = AG_FLUSH;
            end else if (a == 0 && hold_locks && ag_rd_valid[a] && !rd_ready[a] && hold_wait > 20) begin
              // Withdraw the read and release what is held, so the read can be granted
              if (ag_op[a].lock && held.size() + int'(resv_valid) + (ag_op[a].pair ? 2 : 1) > DC_PORT_LOCKS) begin
                pool_full_waits++;
              end
              ag_rd_valid[a] <= 1'b0;
              ag_state[a] = AG_FLUSH;
            end else if (ag_rd_valid[a] && rd_ready[a]) begin
              ag_rd_valid[a] <= 1'b0;
              hold_wait = 0;
              if (ag_op[a].pair) begin
                pair_grants++;
              end
              ag_check[a]  = !tainted.exists(tkey(ag_op[a].tile));
              ag_expect[a] = wz_dc_tb.expected_line(ag_op[a].tile, ag_op[a].plane, ag_op[a].line);
              ag_due[a]    = cycle + RdLat;
              ag_state[a]  = AG_WAIT;
              last_progress = cycle;
            end else if (!ag_rd_valid[a] && chance(80)) begin
              ag_op[a] = ag_item[a].ops[0];
              ag_rd_valid[a]                  <= 1'b1;
              ag_rd_req[a].addr.cache_entry   <= ag_op[a].entry;
              ag_rd_req[a].addr.stencil_plane <= ag_op[a].plane;
              ag_rd_req[a].addr.line          <= LINE_IN_TILE_W'(ag_op[a].line);
              ag_rd_req[a].lock               <= ag_op[a].lock;
              ag_rd_req[a].pair               <= ag_op[a].pair;
              ag_rd_req[a].pair_addr.cache_entry   <= ag_op[a].entry;
              ag_rd_req[a].pair_addr.stencil_plane <= 1'b1;
              ag_rd_req[a].pair_addr.line          <= LINE_IN_TILE_W'(ag_op[a].pair_line);
            end
          end
          AG_WAIT: begin
            if (rsp_valid[a] != (cycle == ag_due[a])) begin
              fail($sformatf("agent %0d response at cycle %0d, expected %0d", a, cycle, ag_due[a]));
            end
            if (cycle == ag_due[a]) begin
              reads_checked++;
              if (rsp[a].poisoned) begin
                poisoned_rsp++;
                if (!tainted.exists(tkey(ag_op[a].tile))) begin
                  taint(ag_op[a].tile);
                end
                ag_check[a] = 1'b0;
              end
              if (ag_check[a] && rsp[a].data != ag_expect[a]) begin
                mismatch(ag_op[a].tile, $sformatf(
                         "agent %0d line %0d plane %0d of tile (%0d,%0d,%0d) differs",
                         a,
                         ag_op[a].line,
                         ag_op[a].plane,
                         ag_op[a].tile.surface,
                         ag_op[a].tile.tile_x,
                         ag_op[a].tile.tile_y
                         ));
              end
              if (ag_op[a].lock && a == 0 && hold_locks) begin
                held_line_t h;
                h.op   = ag_op[a];
                h.data = tainted.exists(tkey(ag_op[a].tile)) ? rsp[a].data : random_line();
                held.push_back(h);
                void'(ag_item[a].ops.pop_front());
                if (ag_item[a].ops.size() == 0) begin
                  held_unpins.push_back(ag_item[a].entry);
                  ag_state[a] = AG_IDLE;
                end else begin
                  ag_state[a] = AG_READ;
                end
              end else if (ag_op[a].lock) begin
                ag_wr_valid[a] <= 1'b1;
                ag_wr_req[a].addr.cache_entry <= ag_op[a].entry;
                ag_wr_req[a].addr.stencil_plane <= ag_op[a].plane;
                ag_wr_req[a].addr.line <= LINE_IN_TILE_W'(ag_op[a].line);
                ag_wr_req[a].unlock <= 1'b1;
                // A tainted tile gets its own data back, which only releases the lock
                ag_wr_req[a].data <= tainted.exists(tkey(ag_op[a].tile)) ? rsp[a].data : random_line();
                ag_wr_req[a].modified <= !tainted.exists(tkey(ag_op[a].tile));
                ag_state[a] = AG_WRITE;
              end else begin
                void'(ag_item[a].ops.pop_front());
                ag_state[a] = next_after_op(a);
              end
            end
          end
          AG_WRITE: begin
            if (ag_wr_valid[a] && wr_ready[a]) begin
              ag_wr_valid[a] <= 1'b0;
              if (!tainted.exists(tkey(ag_op[a].tile))) begin
                golden[line_key(ag_op[a].tile, ag_op[a].plane, ag_op[a].line)] = ag_wr_req[a].data;
              end
              void'(ag_item[a].ops.pop_front());
              ag_state[a]   = next_after_op(a);
              last_progress = cycle;
            end
          end
          AG_FLUSH: begin
            // Held lines are written back one by one, then the waiting quads unpin
            if (ag_wr_valid[a] && wr_ready[a]) begin
              ag_wr_valid[a] <= 1'b0;
              if (!tainted.exists(tkey(held[0].op.tile))) begin
                golden[line_key(held[0].op.tile, held[0].op.plane, held[0].op.line)] = held[0].data;
              end
              void'(held.pop_front());
              last_progress = cycle;
            end else if (!ag_wr_valid[a] && held.size() != 0) begin
              ag_wr_valid[a] <= 1'b1;
              ag_wr_req[a].addr.cache_entry <= held[0].op.entry;
              ag_wr_req[a].addr.stencil_plane <= held[0].op.plane;
              ag_wr_req[a].addr.line <= LINE_IN_TILE_W'(held[0].op.line);
              ag_wr_req[a].unlock <= 1'b1;
              ag_wr_req[a].data <= held[0].data;
              ag_wr_req[a].modified <= 1'b1;
            end else if (!ag_wr_valid[a] && held_unpins.size() != 0) begin
              ag_unpin_valid[a] <= 1'b1;
              ag_unpin_entry[a] <= held_unpins.pop_front();
              quads_out--;
            end else if (!ag_wr_valid[a]) begin
              hold_wait   = 0;
              ag_state[a] = (ag_item[a].ops.size() != 0) ? AG_READ : AG_IDLE;
            end
          end
          default: begin
            ag_unpin_valid[a] <= 1'b1;
            ag_unpin_entry[a] <= ag_item[a].entry;
            quads_out--;
            ag_state[a] = AG_IDLE;
          end
        endcase
      end

      // -----------------------------------------------------------------------
      // Faults and counters
      // -----------------------------------------------------------------------

      if (cache_ctrl_fault_valid && ctrl_cache_fault_ready) begin
        tile_id_t t;
        faults_seen++;
        faults_by_cause[cache_ctrl_fault.cause]++;
        t.surface = cache_ctrl_fault.surface;
        t.tile_x = cache_ctrl_fault.tile_x;
        t.tile_y = cache_ctrl_fault.tile_y;
        lost[tkey(t)] = 1;
        if (!expect_faults) begin
          fail($sformatf(
               "fault record cause %0d for tile (%0d,%0d,%0d)", cache_ctrl_fault.cause, t.surface, t.tile_x, t.tile_y));
        end
      end
      ctrl_cache_fault_ready <= chance(ready_pct);
      corrected_seen += int'(cache_ctrl_ecc_corrected);

      if (cycle - last_progress > WatchdogCycles && (!agents_idle() || by_tag.size() != 0 || sent.size() != 0)) begin
        fail("no progress within the watchdog bound");
        $fatal(1, "deadlock: %0d packets waiting, %0d quads out", by_tag.size(), quads_out);
      end
    end
  end

endmodule
