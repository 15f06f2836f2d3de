// =============================================================================
// wz_line_hold.sv : Held depth-cache lines of a test pipeline
// =============================================================================

module wz_line_hold
  import wz_pkg::*;
#(
    parameter int unsigned LINE_ENTRIES = 16,
    parameter int unsigned SLOTS        = 6,
    parameter int unsigned SHARE_CAP    = 63,
    parameter int unsigned HOLD_CYCLES  = 2,
    parameter int unsigned PORT_LOCKS   = DC_PORT_LOCKS,
    parameter int unsigned PARKS        = 2,
    parameter int unsigned KEY_W        = 1,
    parameter int unsigned PAYLOAD_W    = 1
) (
    input logic clk,
    input logic rst_n,

    // Group entering the issue stage
    input  logic                                                          hold_start_valid,
    output logic                                                          hold_start_ready,
    input  logic          [          SLOTS-1:0]                           hold_slot_used,
    input  logic          [          SLOTS-1:0]                           hold_slot_primary,
    input  logic          [          SLOTS-1:0][       $clog2(SLOTS)-1:0] hold_slot_alias,
    input  wz_line_addr_t [          SLOTS-1:0]                           hold_slot_addr,
    input  logic          [          SLOTS-1:0]                           hold_slot_lock,
    input  logic          [          LANES-1:0]                           hold_pair_valid,
    input  logic          [          LANES-1:0][       $clog2(SLOTS)-1:0] hold_pair_first,
    input  logic          [          LANES-1:0][       $clog2(SLOTS)-1:0] hold_pair_second,
    input  logic          [          LANES-1:0]                           hold_key_valid,
    input  logic          [          LANES-1:0][               KEY_W-1:0] hold_key,
    input  logic          [      PAYLOAD_W-1:0]                           hold_payload,
    output logic                                                          hold_leave,
    output logic          [          SLOTS-1:0][$clog2(LINE_ENTRIES)-1:0] hold_leave_entry,
    output logic          [      PAYLOAD_W-1:0]                           hold_leave_payload,
    output logic          [$clog2(PARKS+1)-1:0]                           hold_parked,

    // Stored lines for the extraction stage
    input  logic [SLOTS-1:0][$clog2(LINE_ENTRIES)-1:0] hold_read_entry,
    output logic [SLOTS-1:0][              LINE_W-1:0] hold_read_data,
    output logic [SLOTS-1:0]                           hold_read_poisoned,

    // Test stage updates
    input logic [SLOTS-1:0]                           hold_done_valid,
    input logic [SLOTS-1:0][$clog2(LINE_ENTRIES)-1:0] hold_done_entry,
    input logic [SLOTS-1:0][                     1:0] hold_done_unpins,
    input logic [SLOTS-1:0][                 SLOTS-1:0] hold_done_after,
    input logic [SLOTS-1:0][          LINE_BYTES-1:0] hold_done_byte_en,
    input logic [SLOTS-1:0][              LINE_W-1:0] hold_done_data,
    input logic [LANES-1:0]                           hold_direct_unpin_valid,
    input logic [LANES-1:0][       CACHE_ENTRY_W-1:0] hold_direct_unpin_entry,

    // Depth cache ports
    output logic            [LANES-1:0]                    hold_cache_rd_valid,
    output wz_line_rd_req_t [LANES-1:0]                    hold_cache_rd_req,
    input  logic            [LANES-1:0]                    cache_hold_rd_ready,
    input  logic            [LANES-1:0]                    cache_hold_rd_rsp_valid,
    input  wz_line_rd_rsp_t [LANES-1:0]                    cache_hold_rd_rsp,
    output logic            [LANES-1:0]                    hold_cache_wr_valid,
    output wz_line_wr_req_t [LANES-1:0]                    hold_cache_wr_req,
    input  logic            [LANES-1:0]                    cache_hold_wr_ready,
    input  logic            [LANES-1:0]                    cache_hold_yield_valid,
    input  wz_line_addr_t   [LANES-1:0]                    cache_hold_yield_addr,
    output logic            [LANES-1:0]                    hold_cache_unpin_valid,
    output logic            [LANES-1:0][CACHE_ENTRY_W-1:0] hold_cache_unpin_entry,

    output logic hold_idle
);

  localparam int unsigned DC_RD_LAT = 3;
  localparam int unsigned EntryW = $clog2(LINE_ENTRIES);
  localparam int unsigned SlotW = $clog2(SLOTS);
  localparam int unsigned RefW = 4;
  localparam int unsigned ShareW = 6;
  localparam int unsigned IdleW = $clog2(HOLD_CYCLES + 1);
  localparam int unsigned UnpinW = ShareW + 2;

  typedef logic [EntryW-1:0] entry_idx_t;

  // ===========================================================================
  // Entry table
  // ===========================================================================

  logic          [LINE_ENTRIES-1:0]                   entry_valid_q;
  logic          [LINE_ENTRIES-1:0]                   entry_locked_q;
  logic          [LINE_ENTRIES-1:0]                   entry_release_q;
  logic          [LINE_ENTRIES-1:0]                   entry_poisoned_q;
  wz_line_addr_t [LINE_ENTRIES-1:0]                   entry_addr_q;
  logic          [LINE_ENTRIES-1:0][        RefW-1:0] entry_refs_q;
  logic          [LINE_ENTRIES-1:0][        RefW-1:0] entry_refs_next;
  logic          [LINE_ENTRIES-1:0][      ShareW-1:0] entry_shares_q;
  logic          [LINE_ENTRIES-1:0][       IdleW-1:0] entry_idle_q;
  logic          [LINE_ENTRIES-1:0][      UnpinW-1:0] entry_unpins_q;
  logic          [LINE_ENTRIES-1:0][LINE_ENTRIES-1:0] entry_unpin_wait_q;
  logic          [LINE_ENTRIES-1:0]                   entry_loaded_q;
  logic          [LINE_ENTRIES-1:0]                   entry_yield_q;
  logic          [LINE_ENTRIES-1:0]                   entry_reread_q;
  logic          [LINE_ENTRIES-1:0][      LINE_W-1:0] entry_data_q;
  logic          [LINE_ENTRIES-1:0]                   entry_modified_q;

  // ===========================================================================
  // Issue stage: share held lines, allocate the rest
  // ===========================================================================

  logic          [       SLOTS-1:0][LINE_ENTRIES-1:0] slot_match;
  logic          [       SLOTS-1:0]                   slot_shared;
  logic          [       SLOTS-1:0]                   slot_new;
  entry_idx_t    [       SLOTS-1:0]                   slot_share_entry;
  entry_idx_t    [       SLOTS-1:0]                   slot_alloc_entry;
  logic          [       SLOTS-1:0]                   slot_alloc_ok;
  entry_idx_t    [       SLOTS-1:0]                   fresh_entry;
  logic          [       SLOTS-1:0]                   fresh_port;
  logic                                               fresh_enough;
  logic                                               fresh_start;
  logic                                               fresh_first_port;
  logic          [LINE_ENTRIES-1:0]                   matched_now;
  logic          [LINE_ENTRIES-1:0]                   allocated_now;

  always_comb begin
    logic [LINE_ENTRIES-1:0] available;
    logic                    next_port;
    available    = ~entry_valid_q;
    next_port    = fresh_first_port;
    fresh_enough = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_share_entry[slot] = '0;
      slot_alloc_entry[slot] = '0;
      slot_alloc_ok[slot]    = 1'b0;
      fresh_port[slot]       = 1'b0;
      for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
        slot_match[slot][entry] = hold_slot_used[slot] && hold_slot_primary[slot] && entry_valid_q[entry]
                               && entry_locked_q[entry] && !entry_release_q[entry]
                               && entry_addr_q[entry] == hold_slot_addr[slot]
                               && entry_shares_q[entry] < ShareW'(SHARE_CAP);
        if (slot_match[slot][entry]) begin
          slot_share_entry[slot] = EntryW'(entry);
        end
      end
      slot_shared[slot] = |slot_match[slot];
      slot_new[slot]    = hold_slot_used[slot] && hold_slot_primary[slot] && !slot_shared[slot];
      if (slot_new[slot]) begin
        for (int entry = LINE_ENTRIES - 1; entry >= 0; entry--) begin
          if (available[entry]) begin
            slot_alloc_entry[slot] = EntryW'(entry);
            slot_alloc_ok[slot]    = 1'b1;
          end
        end
        available[slot_alloc_entry[slot]] = 1'b0;
        fresh_enough                      = fresh_enough && slot_alloc_ok[slot];
        fresh_port[slot]                  = next_port;
        next_port                         = !next_port;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      fresh_entry[slot] = slot_new[slot] ? slot_alloc_entry[slot] : slot_share_entry[slot];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!hold_slot_primary[slot]) begin
        fresh_entry[slot] = fresh_entry[hold_slot_alias[slot]];
      end
    end
  end

  // ===========================================================================
  // Issue stage: lock pairs of the fresh group
  // ===========================================================================

  // A quad whose depth line also holds other quad positions takes its depth and stencil
  // locks in one paired read, so that two quads can never each hold a line the other
  // waits for. The lead read locks both lines and the partner read follows it. A quad
  // that would hold one of its lines through a held entry and read the other waits at
  // the input until the held entry is written back.
  logic [SLOTS-1:0]            fresh_lead;
  logic [SLOTS-1:0][SlotW-1:0] fresh_partner;
  logic [SLOTS-1:0]            fresh_wait;
  logic [SLOTS-1:0][SlotW-1:0] fresh_wait_slot;
  logic                        fresh_mixed;

  always_comb begin
    logic [SLOTS-1:0]            covered;
    logic [SLOTS-1:0][SlotW-1:0] covered_by;
    fresh_lead      = '0;
    fresh_partner   = '0;
    fresh_wait      = '0;
    fresh_wait_slot = '0;
    fresh_mixed     = 1'b0;
    covered         = '0;
    covered_by      = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SlotW-1:0] first;
      logic [SlotW-1:0] second;
      first  = hold_pair_first[lane];
      second = hold_pair_second[lane];
      if (hold_pair_valid[lane]) begin
        if (slot_new[first] != slot_new[second]) begin
          fresh_mixed = 1'b1;
        end else if (slot_new[first]) begin
          if (covered[first] && !covered[second]) begin
            fresh_wait[second]      = 1'b1;
            fresh_wait_slot[second] = covered_by[first];
            covered[second]         = 1'b1;
            covered_by[second]      = covered_by[first];
          end else if (covered[second] && !covered[first]) begin
            fresh_wait[first]      = 1'b1;
            fresh_wait_slot[first] = covered_by[second];
            covered[first]         = 1'b1;
            covered_by[first]      = covered_by[second];
          end else if (!covered[first] && !covered[second]) begin
            fresh_lead[first]       = 1'b1;
            fresh_partner[first]    = second;
            fresh_wait[second]      = 1'b1;
            fresh_wait_slot[second] = first;
            covered[first]          = 1'b1;
            covered[second]         = 1'b1;
            covered_by[first]       = first;
            covered_by[second]      = first;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Issue stage: fresh group and parked groups
  // ===========================================================================

  // A group whose reads are not all accepted parks, and a younger group of other tiles can
  // pass it. A port shows the request of the oldest group with a read pending on it, so a
  // refused request stays until it is taken. A group that shares a tile with an older parked
  // group neither reads nor leaves before it, which keeps the quads of one tile in order
  // and keeps two reads of one line out of the same cycle.
  localparam int unsigned Cands = PARKS + 1;
  localparam int unsigned FRESH = PARKS;

  logic          [          PARKS-1:0]                               park_valid_q;
  logic          [          PARKS-1:0][        SLOTS-1:0]            park_pending_q;
  logic          [          PARKS-1:0][        SLOTS-1:0]            park_port_q;
  entry_idx_t    [          PARKS-1:0][        SLOTS-1:0]            park_entry_q;
  wz_line_addr_t [          PARKS-1:0][        SLOTS-1:0]            park_addr_q;
  logic          [          PARKS-1:0][        SLOTS-1:0]            park_lock_q;
  logic          [          PARKS-1:0][        SLOTS-1:0]            park_lead_q;
  logic          [          PARKS-1:0][        SLOTS-1:0][SlotW-1:0] park_partner_q;
  logic          [          PARKS-1:0][        SLOTS-1:0]            park_wait_q;
  logic          [          PARKS-1:0][        SLOTS-1:0][SlotW-1:0] park_wait_slot_q;
  logic          [          PARKS-1:0][        LANES-1:0]            park_key_valid_q;
  logic          [          PARKS-1:0][        LANES-1:0][KEY_W-1:0] park_key_q;
  logic          [          PARKS-1:0][    PAYLOAD_W-1:0]            park_payload_q;
  logic          [          PARKS-1:0][        SLOTS-1:0]            park_ref_q;

  logic          [          Cands-1:0]                               cand_valid;
  logic          [          Cands-1:0][        SLOTS-1:0]            cand_pending;
  logic          [          Cands-1:0][        SLOTS-1:0]            cand_port;
  entry_idx_t    [          Cands-1:0][        SLOTS-1:0]            cand_entry;
  wz_line_addr_t [          Cands-1:0][        SLOTS-1:0]            cand_addr;
  logic          [          Cands-1:0][        SLOTS-1:0]            cand_lock;
  logic          [          Cands-1:0][        SLOTS-1:0]            cand_lead;
  logic          [          Cands-1:0][        SLOTS-1:0][SlotW-1:0] cand_partner;
  logic          [          Cands-1:0][        SLOTS-1:0]            cand_wait;
  logic          [          Cands-1:0][        SLOTS-1:0][SlotW-1:0] cand_wait_slot;
  logic          [          Cands-1:0][        SLOTS-1:0]            cand_ready;
  logic          [          Cands-1:0][        LANES-1:0]            cand_key_valid;
  logic          [          Cands-1:0][        LANES-1:0][KEY_W-1:0] cand_key;
  logic          [          Cands-1:0][    PAYLOAD_W-1:0]            cand_payload;
  logic          [          Cands-1:0]                               cand_blocked;
  logic          [          Cands-1:0][        SLOTS-1:0]            cand_pending_next;
  logic          [          Cands-1:0]                               cand_leave;
  logic          [          Cands-1:0][        SLOTS-1:0]            cand_ref;
  logic          [          Cands-1:0]                               cand_away;

  logic          [          LANES-1:0]                               port_used;
  logic          [          LANES-1:0][$clog2(Cands)-1:0]            port_cand;
  logic          [          LANES-1:0][        SlotW-1:0]            port_slot;
  logic          [          LANES-1:0]                               port_accept;
  logic          [$clog2(PARKS+1)-1:0]                               park_count;

  always_comb begin
    park_count = '0;
    for (int park = 0; park < PARKS; park++) begin
      park_count = park_count + {{($bits(park_count) - 1) {1'b0}}, park_valid_q[park]};
    end
  end

  // The first read of a fresh group goes to a port that no parked group waits on
  always_comb begin
    logic [LANES-1:0] waited;
    waited = '0;
    for (int park = 0; park < PARKS; park++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (park_valid_q[park] && park_pending_q[park][slot]) begin
          waited[park_port_q[park][slot]] = 1'b1;
        end
      end
    end
    fresh_first_port = waited[0] && !waited[1];
  end

  assign hold_start_ready = (park_count < ($bits(park_count))'(PARKS)) && fresh_enough && !fresh_mixed;
  assign fresh_start      = hold_start_valid && hold_start_ready;
  assign hold_parked      = park_count;

  always_comb begin
    for (int park = 0; park < PARKS; park++) begin
      cand_valid[park]     = park_valid_q[park];
      cand_pending[park]   = park_pending_q[park];
      cand_port[park]      = park_port_q[park];
      cand_entry[park]     = park_entry_q[park];
      cand_addr[park]      = park_addr_q[park];
      cand_lock[park]      = park_lock_q[park];
      cand_lead[park]      = park_lead_q[park];
      cand_partner[park]   = park_partner_q[park];
      cand_wait[park]      = park_wait_q[park];
      cand_wait_slot[park] = park_wait_slot_q[park];
      cand_key_valid[park] = park_key_valid_q[park];
      cand_key[park]       = park_key_q[park];
      cand_payload[park]   = park_payload_q[park];
      cand_ref[park]       = park_ref_q[park];
    end
    cand_valid[FRESH]     = fresh_start;
    cand_pending[FRESH]   = slot_new;
    cand_port[FRESH]      = fresh_port;
    cand_entry[FRESH]     = fresh_entry;
    cand_addr[FRESH]      = hold_slot_addr;
    cand_lock[FRESH]      = hold_slot_lock;
    cand_lead[FRESH]      = fresh_lead;
    cand_partner[FRESH]   = fresh_partner;
    cand_wait[FRESH]      = fresh_wait;
    cand_wait_slot[FRESH] = fresh_wait_slot;
    cand_key_valid[FRESH] = hold_key_valid;
    cand_key[FRESH]       = hold_key;
    cand_payload[FRESH]   = hold_payload;
    cand_ref[FRESH]       = hold_slot_used & hold_slot_primary;
  end

  // Tile overlap with an older group still parked
  always_comb begin
    for (int cand = 0; cand < Cands; cand++) begin
      cand_blocked[cand] = 1'b0;
      for (int older = 0; older < cand; older++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int other = 0; other < LANES; other++) begin
            if (cand_valid[older] && cand_key_valid[older][other] && cand_key_valid[cand][lane]
                && cand_key[older][other] == cand_key[cand][lane]) begin
              cand_blocked[cand] = 1'b1;
            end
          end
        end
      end
    end
  end

  // A group whose line was given up to the late test stays until the line is read again
  always_comb begin
    for (int cand = 0; cand < Cands; cand++) begin
      cand_away[cand] = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (cand_ref[cand][slot] && (entry_yield_q[cand_entry[cand][slot]] || entry_reread_q[cand_entry[cand][slot]])) begin
          cand_away[cand] = 1'b1;
        end
      end
    end
  end

  // A partner read waits until its lead read has been accepted. It keeps its port while
  // it waits, so that a younger group's request shown on the port is never withdrawn.
  always_comb begin
    for (int cand = 0; cand < Cands; cand++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        cand_ready[cand][slot] = cand_pending[cand][slot]
                              && !(cand_wait[cand][slot] && cand_pending[cand][cand_wait_slot[cand][slot]]);
      end
    end
  end

  logic            [LANES-1:0] group_rd_valid;
  wz_line_rd_req_t [LANES-1:0] group_rd_req;
  logic            [LANES-1:0] reread_show;
  entry_idx_t      [LANES-1:0] reread_entry;
  logic            [LANES-1:0] reread_accept;
  logic            [LANES-1:0] reread_hold_q;
  entry_idx_t      [LANES-1:0] reread_entry_q;

  always_comb begin
    group_rd_valid = '0;
    group_rd_req   = '0;
    port_used      = '0;
    port_cand      = '0;
    port_slot      = '0;
    for (int port = 0; port < LANES; port++) begin
      for (int cand = Cands - 1; cand >= 0; cand--) begin
        for (int slot = SLOTS - 1; slot >= 0; slot--) begin
          if (cand_valid[cand] && cand_pending[cand][slot] && cand_port[cand][slot] == port[0]) begin
            port_used[port] = 1'b1;
            port_cand[port] = ($clog2(Cands))'(cand);
            port_slot[port] = SlotW'(slot);
          end
        end
      end
      if (port_used[port] && !cand_blocked[port_cand[port]] && cand_ready[port_cand[port]][port_slot[port]]
          && !reread_hold_q[port]) begin
        group_rd_valid[port]    = 1'b1;
        group_rd_req[port].addr = cand_addr[port_cand[port]][port_slot[port]];
        group_rd_req[port].lock = cand_lock[port_cand[port]][port_slot[port]];
        if (cand_lead[port_cand[port]][port_slot[port]]) begin
          group_rd_req[port].pair      = 1'b1;
          group_rd_req[port].pair_addr =
              cand_addr[port_cand[port]][cand_partner[port_cand[port]][port_slot[port]]];
        end
      end
    end
  end

  // A line given up to the late test is read again with a plain locked read. It takes a port
  // only where no group request is shown, and keeps it until accepted, so that no shown
  // request is ever withdrawn.
  always_comb begin
    logic [LINE_ENTRIES-1:0] wanted;
    wanted = entry_reread_q;
    for (int port = 0; port < LANES; port++) begin
      reread_show[port]  = reread_hold_q[port];
      reread_entry[port] = reread_entry_q[port];
      if (reread_hold_q[port]) begin
        wanted[reread_entry_q[port]] = 1'b0;
      end
    end
    for (int port = 0; port < LANES; port++) begin
      if (!reread_hold_q[port] && !group_rd_valid[port]) begin
        for (int entry = LINE_ENTRIES - 1; entry >= 0; entry--) begin
          if (wanted[entry] && !(group_rd_valid[1-port] && group_rd_req[1-port].addr == entry_addr_q[entry])) begin
            reread_show[port]  = 1'b1;
            reread_entry[port] = EntryW'(entry);
          end
        end
        if (reread_show[port]) begin
          wanted[reread_entry[port]] = 1'b0;
        end
      end
    end
    for (int port = 0; port < LANES; port++) begin
      hold_cache_rd_valid[port] = group_rd_valid[port] || reread_show[port];
      hold_cache_rd_req[port]   = group_rd_req[port];
      if (reread_show[port]) begin
        hold_cache_rd_req[port]      = '0;
        hold_cache_rd_req[port].addr = entry_addr_q[reread_entry[port]];
        hold_cache_rd_req[port].lock = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reread_hold_q <= '0;
    end else begin
      reread_hold_q <= reread_show & ~cache_hold_rd_ready;
    end
  end

  always_ff @(posedge clk) begin
    reread_entry_q <= reread_entry;
  end

  // Acceptance in its own block, so that the request does not look like it depends on the ready
  always_comb begin
    logic taken;
    for (int port = 0; port < LANES; port++) begin
      port_accept[port]   = group_rd_valid[port] && cache_hold_rd_ready[port];
      reread_accept[port] = reread_show[port] && cache_hold_rd_ready[port];
    end
    cand_pending_next = cand_pending;
    for (int port = 0; port < LANES; port++) begin
      if (port_accept[port]) begin
        cand_pending_next[port_cand[port]][port_slot[port]] = 1'b0;
      end
    end
    cand_leave = '0;
    taken      = 1'b0;
    for (int cand = 0; cand < Cands; cand++) begin
      if (!taken && cand_valid[cand] && !cand_blocked[cand] && cand_pending_next[cand] == '0 && !cand_away[cand]) begin
        cand_leave[cand] = 1'b1;
        taken            = 1'b1;
      end
    end
  end

  always_comb begin
    hold_leave         = |cand_leave;
    hold_leave_entry   = '0;
    hold_leave_payload = '0;
    for (int cand = 0; cand < Cands; cand++) begin
      if (cand_leave[cand]) begin
        hold_leave_entry   = cand_entry[cand];
        hold_leave_payload = cand_payload[cand];
      end
    end
  end

  // Groups that stay, oldest first
  logic [PARKS-1:0]                    park_valid_next;
  logic [PARKS-1:0][$clog2(Cands)-1:0] park_source;

  always_comb begin
    int next;
    park_valid_next = '0;
    park_source     = '0;
    next            = 0;
    for (int cand = 0; cand < Cands; cand++) begin
      if (cand_valid[cand] && !cand_leave[cand] && next < PARKS) begin
        park_valid_next[next] = 1'b1;
        park_source[next]     = ($clog2(Cands))'(cand);
        next++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q   <= '0;
      park_pending_q <= '0;
    end else begin
      park_valid_q <= park_valid_next;
      for (int park = 0; park < PARKS; park++) begin
        park_pending_q[park] <= park_valid_next[park] ? cand_pending_next[park_source[park]] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int park = 0; park < PARKS; park++) begin
      if (park_valid_next[park]) begin
        park_port_q[park]      <= cand_port[park_source[park]];
        park_entry_q[park]     <= cand_entry[park_source[park]];
        park_addr_q[park]      <= cand_addr[park_source[park]];
        park_lock_q[park]      <= cand_lock[park_source[park]];
        park_lead_q[park]      <= cand_lead[park_source[park]];
        park_partner_q[park]   <= cand_partner[park_source[park]];
        park_wait_q[park]      <= cand_wait[park_source[park]];
        park_wait_slot_q[park] <= cand_wait_slot[park_source[park]];
        park_key_valid_q[park] <= cand_key_valid[park_source[park]];
        park_key_q[park]       <= cand_key[park_source[park]];
        park_payload_q[park]   <= cand_payload[park_source[park]];
        park_ref_q[park]       <= cand_ref[park_source[park]];
      end
    end
  end

  // Responses return on the accepting port a fixed time later
  logic       [LANES-1:0][DC_RD_LAT:1] track_valid_q;
  entry_idx_t [LANES-1:0][DC_RD_LAT:1] track_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
    end else begin
      for (int port = 0; port < LANES; port++) begin
        track_valid_q[port] <= {track_valid_q[port][DC_RD_LAT-1:1], port_accept[port] || reread_accept[port]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < LANES; port++) begin
      track_entry_q[port] <= {
        track_entry_q[port][DC_RD_LAT-1:1],
        reread_show[port] ? reread_entry[port] : cand_entry[port_cand[port]][port_slot[port]]
      };
    end
  end

  // ===========================================================================
  // Release writes
  // ===========================================================================

  logic       [                 LANES-1:0] write_valid_q;
  entry_idx_t [                 LANES-1:0] write_entry_q;
  logic       [                 LANES-1:0] write_accept;
  logic       [                 LANES-1:0] write_select;
  entry_idx_t [                 LANES-1:0] write_select_entry;

  // A written line stays locked for HOLD_CYCLES idle cycles, so that a later quad on it
  // shares the held copy instead of waiting for the write and a new read. It is written
  // at once when the table runs short of free entries, when the locks held come close to
  // the depth cache's lock pools (PORT_LOCKS per read port), or when the line reached its
  // share cap. The write leaves in the cycle of the last test, which keeps a lock held no
  // longer than the pool of a port covers at one read per clock.
  logic       [$clog2(LINE_ENTRIES+1)-1:0] free_entries;
  logic       [$clog2(LINE_ENTRIES+1)-1:0] locked_entries;
  logic                                    short_of_entries;
  logic                                    short_of_locks;

  always_comb begin
    free_entries   = '0;
    locked_entries = '0;
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      free_entries = free_entries + {{($bits(free_entries) - 1) {1'b0}}, !entry_valid_q[entry]};
      locked_entries = locked_entries +
          {{($bits(locked_entries) - 1) {1'b0}}, entry_valid_q[entry] && entry_locked_q[entry]};
    end
    short_of_entries = free_entries < ($bits(free_entries))'(SLOTS);
    short_of_locks = locked_entries + ($bits(locked_entries))'(SLOTS) >
        ($bits(locked_entries))'(LANES * PORT_LOCKS);
  end

  // Lines the late test waits for. A line that only parked groups hold is written back as it
  // stands and read again later, which the late test then sees as an ordinary unlock. A line
  // held for a group that has left the park slots is written after its test as usual.
  logic       [       LANES-1:0]                                yield_valid_q;
  wz_line_addr_t [    LANES-1:0]                                yield_addr_q;
  logic       [LINE_ENTRIES-1:0][$clog2(PARKS+1)-1:0]           parked_refs;
  logic       [LINE_ENTRIES-1:0]                                leaving_ref;
  logic       [LINE_ENTRIES-1:0]                                give_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_valid_q <= '0;
    end else begin
      yield_valid_q <= cache_hold_yield_valid;
    end
  end

  always_ff @(posedge clk) begin
    yield_addr_q <= cache_hold_yield_addr;
  end

  always_comb begin
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      logic wanted;
      parked_refs[entry] = '0;
      leaving_ref[entry] = 1'b0;
      for (int park = 0; park < PARKS; park++) begin
        logic held;
        held = 1'b0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (park_valid_q[park] && park_ref_q[park][slot] && park_entry_q[park][slot] == EntryW'(entry)) begin
            held = 1'b1;
          end
        end
        parked_refs[entry] = parked_refs[entry] + {{($bits(parked_refs[entry]) - 1) {1'b0}}, held};
        if (held && cand_leave[park]) begin
          leaving_ref[entry] = 1'b1;
        end
      end
      wanted = 1'b0;
      for (int port = 0; port < LANES; port++) begin
        if (yield_valid_q[port] && yield_addr_q[port] == entry_addr_q[entry]) begin
          wanted = 1'b1;
        end
      end
      give_up[entry] = wanted && entry_valid_q[entry] && entry_locked_q[entry] && !entry_release_q[entry]
                    && entry_loaded_q[entry] && !entry_yield_q[entry] && !entry_reread_q[entry]
                    && entry_refs_q[entry] == RefW'(parked_refs[entry]) && !matched_now[entry]
                    && !leaving_ref[entry];
    end
  end

  always_comb begin
    logic [LINE_ENTRIES-1:0] candidate;
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      candidate[entry] = entry_valid_q[entry] && entry_locked_q[entry] && !entry_release_q[entry]
                      && entry_refs_next[entry] == '0
                      && (entry_idle_q[entry] == IdleW'(HOLD_CYCLES) || short_of_entries || short_of_locks
                          || entry_shares_q[entry] >= ShareW'(SHARE_CAP));
      candidate[entry] = candidate[entry] || give_up[entry];
    end
    for (int port = 0; port < LANES; port++) begin
      write_select[port]       = 1'b0;
      write_select_entry[port] = '0;
      write_accept[port]       = write_valid_q[port] && cache_hold_wr_ready[port];
      if (!write_valid_q[port] || write_accept[port]) begin
        for (int entry = LINE_ENTRIES - 1; entry >= 0; entry--) begin
          if (candidate[entry]) begin
            write_select[port]       = 1'b1;
            write_select_entry[port] = EntryW'(entry);
          end
        end
        if (write_select[port]) begin
          candidate[write_select_entry[port]] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= '0;
    end else begin
      for (int port = 0; port < LANES; port++) begin
        if (write_select[port]) begin
          write_valid_q[port] <= 1'b1;
        end else if (write_accept[port]) begin
          write_valid_q[port] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < LANES; port++) begin
      if (write_select[port]) begin
        write_entry_q[port] <= write_select_entry[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < LANES; port++) begin
      hold_cache_wr_valid[port]      = write_valid_q[port];
      hold_cache_wr_req[port].addr   = entry_addr_q[write_entry_q[port]];
      hold_cache_wr_req[port].data   = entry_data_q[write_entry_q[port]];
      hold_cache_wr_req[port].unlock = 1'b1;
      hold_cache_wr_req[port].modified = entry_modified_q[write_entry_q[port]];
    end
  end

  // ===========================================================================
  // Unpin pulses: direct ones first, then drained entries
  // ===========================================================================

  logic [       LANES-1:0]                    unpin_valid_q;
  logic [       LANES-1:0][CACHE_ENTRY_W-1:0] unpin_entry_q;
  logic [       LANES-1:0]                    unpin_valid_next;
  logic [       LANES-1:0][CACHE_ENTRY_W-1:0] unpin_entry_next;
  logic [LINE_ENTRIES-1:0]                    drain_take;

  always_comb begin
    logic [LINE_ENTRIES-1:0] draining;
    int                      port;
    unpin_valid_next = '0;
    unpin_entry_next = '0;
    drain_take       = '0;
    port             = 0;
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      draining[entry] = entry_valid_q[entry] && !entry_locked_q[entry] && entry_refs_q[entry] == '0
                     && entry_unpins_q[entry] != '0 && entry_unpin_wait_q[entry] == '0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (hold_direct_unpin_valid[lane]) begin
        unpin_valid_next[port] = 1'b1;
        unpin_entry_next[port] = hold_direct_unpin_entry[lane];
        port++;
      end
    end
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      if (draining[entry] && port < LANES) begin
        unpin_valid_next[port] = 1'b1;
        unpin_entry_next[port] = entry_addr_q[entry].cache_entry;
        drain_take[entry]      = 1'b1;
        port++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpin_valid_q <= '0;
    end else begin
      unpin_valid_q <= unpin_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    unpin_entry_q <= unpin_entry_next;
  end

  assign hold_cache_unpin_valid = unpin_valid_q;
  assign hold_cache_unpin_entry = unpin_entry_q;

  // ===========================================================================
  // Entry state update
  // ===========================================================================

  always_comb begin
    matched_now   = '0;
    allocated_now = '0;
    if (fresh_start) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_shared[slot]) matched_now[slot_share_entry[slot]] = 1'b1;
        if (slot_new[slot]) allocated_now[slot_alloc_entry[slot]] = 1'b1;
      end
    end
  end

  logic [LINE_ENTRIES-1:0]             entry_valid_next;
  logic [LINE_ENTRIES-1:0]             entry_locked_next;
  logic [LINE_ENTRIES-1:0]             entry_release_next;
  logic [LINE_ENTRIES-1:0][ShareW-1:0] entry_shares_next;
  logic [LINE_ENTRIES-1:0][ IdleW-1:0] entry_idle_next;
  logic [LINE_ENTRIES-1:0][UnpinW-1:0] entry_unpins_next;
  logic [LINE_ENTRIES-1:0]             entry_lock_alloc;
  logic [LINE_ENTRIES-1:0]             entry_loaded_next;
  logic [LINE_ENTRIES-1:0]             entry_yield_next;
  logic [LINE_ENTRIES-1:0]             entry_reread_next;

  // References: one per group holding the entry, taken at issue and returned by the test
  always_comb begin
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      entry_refs_next[entry] = entry_refs_q[entry];
      if (matched_now[entry]) begin
        entry_refs_next[entry] = entry_refs_next[entry] + 1'b1;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (hold_done_valid[slot] && hold_done_entry[slot] == EntryW'(entry)) begin
          entry_refs_next[entry] = entry_refs_next[entry] - 1'b1;
        end
      end
      if (allocated_now[entry]) begin
        entry_refs_next[entry] = RefW'(1);
      end
    end
  end

  // Lock of each newly allocated entry
  always_comb begin
    entry_lock_alloc = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_new[slot]) begin
        entry_lock_alloc[slot_alloc_entry[slot]] = hold_slot_lock[slot];
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      entry_valid_next[entry]   = entry_valid_q[entry];
      entry_locked_next[entry]  = entry_locked_q[entry];
      entry_release_next[entry] = entry_release_q[entry];
      entry_shares_next[entry]  = entry_shares_q[entry];
      entry_idle_next[entry]    = entry_idle_q[entry];
      if (matched_now[entry] || entry_refs_q[entry] != '0) begin
        entry_idle_next[entry] = '0;
      end else if (entry_idle_q[entry] != IdleW'(HOLD_CYCLES)) begin
        entry_idle_next[entry] = entry_idle_q[entry] + 1'b1;
      end
      entry_unpins_next[entry] = entry_unpins_q[entry];
      entry_loaded_next[entry] = entry_loaded_q[entry];
      entry_yield_next[entry]  = entry_yield_q[entry];
      entry_reread_next[entry] = entry_reread_q[entry];
      for (int port = 0; port < LANES; port++) begin
        if (track_valid_q[port][DC_RD_LAT] && track_entry_q[port][DC_RD_LAT] == EntryW'(entry)) begin
          entry_loaded_next[entry] = 1'b1;
        end
        if (reread_accept[port] && reread_entry[port] == EntryW'(entry)) begin
          entry_reread_next[entry] = 1'b0;
        end
      end
      if (matched_now[entry]) begin
        entry_shares_next[entry] = entry_shares_next[entry] + 1'b1;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (hold_done_valid[slot] && hold_done_entry[slot] == EntryW'(entry)) begin
          entry_unpins_next[entry] = entry_unpins_next[entry] + UnpinW'(hold_done_unpins[slot]);
        end
      end
      if (drain_take[entry]) begin
        entry_unpins_next[entry] = entry_unpins_next[entry] - 1'b1;
      end
      for (int port = 0; port < LANES; port++) begin
        if (write_select[port] && write_select_entry[port] == EntryW'(entry)) begin
          entry_release_next[entry] = 1'b1;
          entry_yield_next[entry]   = give_up[entry] && entry_refs_q[entry] != '0;
        end
        // A line given up stays in the table, locked for its parked groups, and waits for its
        // new read
        if (write_accept[port] && write_entry_q[port] == EntryW'(entry)) begin
          entry_release_next[entry] = 1'b0;
          entry_locked_next[entry]  = entry_yield_q[entry];
          entry_yield_next[entry]   = 1'b0;
          if (entry_yield_q[entry]) begin
            entry_reread_next[entry] = 1'b1;
            entry_loaded_next[entry] = 1'b0;
          end
        end
      end
      if (entry_valid_q[entry] && !entry_locked_next[entry] && entry_refs_next[entry] == '0
          && entry_unpins_next[entry] == '0) begin
        entry_valid_next[entry] = 1'b0;
      end
      if (allocated_now[entry]) begin
        entry_valid_next[entry]   = 1'b1;
        entry_locked_next[entry]  = entry_lock_alloc[entry];
        entry_release_next[entry] = 1'b0;
        entry_shares_next[entry]  = '0;
        entry_idle_next[entry]    = '0;
        entry_unpins_next[entry]  = '0;
        entry_loaded_next[entry]  = 1'b0;
        entry_yield_next[entry]   = 1'b0;
        entry_reread_next[entry]  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q   <= '0;
      entry_locked_q  <= '0;
      entry_release_q <= '0;
      entry_refs_q    <= '0;
      entry_shares_q  <= '0;
      entry_idle_q    <= '0;
      entry_unpins_q  <= '0;
      entry_loaded_q  <= '0;
      entry_yield_q   <= '0;
      entry_reread_q  <= '0;
    end else begin
      entry_valid_q   <= entry_valid_next;
      entry_locked_q  <= entry_locked_next;
      entry_release_q <= entry_release_next;
      entry_refs_q    <= entry_refs_next;
      entry_shares_q  <= entry_shares_next;
      entry_idle_q    <= entry_idle_next;
      entry_unpins_q  <= entry_unpins_next;
      entry_loaded_q  <= entry_loaded_next;
      entry_yield_q   <= entry_yield_next;
      entry_reread_q  <= entry_reread_next;
    end
  end

  // Other lines of the unpinning quads, which must be written before the unpins leave
  logic [       SLOTS-1:0][LINE_ENTRIES-1:0] done_onehot;
  logic [LINE_ENTRIES-1:0]                   written_now;
  logic [LINE_ENTRIES-1:0][LINE_ENTRIES-1:0] entry_unpin_wait_next;

  always_comb begin
    written_now = '0;
    for (int port = 0; port < LANES; port++) begin
      if (write_accept[port]) begin
        written_now[write_entry_q[port]] = 1'b1;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      done_onehot[slot] = '0;
      done_onehot[slot][hold_done_entry[slot]] = 1'b1;
    end
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      entry_unpin_wait_next[entry] = entry_unpin_wait_q[entry];
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (hold_done_valid[slot] && hold_done_entry[slot] == EntryW'(entry)) begin
          for (int other = 0; other < SLOTS; other++) begin
            if (hold_done_after[slot][other]) begin
              entry_unpin_wait_next[entry] = entry_unpin_wait_next[entry]
                                          | (done_onehot[other] & entry_locked_q);
            end
          end
        end
      end
      entry_unpin_wait_next[entry] = entry_unpin_wait_next[entry] & ~written_now;
      if (allocated_now[entry]) begin
        entry_unpin_wait_next[entry] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_unpin_wait_q <= '0;
    end else begin
      entry_unpin_wait_q <= entry_unpin_wait_next;
    end
  end

  // Addresses, data and the poisoned flag
  logic          [LINE_ENTRIES-1:0][LINE_W-1:0] entry_data_next;
  logic          [LINE_ENTRIES-1:0]             entry_modified_next;
  logic          [LINE_ENTRIES-1:0]             entry_poisoned_next;
  wz_line_addr_t [LINE_ENTRIES-1:0]             entry_addr_next;

  always_comb begin
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      entry_data_next[entry]     = entry_data_q[entry];
      entry_modified_next[entry] = entry_modified_q[entry];
      entry_poisoned_next[entry] = entry_poisoned_q[entry];
      entry_addr_next[entry]     = entry_addr_q[entry];
      for (int port = 0; port < LANES; port++) begin
        if (write_accept[port] && write_entry_q[port] == EntryW'(entry) && entry_yield_q[entry]) begin
          entry_modified_next[entry] = 1'b0;
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (fresh_start && slot_new[slot] && slot_alloc_entry[slot] == EntryW'(entry)) begin
          entry_addr_next[entry]     = hold_slot_addr[slot];
          entry_poisoned_next[entry] = 1'b0;
          entry_modified_next[entry] = 1'b0;
        end
      end
      for (int port = 0; port < LANES; port++) begin
        if (track_valid_q[port][DC_RD_LAT] && track_entry_q[port][DC_RD_LAT] == EntryW'(entry)) begin
          entry_data_next[entry]     = cache_hold_rd_rsp[port].data;
          entry_poisoned_next[entry] = cache_hold_rd_rsp[port].poisoned;
        end
      end
      // Byte merges as 2:1 muxes, one per slot in slot order
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (hold_done_valid[slot] && hold_done_entry[slot] == EntryW'(entry)) begin
          // A line no sample was written to goes back only to release its lock, and is not dirty
          if (hold_done_byte_en[slot] != '0) begin
            entry_modified_next[entry] = 1'b1;
          end
          for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
            if (hold_done_byte_en[slot][byte_idx]) begin
              entry_data_next[entry][byte_idx*8+:8] = hold_done_data[slot][byte_idx*8+:8];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    entry_data_q     <= entry_data_next;
    entry_poisoned_q <= entry_poisoned_next;
    entry_addr_q     <= entry_addr_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_modified_q <= '0;
    end else begin
      entry_modified_q <= entry_modified_next;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      hold_read_data[slot]     = entry_data_q[hold_read_entry[slot]];
      hold_read_poisoned[slot] = entry_poisoned_q[hold_read_entry[slot]];
    end
  end

  assign hold_idle = (park_valid_q == '0) && (entry_valid_q == '0) && (unpin_valid_q == '0) && (track_valid_q == '0);

  // Response valids are implied by the tracking shift register
  logic unused_rsp_valid;
  assign unused_rsp_valid = ^cache_hold_rd_rsp_valid;

endmodule
