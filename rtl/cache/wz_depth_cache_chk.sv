// =============================================================================
// wz_depth_cache_chk.sv : Depth cache assertions, bound to the unit
// =============================================================================

module wz_depth_cache_chk
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic                  cache_front_desc_ready,
    input logic                  cache_order_alloc_valid,
    input logic                  order_cache_alloc_ready,
    input wz_desc_t              cache_order_alloc_desc,
    input logic      [LANES-1:0] cache_split_head_valid,
    input wz_grant_t [LANES-1:0] cache_split_head,
    input logic      [LANES-1:0] split_cache_head_pop,

    input logic [LANES-1:0] early_cache_rd_valid,
    input logic [LANES-1:0] cache_early_rd_ready,
    input logic [LANES-1:0] cache_early_rd_rsp_valid,
    input logic [LANES-1:0] late_cache_rd_valid,
    input logic [LANES-1:0] cache_late_rd_ready,
    input logic [LANES-1:0] cache_late_rd_rsp_valid,
    input logic [LANES-1:0] cache_early_wr_ready,
    input logic [LANES-1:0] cache_late_wr_ready,

    // Lane writes
    input logic            [LANES-1:0] early_cache_wr_valid,
    input wz_line_wr_req_t [LANES-1:0] early_cache_wr_req,
    input logic            [LANES-1:0] late_cache_wr_valid,
    input wz_line_wr_req_t [LANES-1:0] late_cache_wr_req,

    input logic            cache_ttab_lookup_valid,
    input logic            ttab_cache_lookup_ready,
    input wz_ttab_lookup_t cache_ttab_lookup,
    input logic            cache_ttab_update_valid,
    input logic            ttab_cache_update_ready,
    input wz_ttab_update_t cache_ttab_update,
    input logic            cache_mem_rd_valid,
    input logic            mem_cache_rd_ready,
    input wz_mem_req_t     cache_mem_rd_req,
    input logic            mem_cache_rdata_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the id of a beat is checked
    input wz_mem_rdata_t   mem_cache_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            cache_mem_wr_valid,
    input logic            mem_cache_wr_ready,
    input wz_mem_req_t     cache_mem_wr_req,
    input logic            cache_mem_wdata_valid,
    input logic            mem_cache_wdata_ready,
    input wz_mem_wdata_t   cache_mem_wdata,
    input logic            cache_hiz_report_valid,
    input logic            hiz_cache_report_ready,
    input wz_hiz_report_t  cache_hiz_report,
    input logic            cache_hiz_poison_valid,
    input logic            hiz_cache_poison_ready,
    input wz_hiz_poison_t  cache_hiz_poison,
    input logic            cache_front_clear_ready,
    input logic            cache_ctrl_fault_valid,
    input logic            ctrl_cache_fault_ready,
    input wz_fault_rec_t   cache_ctrl_fault,

    // Internal view
    input logic tags_pin_underflow,
    input logic tags_chk_leave_pinned,
    input logic tags_chk_unpin_free,
    input logic [DC_BANKS-1:0][WQ_COUNT_W-1:0] banks_arb_queue_count,
    input logic [DC_BANKS-1:0] arb_chk_queue_full,
    input logic [DC_BANKS-1:0] arb_banks_rd_valid,
    input logic [DC_BANKS-1:0] arb_banks_wr_valid,
    input dc_bank_cmd_t [DC_BANKS-1:0] arb_banks_rd,
    input logic [LOCK_POOLS*LOCKS_PER_POOL-1:0] arb_lock_valid,
    input wz_line_addr_t [LOCK_POOLS*LOCKS_PER_POOL-1:0] arb_lock_addr,
    input logic [LOCK_POOLS*LOCKS_PER_POOL-1:0] arb_lock_reserved,
    input dc_bank_req_t [REQUESTERS-1:0] req_arb_req,
    input logic [REQUESTERS-1:0] arb_req_grant,
    input logic [REQUESTERS-1:0] req_arb_pair,
    input wz_line_addr_t [REQUESTERS-1:0] req_arb_pair_addr,
    input logic [dc_miss_entries(DCACHE_KB)-1:0] miss_chk_active,
    input logic [dc_miss_entries(DCACHE_KB)-1:0][6:0] miss_chk_beats_expected,
    input logic [dc_miss_entries(DCACHE_KB)-1:0][6:0] miss_chk_beats_received,
    input logic miss_chk_state_unexpected,
    input logic miss_chk_overflow,
    input logic [dc_miss_entries(DCACHE_KB)-1:0] miss_chk_early_free,
    input logic evict_chk_wresp_unexpected,
    input logic evict_chk_overflow,
    input logic tags_chk_clear_pinned,
    input logic [dc_units(DCACHE_KB)-1:0] report_chk_seq_valid,
    input logic [dc_units(DCACHE_KB)-1:0][HIZ_SEQ_W-1:0] report_chk_seq_age,
    input logic [HIZ_SEQ_W-1:0] hiz_cache_writer_count
);

  localparam int unsigned Misses = dc_miss_entries(DCACHE_KB);
  localparam int unsigned Locks = LOCK_POOLS * LOCKS_PER_POOL;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshake stability
  // ===========================================================================

  a_alloc_stable :
  assert property (cache_order_alloc_valid && !order_cache_alloc_ready |=> cache_order_alloc_valid && $stable(
      cache_order_alloc_desc
  ));
  a_lookup_stable :
  assert property (cache_ttab_lookup_valid && !ttab_cache_lookup_ready |=> cache_ttab_lookup_valid && $stable(
      cache_ttab_lookup
  ));
  a_update_stable :
  assert property (cache_ttab_update_valid && !ttab_cache_update_ready |=> cache_ttab_update_valid && $stable(
      cache_ttab_update
  ));
  a_rd_stable :
  assert property (cache_mem_rd_valid && !mem_cache_rd_ready |=> cache_mem_rd_valid && $stable(cache_mem_rd_req));
  a_wr_stable :
  assert property (cache_mem_wr_valid && !mem_cache_wr_ready |=> cache_mem_wr_valid && $stable(cache_mem_wr_req));
  a_wdata_stable :
  assert property (cache_mem_wdata_valid && !mem_cache_wdata_ready |=> cache_mem_wdata_valid && $stable(
      cache_mem_wdata
  ));
  a_report_stable :
  assert property (cache_hiz_report_valid && !hiz_cache_report_ready |=> cache_hiz_report_valid && $stable(
      cache_hiz_report
  ));
  a_poison_stable :
  assert property (cache_hiz_poison_valid && !hiz_cache_poison_ready |=> cache_hiz_poison_valid && $stable(
      cache_hiz_poison
  ));
  a_fault_stable :
  assert property (cache_ctrl_fault_valid && !ctrl_cache_fault_ready |=> cache_ctrl_fault_valid && $stable(
      cache_ctrl_fault
  ));

  // Heads hold until popped, but the poisoned flag may still rise
  for (genvar q = 0; q < LANES; q++) begin : g_head
    a_head_stable :
    assert property (cache_split_head_valid[q] && !split_cache_head_pop[q] |=> cache_split_head_valid[q] && $stable(
        cache_split_head[q].desc
    ) && $stable(
        cache_split_head[q].first_tag
    ) && $stable(
        cache_split_head[q].cache_entry
    ));
    a_pop_valid :
    assert property (split_cache_head_pop[q] |-> cache_split_head_valid[q]);
  end

  // ===========================================================================
  // Pins, interlock and read latency
  // ===========================================================================

  a_pin_underflow :
  assert property (!tags_pin_underflow);

  // Quads of a packet may finish in any order, and the tile stays until the last one has
  a_leave_unpinned :
  assert property (!tags_chk_leave_pinned)
  else $error("tile evicted or dropped with unfinished quads");
  a_unpin_held :
  assert property (!tags_chk_unpin_free)
  else $error("unpin of a free tag entry");

  // Write queues never overflow, and a full queue takes no locked read
  for (genvar b = 0; b < DC_BANKS; b++) begin : g_write_queue
    a_queue_bound :
    assert property (banks_arb_queue_count[b] <= WQ_COUNT_W'(DC_WRITE_QUEUE));
    a_full_no_lock :
    assert property (arb_chk_queue_full[b] |=> !(arb_banks_rd_valid[b] && arb_banks_rd[b].lock));
    a_full_write_alone :
    assert property (arb_chk_queue_full[b] |=> !(arb_banks_rd_valid[b] && arb_banks_wr_valid[b]))
    else $error("bank %0d with a full write queue took a read and a write together", b);
  end

  // The write-back engine's second line is read only beside its first
  a_evict_pair_order :
  assert property (arb_req_grant[REQ_EVICT1] |-> arb_req_grant[REQ_EVICT])
  else $error("second write-back read granted without the first");

  // Bank commands name a requester, and lane writes reach the arbiter unchanged. A write
  // past the end of a packed array in the simulation model can alter a neighbouring request.
  for (genvar b = 0; b < DC_BANKS; b++) begin : g_bank_requester
    a_bank_requester :
    assert property (arb_banks_rd_valid[b] |-> arb_banks_rd[b].requester < REQ_W'(REQUESTERS))
    else $error("bank %0d read names requester %0d", b, arb_banks_rd[b].requester);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_write
    a_early_write_intact :
    assert property (early_cache_wr_valid[l] |-> req_arb_req[REQ_EARLY_WR0+l].write
                     && req_arb_req[REQ_EARLY_WR0+l].addr == early_cache_wr_req[l].addr
                     && req_arb_req[REQ_EARLY_WR0+l].unlock == early_cache_wr_req[l].unlock
                     && req_arb_req[REQ_EARLY_WR0+l].data == early_cache_wr_req[l].data)
    else $error("early lane %0d write to line %h reaches the arbiter altered", l, early_cache_wr_req[l].addr);
    a_late_write_intact :
    assert property (late_cache_wr_valid[l] |-> req_arb_req[REQ_LATE_WR0+l].write
                     && req_arb_req[REQ_LATE_WR0+l].addr == late_cache_wr_req[l].addr
                     && req_arb_req[REQ_LATE_WR0+l].unlock == late_cache_wr_req[l].unlock
                     && req_arb_req[REQ_LATE_WR0+l].data == late_cache_wr_req[l].data)
    else $error("late lane %0d write to line %h reaches the arbiter altered", l, late_cache_wr_req[l].addr);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned i = 0; i < Locks; i++) begin
        for (int unsigned j = i + 1; j < Locks; j++) begin
          a_one_holder :
          assert (!(arb_lock_valid[i] && arb_lock_valid[j] && arb_lock_addr[i] == arb_lock_addr[j]))
          else $error("two holders of line %h", arb_lock_addr[i]);
        end
      end
    end
  end

  // ===========================================================================
  // Paired locks
  // ===========================================================================

  // A quad's two lines are locked in one grant, so no quad holds one of them while it
  // waits for the other. At the grant both lines are free, and in the next cycle both
  // are held in the requester's pool, the partner reserved until its own read.
  localparam int unsigned LaneReads = 2 * LANES;
  localparam int unsigned LaneRead[LaneReads] = '{REQ_LATE_RD0, REQ_LATE_RD1, REQ_EARLY_RD0, REQ_EARLY_RD1};

  logic          [LaneReads-1:0] pair_grant_q;
  wz_line_addr_t [LaneReads-1:0] pair_addr_q;
  wz_line_addr_t [LaneReads-1:0] pair_partner_q;
  logic          [LaneReads-1:0] pair_grant;

  function automatic logic reserved_line(input wz_line_addr_t addr, input logic [Locks-1:0] valid,
                                         input logic [Locks-1:0] reserved, input wz_line_addr_t [Locks-1:0] held);
    for (int unsigned k = 0; k < Locks; k++) begin
      if (valid[k] && reserved[k] && held[k] == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic held_in_pool(input wz_line_addr_t addr, input int unsigned pool, input logic want_reserved,
                                        input logic [Locks-1:0] valid, input logic [Locks-1:0] reserved,
                                        input wz_line_addr_t [Locks-1:0] held);
    for (int unsigned k = pool * LOCKS_PER_POOL; k < (pool + 1) * LOCKS_PER_POOL; k++) begin
      if (valid[k] && held[k] == addr && reserved[k] == want_reserved) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < LaneReads; i++) begin
      pair_grant[i] = arb_req_grant[LaneRead[i]] && !req_arb_req[LaneRead[i]].write && req_arb_req[LaneRead[i]].lock
                   && req_arb_pair[LaneRead[i]]
                   && !reserved_line(req_arb_req[LaneRead[i]].addr, arb_lock_valid, arb_lock_reserved, arb_lock_addr);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_grant_q <= '0;
    end else begin
      pair_grant_q <= pair_grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < LaneReads; i++) begin
      pair_addr_q[i]    <= req_arb_req[LaneRead[i]].addr;
      pair_partner_q[i] <= req_arb_pair_addr[LaneRead[i]];
    end
  end

  function automatic int unsigned pool_used(input int unsigned pool, input logic [Locks-1:0] valid);
    return $countones(valid[pool*LOCKS_PER_POOL+:LOCKS_PER_POOL]);
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned i = 0; i < LaneReads; i++) begin
        // A new lock goes into a free slot of the requester's own pool
        if (arb_req_grant[LaneRead[i]] && !req_arb_req[LaneRead[i]].write && req_arb_req[LaneRead[i]].lock
            && !reserved_line(
                req_arb_req[LaneRead[i]].addr, arb_lock_valid, arb_lock_reserved, arb_lock_addr
            )) begin
          a_pool_room :
          assert (pool_used(i, arb_lock_valid) + (req_arb_pair[LaneRead[i]] ? 2 : 1) <= LOCKS_PER_POOL)
          else $error("lock granted to a full pool %0d", i);
        end
        if (pair_grant[i]) begin
          for (int unsigned k = 0; k < Locks; k++) begin
            a_pair_free :
            assert (!(arb_lock_valid[k] && (arb_lock_addr[k] == req_arb_req[LaneRead[i]].addr
                                            || arb_lock_addr[k] == req_arb_pair_addr[LaneRead[i]])))
            else $error("paired read granted while line %h is held", arb_lock_addr[k]);
          end
        end
        if (pair_grant_q[i]) begin
          a_pair_whole :
          assert (held_in_pool(
              pair_addr_q[i], i, 1'b0, arb_lock_valid, arb_lock_reserved, arb_lock_addr
          ) && held_in_pool(
              pair_partner_q[i], i, 1'b1, arb_lock_valid, arb_lock_reserved, arb_lock_addr
          ))
          else $error("paired read %h with %h not held together", pair_addr_q[i], pair_partner_q[i]);
        end
      end
      // A reserved line is read by its quad before the quad writes it back
      for (int unsigned r = 0; r < REQUESTERS; r++) begin
        if (arb_req_grant[r] && req_arb_req[r].write && req_arb_req[r].unlock) begin
          a_reserved_read_first :
          assert (!reserved_line(req_arb_req[r].addr, arb_lock_valid, arb_lock_reserved, arb_lock_addr))
          else $error("reserved line %h unlocked before its read", req_arb_req[r].addr);
        end
      end
    end
  end

  for (genvar i = 0; i < LaneReads; i++) begin : g_pair_cover
    c_pair_grant :
    cover property (pair_grant[i]);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_latency
    a_early_rsp :
    assert property (##DC_RD_LAT cache_early_rd_rsp_valid[l] == $past(
        early_cache_rd_valid[l] && cache_early_rd_ready[l], DC_RD_LAT
    ));
    a_late_rsp :
    assert property (##DC_RD_LAT cache_late_rd_rsp_valid[l] == $past(
        late_cache_rd_valid[l] && cache_late_rd_ready[l], DC_RD_LAT
    ));
  end

  // ===========================================================================
  // Fast clear and report reference numbers
  // ===========================================================================

  // A fast clear drops no tile that is pinned, queued or filling. Every packet before it has
  // retired, so only late updates can still pin a tile of its rectangle while it waits.
  a_clear_unpinned :
  assert property (!tags_chk_clear_pinned);

  // A reference number names a writer that has passed HiZ, and is dropped before the writer
  // count can come back to it
  for (genvar e = 0; e < dc_units(DCACHE_KB); e++) begin : g_seq
    a_seq_age :
    assert property (report_chk_seq_valid[e] |-> report_chk_seq_age[e] != '0 &&
                         report_chk_seq_age[e] <= (HIZ_SEQ_W'(1) << (HIZ_SEQ_W - 1)));
  end

  a_report_seq_passed :
  assert property (cache_hiz_report_valid |-> hiz_cache_writer_count != cache_hiz_report.seq)
  else $error("a range report carries writer %0d, which has not passed HiZ", cache_hiz_report.seq);

  // ===========================================================================
  // Fills: exactly the requested beats per miss entry
  // ===========================================================================

  logic                beat_prev_q;
  logic [AXI_ID_W-1:0] beat_prev_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_prev_q    <= 1'b0;
      beat_prev_id_q <= '0;
    end else begin
      beat_prev_q    <= mem_cache_rdata_valid;
      beat_prev_id_q <= mem_cache_rdata.id;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && mem_cache_rdata_valid) begin
      a_beat_id :
      assert (32'(mem_cache_rdata.id) < Misses && miss_chk_active[mem_cache_rdata.id[$clog2(Misses)-1:0]])
      else $error("read beat for idle miss id %0d", mem_cache_rdata.id);
      if (32'(mem_cache_rdata.id) < Misses) begin
        a_beat_count :
        assert ((32'(miss_chk_beats_received[mem_cache_rdata.id[$clog2(
            Misses
        )-1:0]]) + 32'(beat_prev_q && beat_prev_id_q == mem_cache_rdata.id)) <
            32'(miss_chk_beats_expected[mem_cache_rdata.id[$clog2(
            Misses
        )-1:0]]))
        else $error("beat beyond the request for miss id %0d", mem_cache_rdata.id);
      end
    end
  end

  for (genvar m = 0; m < Misses; m++) begin : g_miss
    a_fill_complete :
    assert property ($fell(miss_chk_active[m]) |-> $past(miss_chk_beats_received[m] == miss_chk_beats_expected[m]));
  end

  // A fill that ended early frees its entry once its record and its last decoder beat
  // have both passed, in either order
  a_early_freed :
  assert property (|miss_chk_early_free |=> ($past(miss_chk_early_free) & miss_chk_active) == '0);

  a_state_expected :
  assert property (!miss_chk_state_unexpected);
  a_wresp_expected :
  assert property (!evict_chk_wresp_unexpected);
  a_no_overflow :
  assert property (!miss_chk_overflow && !evict_chk_overflow);

  // ===========================================================================
  // Quiet in reset
  // ===========================================================================

  // Checked from the second edge in reset, once the asynchronous reset has surely acted
  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |->
                   !cache_front_desc_ready && !cache_order_alloc_valid && !(|cache_split_head_valid) &&
                   !(|cache_early_rd_ready) && !(|cache_late_rd_ready) && !(|cache_early_wr_ready) &&
                   !(|cache_late_wr_ready) && !cache_mem_rd_valid && !cache_mem_wr_valid &&
                   !cache_mem_wdata_valid && !cache_ttab_lookup_valid && !cache_ttab_update_valid &&
                   !cache_hiz_report_valid && !cache_hiz_poison_valid && !cache_front_clear_ready)
  else $error("depth cache handshake active in reset");

endmodule

bind wz_depth_cache wz_depth_cache_chk #(.DCACHE_KB(DCACHE_KB)) u_depth_cache_chk (.*);
