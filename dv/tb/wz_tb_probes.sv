// =============================================================================
// wz_tb_probes.sv : Unit boundary and AXI occupancy probes
// =============================================================================

// Bound into wz_top by the testbench. The port names are the wz_top wires, so
// the bind connects them with .*.
module wz_tb_probes
  import wz_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             rast_pkt_valid,
    input logic             rast_pkt_ready,
    input logic             front_hiz_desc_valid,
    input logic             hiz_front_desc_ready,
    input logic             split_front_store_rd_valid,
    input logic             hiz_cache_desc_valid,
    input logic             cache_hiz_desc_ready,
    input logic             cache_order_alloc_valid,
    input logic             order_cache_alloc_ready,
    input logic [LANES-1:0] cache_split_head_valid,
    input logic [LANES-1:0] split_cache_head_pop,
    input logic [LANES-1:0] split_order_hz_valid,
    input logic [LANES-1:0] order_split_hz_grant,
    input logic             split_early_valid,
    input logic             early_split_ready,
    input logic [LANES-1:0] early_cache_rd_valid,
    input logic [LANES-1:0] cache_early_rd_ready,
    input logic [LANES-1:0] early_order_result_valid,
    input logic             order_early_result_ready,
    input logic             shd_issue_valid,
    input logic             shd_issue_ready,
    input logic             shd_return_valid,
    input logic             shd_return_ready,
    input logic [LANES-1:0] order_late_req_valid,
    input logic             late_order_req_ready,
    input logic [LANES-1:0] late_cache_rd_valid,
    input logic [LANES-1:0] cache_late_rd_ready,
    input logic             cbe_valid,
    input logic             cbe_ready,
    input logic             cache_mem_rd_valid,
    input logic             mem_cache_rd_ready,
    input logic             cache_mem_wr_valid,
    input logic             mem_cache_wr_ready,
    input logic             m_axi_arvalid,
    input logic             m_axi_arready,
    input logic             m_axi_rvalid,
    input logic             m_axi_rready,
    input logic             m_axi_rlast,
    input logic             m_axi_awvalid,
    input logic             m_axi_awready,
    input logic             m_axi_wvalid,
    input logic             m_axi_wready,
    input logic             m_axi_bvalid,
    input logic             m_axi_bready
);

  localparam int Boundaries = 14;
  localparam int Channels = 5;

  // ===========================================================================
  // Boundary names and handshakes
  // ===========================================================================

  // Per-lane streams count as valid when any lane is valid, and as stalled
  // when a valid lane is not taken.
  string                  boundary_name  [Boundaries];
  logic  [Boundaries-1:0] boundary_valid;
  logic  [Boundaries-1:0] boundary_stall;

  initial begin
    boundary_name = '{
        "rast_pkt",
        "hiz_cache_desc",
        "cache_order_alloc",
        "cache_split_head",
        "split_order_hz",
        "split_early",
        "early_cache_rd",
        "early_order_result",
        "shd_issue",
        "shd_return",
        "order_late_req",
        "late_cache_rd",
        "cbe",
        "cache_mem_rd"
    };
  end

  always_comb begin
    boundary_valid = {
      cache_mem_rd_valid,
      cbe_valid,
      |late_cache_rd_valid,
      |order_late_req_valid,
      shd_return_valid,
      shd_issue_valid,
      |early_order_result_valid,
      |early_cache_rd_valid,
      split_early_valid,
      |split_order_hz_valid,
      |cache_split_head_valid,
      cache_order_alloc_valid,
      hiz_cache_desc_valid,
      rast_pkt_valid
    };
    boundary_stall = {
      cache_mem_rd_valid && !mem_cache_rd_ready,
      cbe_valid && !cbe_ready,
      |(late_cache_rd_valid & ~cache_late_rd_ready),
      |order_late_req_valid && !late_order_req_ready,
      shd_return_valid && !shd_return_ready,
      shd_issue_valid && !shd_issue_ready,
      |early_order_result_valid && !order_early_result_ready,
      |(early_cache_rd_valid & ~cache_early_rd_ready),
      split_early_valid && !early_split_ready,
      |(split_order_hz_valid & ~order_split_hz_grant),
      |(cache_split_head_valid & ~split_cache_head_pop),
      cache_order_alloc_valid && !order_cache_alloc_ready,
      hiz_cache_desc_valid && !cache_hiz_desc_ready,
      rast_pkt_valid && !rast_pkt_ready
    };
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  // The measured window of the scene when it has one, otherwise every cycle
  // out of reset
  logic window;
  logic measured;

  assign measured = wz_tb_pkg::measuring && wz_tb_pkg::measure_started;
  assign window   = rst_n && measured;

  // ===========================================================================
  // Counters
  // ===========================================================================

  longint unsigned                cycles             [2];
  longint unsigned                stall_cycles       [2] [Boundaries];
  longint unsigned                idle_cycles        [2] [Boundaries];
  longint unsigned                channel_busy       [2] [  Channels];
  longint unsigned                reads_sum          [2];
  longint unsigned                writes_sum         [2];
  longint signed                  reads_outstanding;
  longint signed                  writes_outstanding;
  logic            [Channels-1:0] channel_fire;

  assign channel_fire = {
    m_axi_bvalid && m_axi_bready,
    m_axi_wvalid && m_axi_wready,
    m_axi_awvalid && m_axi_awready,
    m_axi_rvalid && m_axi_rready,
    m_axi_arvalid && m_axi_arready
  };

  initial begin
    cycles             = '{default: 0};
    stall_cycles       = '{default: '{default: 0}};
    idle_cycles        = '{default: '{default: 0}};
    channel_busy       = '{default: '{default: 0}};
    reads_sum          = '{default: 0};
    writes_sum         = '{default: 0};
    reads_outstanding  = 0;
    writes_outstanding = 0;
  end

  // Index 0 counts every cycle out of reset, index 1 the measured window
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding  = 0;
      writes_outstanding = 0;
    end else begin
      reads_outstanding += longint'(channel_fire[0]) - longint'(channel_fire[1] && m_axi_rlast);
      writes_outstanding += longint'(channel_fire[2]) - longint'(channel_fire[4]);
      for (int w = 0; w < 2; w++) begin
        if (w == 0 || window) begin
          cycles[w]++;
          reads_sum[w] += longint'(reads_outstanding);
          writes_sum[w] += longint'(writes_outstanding);
          for (int b = 0; b < Boundaries; b++) begin
            stall_cycles[w][b] += longint'(boundary_stall[b]);
            idle_cycles[w][b] += longint'(!boundary_valid[b]);
          end
          for (int c = 0; c < Channels; c++) begin
            channel_busy[w][c] += longint'(channel_fire[c]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Latency probe stages
  // ===========================================================================

  // Cycle of the first event of each stage after the probed packet was accepted, with
  // empty queues, so that the latency figure can be split by stage
  localparam int Stamps = 7;

  string             stamp_name [Stamps];
  int                stamp_cycle[Stamps];
  bit                stamp_seen [Stamps];
  logic [Stamps-1:0] stamp_event;

  initial begin
    stamp_name = '{
        "front_hiz_desc",
        "hiz_cache_desc",
        "cache_split_head",
        "split_store_read",
        "split_early",
        "early_order_result",
        "shd_issue"
    };
    stamp_seen = '{default: 0};
  end

  assign stamp_event = {
    shd_issue_valid,
    |early_order_result_valid && order_early_result_ready,
    split_early_valid && early_split_ready,
    split_front_store_rd_valid,
    |cache_split_head_valid,
    hiz_cache_desc_valid && cache_hiz_desc_ready,
    front_hiz_desc_valid && hiz_front_desc_ready
  };

  always @(posedge clk) begin
    if (!wz_tb_pkg::probe_armed || !wz_tb_pkg::probe_accepted) begin
      stamp_seen = '{default: 0};
    end else begin
      for (int s = 0; s < Stamps; s++) begin
        if (stamp_event[s] && !stamp_seen[s]) begin
          stamp_seen[s]  = 1'b1;
          stamp_cycle[s] = int'(wz_tb_pkg::cycle - wz_tb_pkg::probe_accept_cycle);
        end
      end
    end
  end

  function automatic string stamp_report();
    string text;
    text = "";
    for (int s = 0; s < Stamps; s++) begin
      text = {text, $sformatf(" %s %0s", stamp_name[s], stamp_seen[s] ? $sformatf("%0d", stamp_cycle[s]) : "-")};
    end
    return text;
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic real percent(input longint unsigned part, input longint unsigned whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  final begin
    int w;
    w = (cycles[1] != 0) ? 1 : 0;
    $display("PROBE window %s cycles %0d", (w == 1) ? "measured" : "scene", cycles[w]);
    for (int b = 0; b < Boundaries; b++) begin
      $display("PROBE boundary %-20s stall %6.2f%% idle %6.2f%%", boundary_name[b], percent(
               stall_cycles[w][b], cycles[w]), percent(idle_cycles[w][b], cycles[w]));
    end
    $display("PROBE axi reads_outstanding %0.2f write_responses_outstanding %0.2f",
             (cycles[w] == 0) ? 0.0 : real'(reads_sum[w]) / real'(cycles[w]),
             (cycles[w] == 0) ? 0.0 : real'(writes_sum[w]) / real'(cycles[w]));
    $display("PROBE axi busy ar %6.2f%% r %6.2f%% aw %6.2f%% w %6.2f%% b %6.2f%%", percent(
             channel_busy[w][0], cycles[w]), percent(channel_busy[w][1], cycles[w]), percent(
             channel_busy[w][2], cycles[w]), percent(channel_busy[w][3], cycles[w]), percent(
             channel_busy[w][4], cycles[w]));
    $display("PROBE axi beats r %0d w %0d", channel_busy[w][1], channel_busy[w][3]);
  end

endmodule

// =============================================================================
// Depth cache bank use
// =============================================================================

// Line accesses granted per client and RAM cycles per bank, over the same window
module wz_tb_bank_probe
  import wz_pkg::*;
  import wz_dc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [REQUESTERS-1:0] arb_req_grant,
    input logic [  DC_BANKS-1:0] banks_chk_ram_read,
    input logic [  DC_BANKS-1:0] banks_chk_ram_write,
    input logic [  DC_BANKS-1:0] arb_chk_queue_full
);

  // Index 0 counts every cycle out of reset, index 1 the measured window
  string           client_name[REQUESTERS];
  longint unsigned grants     [2][REQUESTERS];
  longint unsigned cycles     [2];
  longint unsigned ram_reads  [2];
  longint unsigned ram_writes [2];
  longint unsigned queue_full [2];

  initial begin
    client_name = '{"late_wr0", "late_wr1", "late_rd0", "late_rd1", "scrub", "early_wr0", "early_wr1",
                    "early_rd0", "early_rd1", "fill", "evict", "fill1", "evict1"};
    grants      = '{default: '{default: 0}};
    cycles      = '{default: 0};
    ram_reads   = '{default: 0};
    ram_writes  = '{default: 0};
    queue_full  = '{default: 0};
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < 2; w++) begin
        if (w == 0 || (wz_tb_pkg::measuring && wz_tb_pkg::measure_started)) begin
          cycles[w]++;
          for (int r = 0; r < REQUESTERS; r++) begin
            grants[w][r] += longint'(arb_req_grant[r]);
          end
          ram_reads[w] += longint'($countones(banks_chk_ram_read));
          ram_writes[w] += longint'($countones(banks_chk_ram_write));
          queue_full[w] += longint'($countones(arb_chk_queue_full));
        end
      end
    end
  end

  function automatic real per(input longint unsigned part, input longint unsigned whole);
    return (whole == 0) ? 0.0 : real'(part) / real'(whole);
  endfunction

  final begin
    int w;
    w = (cycles[1] != 0) ? 1 : 0;
    for (int r = 0; r < REQUESTERS; r++) begin
      $display("PROBE bank client %-10s lines per clock %0.3f", client_name[r], per(grants[w][r], cycles[w]));
    end
    $display("PROBE bank occupancy reads %0.2f%% writes %0.2f%% queue_full %0.2f%%",
             100.0 * per(ram_reads[w], cycles[w] * DC_BANKS), 100.0 * per(ram_writes[w], cycles[w] * DC_BANKS),
             100.0 * per(queue_full[w], cycles[w] * DC_BANKS));
  end

endmodule

bind wz_depth_cache wz_tb_bank_probe u_bank_probe (.*);

// =============================================================================
// Miss-queue gaps
// =============================================================================

// A miss packet that finishes while the next miss packet already has its tile resident
// starts a back-to-back pair. Each cycle until that packet gives its first quad in which
// the split offers no quad at all is a gap cycle. Cycles in which any resident miss
// packet waits and the split offers nothing are counted as well, over the same window.
module wz_tb_miss_probe (
    input logic clk,
    input logic rst_n,
    input logic miss_waiting,
    input logic miss_next_ready,
    input logic split_offering,
    input logic miss_offering,
    input logic miss_done
);

  longint unsigned idle        [2];
  longint unsigned packets     [2];
  longint unsigned back_to_back[2];
  longint unsigned gaps        [2];
  bit              pair_open;

  initial begin
    idle         = '{default: 0};
    packets      = '{default: 0};
    back_to_back = '{default: 0};
    gaps         = '{default: 0};
    pair_open    = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_open = 1'b0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        if (w == 0 || (wz_tb_pkg::measuring && wz_tb_pkg::measure_started)) begin
          idle[w] += longint'(miss_waiting && !split_offering);
          packets[w] += longint'(miss_done);
          gaps[w] += longint'(pair_open && !miss_done && !split_offering);
          back_to_back[w] += longint'(miss_done && miss_next_ready);
        end
      end
      if (miss_done) begin
        pair_open = miss_next_ready;
      end else if (miss_offering) begin
        pair_open = 1'b0;
      end
    end
  end

  final begin
    int w;
    w = (packets[1] != 0) ? 1 : 0;
    $display("PROBE miss_queue packets %0d idle_cycles %0d back_to_back %0d gap_cycles %0d", packets[w], idle[w],
             back_to_back[w], gaps[w]);
  end

endmodule

// =============================================================================
// Codec occupancy
// =============================================================================

// Busy share of one codec direction and its beats per clock in and out, over the same window
module wz_tb_codec_probe #(
    parameter string NAME = "codec"
) (
    input logic clk,
    input logic rst_n,
    input logic in_fire,
    input logic out_fire,
    input logic idle
);

  // Index 0 counts every cycle out of reset, index 1 the measured window
  longint unsigned cycles     [2];
  longint unsigned busy_cycles[2];
  longint unsigned beats_in   [2];
  longint unsigned beats_out  [2];

  initial begin
    cycles      = '{default: 0};
    busy_cycles = '{default: 0};
    beats_in    = '{default: 0};
    beats_out   = '{default: 0};
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < 2; w++) begin
        if (w == 0 || (wz_tb_pkg::measuring && wz_tb_pkg::measure_started)) begin
          cycles[w]++;
          busy_cycles[w] += longint'(!idle);
          beats_in[w] += longint'(in_fire);
          beats_out[w] += longint'(out_fire);
        end
      end
    end
  end

  function automatic real per(input longint unsigned part, input longint unsigned whole);
    return (whole == 0) ? 0.0 : real'(part) / real'(whole);
  endfunction

  final begin
    int w;
    w = (cycles[1] != 0) ? 1 : 0;
    $display("PROBE codec %s busy %0.2f%% in %0.3f out %0.3f per clock", NAME, 100.0 * per(busy_cycles[w], cycles[w]),
             per(beats_in[w], cycles[w]), per(beats_out[w], cycles[w]));
  end

endmodule

bind wz_quad_split wz_tb_miss_probe u_miss_probe (
    .clk            (clk),
    .rst_n          (rst_n),
    .miss_waiting   (cache_split_head_valid[1] || front_valid[1]),
    .miss_next_ready(cache_split_head_valid[1] || ctx_valid_q[1][2'(ctx_front_q[1]+1'b1)]),
    .split_offering (select_valid),
    .miss_offering  (select_valid && select_queue),
    .miss_done      (advance[1])
);

bind wz_codec_dec wz_tb_codec_probe #(
    .NAME("decoder")
) u_codec_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_fire (cache_codec_dec_valid && cache_codec_dec_ready),
    .out_fire(codec_cache_dec_valid && codec_cache_dec_ready),
    .idle    (codec_dec_idle)
);

bind wz_codec_enc wz_tb_codec_probe #(
    .NAME("encoder")
) u_codec_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_fire (cache_codec_enc_valid && cache_codec_enc_ready),
    .out_fire(codec_cache_enc_valid && codec_cache_enc_ready),
    .idle    (codec_enc_idle)
);

// =============================================================================
// Internal cover points
// =============================================================================

bind wz_dc_tags wz_tb_cover #(
    .NAME("dc_miss")
) u_cover_miss (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (tags_miss_alloc_valid)
);

bind wz_dc_tag_victim wz_tb_cover #(
    .NAME("dc_evict")
) u_cover_evict (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (need_evict_q && !flush_q && !inval_q && (pick_wb || pick_drop))
);

// A fast clear waits for a late update's pin on a tile of its rectangle
bind wz_dc_tag_victim wz_tb_cover #(
    .NAME("clear_pin_wait")
) u_cover_clear_pin_wait (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (clear_q && |(clear_left & ent_busy))
);

bind wz_order_ring wz_tb_cover #(
    .NAME("ring_full")
) u_cover_ring_full (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (cache_order_alloc_valid && (occupancy > (RingW + 1)'(RingEntries - MaxAlloc)))
);

bind wz_hazard_table wz_tb_cover #(
    .NAME("late_slots_full")
) u_cover_slots_full (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (|(split_order_hz_valid & ~req_in_window))
);

bind wz_top wz_tb_cover #(
    .NAME("late_quad")
) u_cover_late_quad (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (|order_late_req_valid && late_order_req_ready)
);

bind wz_top wz_tb_cover #(
    .NAME("early_lock_pair")
) u_cover_early_lock_pair (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  ((early_cache_rd_valid[0] && cache_early_rd_ready[0] && early_cache_rd_req[0].pair)
           || (early_cache_rd_valid[1] && cache_early_rd_ready[1] && early_cache_rd_req[1].pair))
);

// A late read finds its line locked by the early test
bind wz_top wz_tb_cover #(
    .NAME("early_yield")
) u_cover_early_yield (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (|cache_early_yield_valid)
);

bind wz_top wz_tb_cover #(
    .NAME("late_lock_pair")
) u_cover_late_lock_pair (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  ((late_cache_rd_valid[0] && cache_late_rd_ready[0] && late_cache_rd_req[0].pair)
           || (late_cache_rd_valid[1] && cache_late_rd_ready[1] && late_cache_rd_req[1].pair))
);

// A full write queue still takes reads without a lock, and the two tile movers use both ports
bind wz_dc_bank_arb wz_tb_cover #(
    .NAME("queue_full_read")
) u_cover_queue_full_read (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (|(queue_full & rd_busy))
);

bind wz_dc_bank_arb wz_tb_cover #(
    .NAME("evict_read_pair")
) u_cover_evict_read_pair (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (arb_req_grant[REQ_EVICT1])
);

bind wz_dc_miss wz_tb_cover #(
    .NAME("fill_direct_pair")
) u_cover_fill_direct_pair (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (out_grant && out_line.pair)
);
