// =============================================================================
// wz_dc_bank_arb.sv : Depth cache bank arbiter and line interlock
// =============================================================================

// Each bank takes one read and one write per cycle. Writes go into the bank's write
// queue, so they never compete with reads. Requesters of one kind are served in fixed
// priority, late lanes first, and one that has waited AGE_LIMIT cycles while eligible
// outranks every one that has not. Two requests for one line always meet in the same
// bank, so the interlock needs no same-cycle check, except for the second line of a
// paired read, which is locked without being read. The write-back engine's second read
// is granted only beside its first, so its lines come back in order.
module wz_dc_bank_arb
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned AGE_LIMIT = 15
) (
    input logic clk,
    input logic rst_n,

    input  logic         [REQUESTERS-1:0] req_arb_valid,
    input  dc_bank_req_t [REQUESTERS-1:0] req_arb_req,
    output logic         [REQUESTERS-1:0] arb_req_grant,

    // Partner line of a locked lane read, locked in the same grant
    input logic          [REQUESTERS-1:0] req_arb_pair,
    input wz_line_addr_t [REQUESTERS-1:0] req_arb_pair_addr,

    // Write queue occupancy at the start of the cycle
    input logic [DC_BANKS-1:0][WQ_COUNT_W-1:0] banks_arb_queue_count,

    // Commands to the bank pipelines, one cycle after the grant
    output logic         [DC_BANKS-1:0] arb_banks_rd_valid,
    output dc_bank_cmd_t [DC_BANKS-1:0] arb_banks_rd,
    output logic         [DC_BANKS-1:0] arb_banks_wr_valid,
    output dc_bank_cmd_t [DC_BANKS-1:0] arb_banks_wr,

    // Lane writes mark their line dirty
    output logic          [2*LANES-1:0]                    arb_tags_dirty_valid,
    output logic          [2*LANES-1:0][CACHE_ENTRY_W-1:0] arb_tags_dirty_entry,
    output wz_line_addr_t [2*LANES-1:0]                    arb_tags_dirty_addr,

    // Interlock view for the checker and the occupancy probe
    output logic          [LOCK_POOLS*LOCKS_PER_POOL-1:0] arb_lock_valid,
    output wz_line_addr_t [LOCK_POOLS*LOCKS_PER_POOL-1:0] arb_lock_addr,
    output logic          [LOCK_POOLS*LOCKS_PER_POOL-1:0] arb_lock_reserved,
    output logic          [                 DC_BANKS-1:0] arb_chk_queue_full,

    // Lines the late test waits for while the early test holds them
    output logic          [LANES-1:0] arb_early_yield_valid,
    output wz_line_addr_t [LANES-1:0] arb_early_yield_addr,

    output logic arb_idle
);

  localparam int unsigned Locks = LOCK_POOLS * LOCKS_PER_POOL;
  localparam int unsigned AgeW = $clog2(AGE_LIMIT + 1);
  localparam int unsigned SlotW = $clog2(LOCKS_PER_POOL);
  localparam int unsigned PipeLocks = 2 * LOCKS_PER_POOL;

  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Lock pool of each requester that reads with a lock
  function automatic int pool_of(input int unsigned requester);
    case (requester)
      REQ_LATE_RD0:  return 0;
      REQ_LATE_RD1:  return 1;
      REQ_EARLY_RD0: return 2;
      REQ_EARLY_RD1: return 3;
      default:       return -1;
    endcase
  endfunction

  // Pipeline that owns a lock pool, late first
  function automatic int pipe_of(input int unsigned requester);
    return (pool_of(requester) >= 0) ? pool_of(requester) / 2 : -1;
  endfunction

  // ===========================================================================
  // Interlock table
  // ===========================================================================

  logic          [     Locks-1:0]            lock_valid_q;
  logic          [     Locks-1:0]            lock_reserved_q;
  wz_line_addr_t [     Locks-1:0]            lock_addr_q;
  logic          [REQUESTERS-1:0]            line_locked;
  logic          [REQUESTERS-1:0]            pair_locked;
  logic          [REQUESTERS-1:0]            line_claim;
  logic          [REQUESTERS-1:0][Locks-1:0] claim_hit;
  logic          [LOCK_POOLS-1:0]            pool_free;
  logic          [LOCK_POOLS-1:0]            pool_free_two;
  logic          [LOCK_POOLS-1:0][SlotW-1:0] pool_slot;
  logic          [LOCK_POOLS-1:0][SlotW-1:0] pool_slot_second;

  // A reserved lock belongs to the next locked read of its line from the same pipeline
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      line_locked[r] = 1'b0;
      pair_locked[r] = 1'b0;
      for (int unsigned k = 0; k < Locks; k++) begin
        claim_hit[r][k] = lock_valid_q[k] && lock_reserved_q[k] && lock_addr_q[k] == req_arb_req[r].addr
                       && !req_arb_req[r].write && req_arb_req[r].lock && pipe_of(r) == int'(k / PipeLocks);
        if (lock_valid_q[k] && lock_addr_q[k] == req_arb_req[r].addr && !claim_hit[r][k]) begin
          line_locked[r] = 1'b1;
        end
        if (lock_valid_q[k] && lock_addr_q[k] == req_arb_pair_addr[r]) begin
          pair_locked[r] = 1'b1;
        end
      end
      line_claim[r] = |claim_hit[r];
    end
    for (int unsigned p = 0; p < LOCK_POOLS; p++) begin
      pool_free[p] = 1'b0;
      pool_slot[p] = '0;

      pool_free_two[p]    = 1'b0;
      pool_slot_second[p] = '0;
      for (int k = LOCKS_PER_POOL - 1; k >= 0; k--) begin
        if (!lock_valid_q[p*LOCKS_PER_POOL+k]) begin
          if (pool_free[p]) begin
            pool_free_two[p]    = 1'b1;
            pool_slot_second[p] = pool_slot[p];
          end
          pool_free[p] = 1'b1;
          pool_slot[p] = SlotW'(k);
        end
      end
    end
  end

  // ===========================================================================
  // Early locks wanted by the late test
  // ===========================================================================

  // A late read that finds its line or its partner line locked by the early test names that
  // line, and the early test gives the lock up if only parked groups hold it. Without this,
  // a parked early group and the late test can each hold a line of one tile that the other
  // waits for.
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      logic line_early;
      logic partner_early;
      line_early    = 1'b0;
      partner_early = 1'b0;
      for (int unsigned k = PipeLocks; k < 2 * PipeLocks; k++) begin
        if (lock_valid_q[k] && lock_addr_q[k] == req_arb_req[REQ_LATE_RD0+l].addr) begin
          line_early = 1'b1;
        end
        if (lock_valid_q[k] && lock_addr_q[k] == req_arb_pair_addr[REQ_LATE_RD0+l]) begin
          partner_early = 1'b1;
        end
      end
      arb_early_yield_valid[l] = req_arb_valid[REQ_LATE_RD0+l] && !req_arb_req[REQ_LATE_RD0+l].write
                              && req_arb_req[REQ_LATE_RD0+l].lock
                              && (line_early || (req_arb_pair[REQ_LATE_RD0+l] && partner_early));
      arb_early_yield_addr[l] = line_early ? req_arb_req[REQ_LATE_RD0+l].addr
                                           : req_arb_pair_addr[REQ_LATE_RD0+l];
    end
  end

  // ===========================================================================
  // Paired reads
  // ===========================================================================

  // The partner line is not read in this cycle, so its bank does not order it against
  // other requests. A paired read therefore yields to any higher-priority request for
  // its partner line, and every lower-priority request for that line yields to it. A
  // paired read whose lines are held blocks nobody, because the holder may be the one
  // that must read the line next.
  logic [REQUESTERS-1:0] pair_request;
  logic [REQUESTERS-1:0] pair_contested;
  logic [REQUESTERS-1:0] pair_blocked;

  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      pair_request[r] = req_arb_valid[r] && !req_arb_req[r].write && req_arb_req[r].lock && pool_of(r) >= 0 &&
          req_arb_pair[r] && !line_claim[r] && !line_locked[r] && !pair_locked[r];
    end
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      pair_contested[r] = 1'b0;
      pair_blocked[r]   = 1'b0;
      for (int unsigned o = 0; o < r; o++) begin
        if (req_arb_valid[o] && req_arb_req[o].addr == req_arb_pair_addr[r]) begin
          pair_contested[r] = 1'b1;
        end
        if (pair_request[o] && req_arb_pair_addr[o] == req_arb_pair_addr[r]) begin
          pair_contested[r] = 1'b1;
        end
        if (pair_request[o] && req_arb_pair_addr[o] == req_arb_req[r].addr) begin
          pair_blocked[r] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Write queue room
  // ===========================================================================

  // The write granted last cycle reaches its queue this cycle, so it counts as held
  logic [DC_BANKS-1:0] queue_full;

  for (genvar b = 0; b < DC_BANKS; b++) begin : g_room
    logic [WQ_COUNT_W:0] used;
    assign used          = (WQ_COUNT_W + 1)'(banks_arb_queue_count[b]) + (WQ_COUNT_W + 1)'(arb_banks_wr_valid[b]);
    assign queue_full[b] = used >= (WQ_COUNT_W + 1)'(DC_WRITE_QUEUE);
  end

  assign arb_chk_queue_full = queue_full;

  // ===========================================================================
  // Eligibility and per-bank choice
  // ===========================================================================

  logic [REQUESTERS-1:0]           eligible;
  logic [REQUESTERS-1:0][AgeW-1:0] age_q;
  logic [REQUESTERS-1:0]           urgent;
  logic [REQUESTERS-1:0][     2:0] bank_of;

  // A bank whose queue is full refuses locked reads, since each of them leads to a write
  always_comb begin
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      bank_of[r] = req_arb_req[r].addr.line[2:0];
      urgent[r]  = (age_q[r] == AgeW'(AGE_LIMIT)) && (r != REQ_EVICT1);
      if (!out_of_reset_q || !req_arb_valid[r]) begin
        eligible[r] = 1'b0;
      end else if (queue_full[bank_of[r]] && !req_arb_req[r].write && req_arb_req[r].lock) begin
        eligible[r] = 1'b0;
      end else if (req_arb_req[r].write) begin
        // Scrub writes never land on a line somebody holds
        eligible[r] = (r != REQ_SCRUB) || !line_locked[r];
      end else if (req_arb_req[r].lock && pool_of(r) >= 0 && line_claim[r]) begin
        eligible[r] = !line_locked[r];
      end else if (req_arb_req[r].lock && pool_of(r) >= 0 && req_arb_pair[r]) begin
        eligible[r] = !line_locked[r] && !pair_locked[r] && pool_free_two[pool_of(r)] && !pair_contested[r] &&
            req_arb_pair_addr[r] != req_arb_req[r].addr;
      end else if (req_arb_req[r].lock && pool_of(r) >= 0) begin
        eligible[r] = !line_locked[r] && pool_free[pool_of(r)];
      end else begin
        eligible[r] = !line_locked[r];
      end
      if (pair_blocked[r]) begin
        eligible[r] = 1'b0;
      end
    end
  end

  logic [DC_BANKS-1:0]            rd_busy;
  logic [DC_BANKS-1:0][REQ_W-1:0] rd_winner;
  logic [DC_BANKS-1:0]            wr_busy;
  logic [DC_BANKS-1:0][REQ_W-1:0] wr_winner;
  logic [DC_BANKS-1:0]            rd_choice;
  logic [DC_BANKS-1:0]            wr_choice;
  logic                           evict_first_won;

  // Per-bank choice. A full queue gives its bank to a waiting write, and the bank drains
  // in the cycle that write arrives, because no read was granted beside it.
  always_comb begin
    for (int unsigned b = 0; b < DC_BANKS; b++) begin
      logic [REQUESTERS-1:0] rd_cand;
      logic [REQUESTERS-1:0] wr_cand;
      logic                  rd_urgent;
      logic                  wr_urgent;
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        rd_cand[r] = eligible[r] && !req_arb_req[r].write && (bank_of[r] == 3'(b));
        wr_cand[r] = eligible[r] && req_arb_req[r].write && (bank_of[r] == 3'(b));
      end
      rd_urgent    = |(rd_cand & urgent);
      wr_urgent    = |(wr_cand & urgent);
      wr_choice[b] = |wr_cand;
      rd_choice[b] = (|rd_cand) && !(queue_full[b] && wr_choice[b]);
      rd_winner[b] = '0;
      wr_winner[b] = '0;
      for (int r = REQUESTERS - 1; r >= 0; r--) begin
        if (rd_cand[r] && (urgent[r] || !rd_urgent)) begin
          rd_winner[b] = REQ_W'(r);
        end
        if (wr_cand[r] && (urgent[r] || !wr_urgent)) begin
          wr_winner[b] = REQ_W'(r);
        end
      end
    end
  end

  // The second write-back read goes only with the first
  always_comb begin
    evict_first_won = rd_choice[bank_of[REQ_EVICT]] && (rd_winner[bank_of[REQ_EVICT]] == REQ_W'(REQ_EVICT));
    arb_req_grant   = '0;
    for (int unsigned b = 0; b < DC_BANKS; b++) begin
      rd_busy[b] = rd_choice[b] && ((rd_winner[b] != REQ_W'(REQ_EVICT1)) || evict_first_won);
      wr_busy[b] = wr_choice[b];
      if (rd_busy[b]) begin
        arb_req_grant[rd_winner[b]] = 1'b1;
      end
      if (wr_busy[b]) begin
        arb_req_grant[wr_winner[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        if (!eligible[r] || arb_req_grant[r]) begin
          age_q[r] <= '0;
        end else if (!urgent[r]) begin
          age_q[r] <= age_q[r] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Lock updates
  // ===========================================================================

  // A line is unlocked when its write enters the queue. A read that follows it is
  // answered from the queue, so the lock need not wait for the RAM write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q    <= '0;
      lock_reserved_q <= '0;
      lock_addr_q     <= '0;
    end else begin
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        if (arb_req_grant[r] && req_arb_req[r].write && req_arb_req[r].unlock) begin
          for (int unsigned k = 0; k < Locks; k++) begin
            if (lock_valid_q[k] && lock_addr_q[k] == req_arb_req[r].addr) begin
              lock_valid_q[k]    <= 1'b0;
              lock_reserved_q[k] <= 1'b0;
            end
          end
        end
      end
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        if (arb_req_grant[r] && !req_arb_req[r].write && req_arb_req[r].lock && pool_of(r) >= 0) begin
          if (line_claim[r]) begin
            for (int unsigned k = 0; k < Locks; k++) begin
              if (claim_hit[r][k]) begin
                lock_reserved_q[k] <= 1'b0;
              end
            end
          end else begin
            lock_valid_q[pool_of(r)*LOCKS_PER_POOL+int'(pool_slot[pool_of(r)])]    <= 1'b1;
            lock_reserved_q[pool_of(r)*LOCKS_PER_POOL+int'(pool_slot[pool_of(r)])] <= 1'b0;
            lock_addr_q[pool_of(r)*LOCKS_PER_POOL+int'(pool_slot[pool_of(r)])]     <= req_arb_req[r].addr;
            if (req_arb_pair[r]) begin
              lock_valid_q[pool_of(r)*LOCKS_PER_POOL+int'(pool_slot_second[pool_of(r)])]    <= 1'b1;
              lock_reserved_q[pool_of(r)*LOCKS_PER_POOL+int'(pool_slot_second[pool_of(r)])] <= 1'b1;
              lock_addr_q[pool_of(r)*LOCKS_PER_POOL+int'(pool_slot_second[pool_of(r)])]     <= req_arb_pair_addr[r];
            end
          end
        end
      end
    end
  end

  assign arb_lock_valid = lock_valid_q;
  assign arb_lock_addr = lock_addr_q;
  assign arb_lock_reserved = lock_reserved_q;

  // ===========================================================================
  // Bank commands
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_banks_rd_valid <= '0;
      arb_banks_wr_valid <= '0;
    end else begin
      arb_banks_rd_valid <= rd_busy;
      arb_banks_wr_valid <= wr_busy;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < DC_BANKS; b++) begin
      if (rd_busy[b]) begin
        arb_banks_rd[b].requester <= rd_winner[b];
        arb_banks_rd[b].write     <= 1'b0;
        arb_banks_rd[b].lock      <= req_arb_req[rd_winner[b]].lock;
        arb_banks_rd[b].addr      <= req_arb_req[rd_winner[b]].addr;
        arb_banks_rd[b].data      <= '0;
      end
      if (wr_busy[b]) begin
        arb_banks_wr[b].requester <= wr_winner[b];
        arb_banks_wr[b].write     <= 1'b1;
        arb_banks_wr[b].lock      <= 1'b0;
        arb_banks_wr[b].addr      <= req_arb_req[wr_winner[b]].addr;
        arb_banks_wr[b].data      <= req_arb_req[wr_winner[b]].data;
      end
    end
  end

  // Dirty marks from lane writes
  localparam int unsigned WriteReq[2*LANES] = '{REQ_EARLY_WR0, REQ_EARLY_WR1, REQ_LATE_WR0, REQ_LATE_WR1};

  for (genvar w = 0; w < 2 * LANES; w++) begin : g_dirty
    assign arb_tags_dirty_valid[w] = arb_req_grant[WriteReq[w]] && req_arb_req[WriteReq[w]].write;
    assign arb_tags_dirty_entry[w] = req_arb_req[WriteReq[w]].addr.cache_entry;
    assign arb_tags_dirty_addr[w]  = req_arb_req[WriteReq[w]].addr;
  end

  assign arb_idle = !(|arb_banks_rd_valid) && !(|arb_banks_wr_valid) && !(|lock_valid_q);

endmodule
