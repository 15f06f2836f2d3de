// =============================================================================
// wz_mem_if_tb.sv : Memory interface testbench with AXI memory model
// =============================================================================

// Testbench arithmetic mixes port fields with 64-bit integers
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Monitors update the testbench models in place at the clock edge
/* verilator lint_off BLKSEQ */
// Surface and request structs are only partly used by the reference functions
/* verilator lint_off UNUSEDSIGNAL */

module wz_mem_if_tb;
  import wz_pkg::*;

  localparam int unsigned Clients = 3;
  localparam int unsigned TrafficCycles = 12000;
  localparam int unsigned Resets = 3;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned FaultLatencyMax = 56;
  localparam int unsigned ErrorPercent = 4;

  typedef bit [255:0] beat_t;
  typedef longint unsigned addr_t;

  // ===========================================================================
  // DUT ports
  // ===========================================================================

  logic                           clk;
  /* verilator lint_off SYNCASYNCNET */  // the bound checker samples the reset in disable iff
  logic                           rst_n;
  /* verilator lint_on SYNCASYNCNET */
  wz_surface_t   [  SURFACES-1:0] surf;

  logic          [   Clients-1:0] rd_valid;
  logic          [   Clients-1:0] rd_ready;
  wz_mem_req_t   [   Clients-1:0] rd_req;
  logic          [   Clients-1:0] rdata_valid;
  wz_mem_rdata_t [   Clients-1:0] rdata;
  logic          [   Clients-1:0] wr_valid;
  logic          [   Clients-1:0] wr_ready;
  wz_mem_req_t   [   Clients-1:0] wr_req;
  logic          [   Clients-1:0] wdata_valid;
  logic          [   Clients-1:0] wdata_ready;
  wz_mem_wdata_t [   Clients-1:0] wdata;
  logic          [   Clients-1:0] wresp_valid;
  wz_mem_wresp_t [   Clients-1:0] wresp;

  logic          [  AXI_ID_W-1:0] awid;
  logic          [    ADDR_W-1:0] awaddr;
  logic          [ AXI_LEN_W-1:0] awlen;
  logic          [           2:0] awsize;
  logic          [           1:0] awburst;
  logic                           awlock;
  logic          [           3:0] awcache;
  logic          [           2:0] awprot;
  logic          [           3:0] awqos;
  logic                           awvalid;
  logic                           awready;
  logic          [AXI_DATA_W-1:0] wdata_axi;
  logic          [AXI_STRB_W-1:0] wstrb;
  logic                           wlast;
  logic                           wvalid;
  logic                           wready;
  logic          [  AXI_ID_W-1:0] bid;
  logic          [           1:0] bresp;
  logic                           bvalid;
  logic                           bready;
  logic          [  AXI_ID_W-1:0] arid;
  logic          [    ADDR_W-1:0] araddr;
  logic          [ AXI_LEN_W-1:0] arlen;
  logic          [           2:0] arsize;
  logic          [           1:0] arburst;
  logic                           arlock;
  logic          [           3:0] arcache;
  logic          [           2:0] arprot;
  logic          [           3:0] arqos;
  logic                           arvalid;
  logic                           arready;
  logic          [  AXI_ID_W-1:0] rid;
  logic          [AXI_DATA_W-1:0] rdata_axi;
  logic          [           1:0] rresp;
  logic                           rlast;
  logic                           rvalid;
  logic                           rready;
  logic                           fault_valid;
  logic                           fault_ready;
  wz_fault_rec_t                  fault;
  logic          [           7:0] bytes_read;
  logic          [           7:0] bytes_written;
  logic                           ecc_corrected;
  logic          [1:0][CORRECTED_W-1:0] req_corrected;
  logic                           idle;

  // Reset-done flag, as the top level's reset synchronizer gives it
  logic reset_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done <= 1'b0;
    end else begin
      reset_done <= 1'b1;
    end
  end

  wz_mem_if u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reset_done            (reset_done),
      .front_all_surface     (surf),
      .cache_mem_rd_valid    (rd_valid[0]),
      .mem_cache_rd_ready    (rd_ready[0]),
      .cache_mem_rd_req      (rd_req[0]),
      .mem_cache_rdata_valid (rdata_valid[0]),
      .mem_cache_rdata       (rdata[0]),
      .cache_mem_wr_valid    (wr_valid[0]),
      .mem_cache_wr_ready    (wr_ready[0]),
      .cache_mem_wr_req      (wr_req[0]),
      .cache_mem_wdata_valid (wdata_valid[0]),
      .mem_cache_wdata_ready (wdata_ready[0]),
      .cache_mem_wdata       (wdata[0]),
      .mem_cache_wresp_valid (wresp_valid[0]),
      .mem_cache_wresp       (wresp[0]),
      .ttab_mem_rd_valid     (rd_valid[1]),
      .mem_ttab_rd_ready     (rd_ready[1]),
      .ttab_mem_rd_req       (rd_req[1]),
      .mem_ttab_rdata_valid  (rdata_valid[1]),
      .mem_ttab_rdata        (rdata[1]),
      .ttab_mem_wr_valid     (wr_valid[1]),
      .mem_ttab_wr_ready     (wr_ready[1]),
      .ttab_mem_wr_req       (wr_req[1]),
      .ttab_mem_wdata_valid  (wdata_valid[1]),
      .mem_ttab_wdata_ready  (wdata_ready[1]),
      .ttab_mem_wdata        (wdata[1]),
      .mem_ttab_wresp_valid  (wresp_valid[1]),
      .mem_ttab_wresp        (wresp[1]),
      .hiz_mem_rd_valid      (rd_valid[2]),
      .mem_hiz_rd_ready      (rd_ready[2]),
      .hiz_mem_rd_req        (rd_req[2]),
      .mem_hiz_rdata_valid   (rdata_valid[2]),
      .mem_hiz_rdata         (rdata[2]),
      .hiz_mem_wr_valid      (wr_valid[2]),
      .mem_hiz_wr_ready      (wr_ready[2]),
      .hiz_mem_wr_req        (wr_req[2]),
      .hiz_mem_wdata_valid   (wdata_valid[2]),
      .mem_hiz_wdata_ready   (wdata_ready[2]),
      .hiz_mem_wdata         (wdata[2]),
      .mem_hiz_wresp_valid   (wresp_valid[2]),
      .mem_hiz_wresp         (wresp[2]),
      .m_axi_awid            (awid),
      .m_axi_awaddr          (awaddr),
      .m_axi_awlen           (awlen),
      .m_axi_awsize          (awsize),
      .m_axi_awburst         (awburst),
      .m_axi_awlock          (awlock),
      .m_axi_awcache         (awcache),
      .m_axi_awprot          (awprot),
      .m_axi_awqos           (awqos),
      .m_axi_awvalid         (awvalid),
      .m_axi_awready         (awready),
      .m_axi_wdata           (wdata_axi),
      .m_axi_wstrb           (wstrb),
      .m_axi_wlast           (wlast),
      .m_axi_wvalid          (wvalid),
      .m_axi_wready          (wready),
      .m_axi_bid             (bid),
      .m_axi_bresp           (bresp),
      .m_axi_bvalid          (bvalid),
      .m_axi_bready          (bready),
      .m_axi_arid            (arid),
      .m_axi_araddr          (araddr),
      .m_axi_arlen           (arlen),
      .m_axi_arsize          (arsize),
      .m_axi_arburst         (arburst),
      .m_axi_arlock          (arlock),
      .m_axi_arcache         (arcache),
      .m_axi_arprot          (arprot),
      .m_axi_arqos           (arqos),
      .m_axi_arvalid         (arvalid),
      .m_axi_arready         (arready),
      .m_axi_rid             (rid),
      .m_axi_rdata           (rdata_axi),
      .m_axi_rresp           (rresp),
      .m_axi_rlast           (rlast),
      .m_axi_rvalid          (rvalid),
      .m_axi_rready          (rready),
      .mem_ctrl_fault_valid  (fault_valid),
      .ctrl_mem_fault_ready  (fault_ready),
      .mem_ctrl_fault        (fault),
      .mem_ctrl_bytes_read   (bytes_read),
      .mem_ctrl_bytes_written(bytes_written),
      .mem_ctrl_ecc_corrected(ecc_corrected),
      .mem_ctrl_req_corrected(req_corrected),
      .mem_ctrl_idle         (idle)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  bit          generate_on;

  // Request as the testbench expects it on the bus
  typedef struct {
    wz_mem_req_t req;
    int unsigned client;
    addr_t       start;
    bit          half;
    bit          line;
    int unsigned beats;
    int unsigned bus_beats;
    int unsigned bursts;
    int unsigned bursts_done;
    int unsigned received;
    bit          error;
    bit          merged_into;
    int unsigned merge_host;
    addr_t       range_lo;
    addr_t       range_hi;
  } request_t;

  typedef struct {
    int unsigned id;
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
    int unsigned error_from;
    bit [1:0]    resp;
    int unsigned due;
    bit          logged;
  } burst_t;

  typedef struct {
    wz_fault_cause_e cause;
    addr_t           addr;
    int unsigned     surface;
    int unsigned     tile_x;
    int unsigned     tile_y;
    int unsigned     time_seen;
  } fault_t;

  typedef struct {
    int unsigned id;
    bit          error;
    int unsigned due;
  } bresp_t;

  request_t               rd_expect          [     64] [$];
  request_t               wr_expect          [     64];
  bit                     wr_active          [     64];
  burst_t                 r_bursts           [     64] [$];
  beat_t                  r_sent_data        [     64] [$];
  bit                     r_sent_error       [     64] [$];
  burst_t                 aw_queue           [      $];
  bresp_t                 b_pending          [      $];
  fault_t                 faults_expected    [      $];
  addr_t                  busy_lo            [      $];
  addr_t                  busy_hi            [      $];
  beat_t                  memory             [ addr_t];
  request_t               rd_queue           [Clients] [$];
  request_t               wr_queue           [Clients] [$];
  beat_t                  wq_data            [Clients] [$];
  beat_t                  wr_data            [     64] [$];
  beat_t                  wbeat_data         [Clients] [$];
  bit              [31:0] wbeat_strb         [Clients] [$];
  bit                     wbeat_last         [Clients] [$];
  int unsigned            merged_beats;
  int unsigned            read_beats;
  int unsigned            write_beats;
  longint unsigned        bytes_read_seen;
  longint unsigned        bytes_written_seen;
  longint unsigned        bytes_read_dut;
  longint unsigned        bytes_written_dut;
  int unsigned            faults_seen;

  // Write-buffer injection
  int unsigned            inject_double_left [     64];
  int unsigned            inject_single_count;
  int unsigned            inject_double_count;
  int unsigned            inject_double_seen;
  int unsigned            corrected_seen;
  bit                     inject_on;
  bit                     inject_wait_pop;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // ===========================================================================
  // Reference address model
  // ===========================================================================

  function automatic addr_t tile_index(input int unsigned x, input int unsigned y, input int unsigned lx,
                                       input int unsigned ly);
    int unsigned n;
    addr_t index;
    n = (lx < ly) ? lx : ly;
    index = 0;
    for (int unsigned i = 0; i < n; i++) begin
      index |= addr_t'((x >> i) & 1) << (2 * i);
      index |= addr_t'((y >> i) & 1) << (2 * i + 1);
    end
    if (lx > ly) begin
      index |= addr_t'(x >> n) << (2 * n);
    end else begin
      index |= addr_t'(y >> n) << (2 * n);
    end
    return index;
  endfunction

  function automatic int unsigned object_beats(input wz_mem_obj_e obj, input int unsigned surface);
    int unsigned samples;
    int unsigned bytes;
    samples = 1 << surf[surface].samples_log2;
    bytes   = (surf[surface].format == FMT_D16) ? 2 : 4;
    case (obj)
      OBJ_DEPTH:   return 64 * samples * bytes / 32;
      OBJ_STENCIL: return 64 * samples / 32;
      default:     return 1;
    endcase
  endfunction

  // Byte address of the object's first requested byte
  function automatic addr_t object_addr(input wz_mem_req_t req);
    wz_surface_t s;
    addr_t index;
    s = surf[req.surface];
    index = tile_index(req.tile_x, req.tile_y, s.tiles_x_log2, s.tiles_y_log2);
    case (req.obj)
      OBJ_DEPTH:
      return s.depth_base + index * object_beats(OBJ_DEPTH, req.surface) * 32 + req.first_beat * 32;
      OBJ_STENCIL:
      return s.stencil_base + index * object_beats(OBJ_STENCIL, req.surface) * 32 + req.first_beat * 32;
      OBJ_HIZ: return ((s.hiz_base + index * 4) & ~addr_t'(31)) + req.first_beat * 32;
      default: return s.tstate_base + (index / 64) * 16;
    endcase
  endfunction

  // Memory contents that were never written follow the address
  function automatic beat_t memory_read(input addr_t addr);
    beat_t value;
    if (memory.exists(addr)) begin
      return memory[addr];
    end
    for (int i = 0; i < 8; i++) begin
      value[i*32+:32] = 32'(addr * 32'h9E37_79B9 + i * 32'h85EB_CA6B) ^ 32'(addr >> 20);
    end
    return value;
  endfunction

  function automatic bit range_free(input addr_t lo, input addr_t hi);
    for (int i = 0; i < busy_lo.size(); i++) begin
      if (lo < busy_hi[i] && busy_lo[i] < hi) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void range_release(input addr_t lo, input addr_t hi);
    for (int i = 0; i < busy_lo.size(); i++) begin
      if (busy_lo[i] == lo && busy_hi[i] == hi) begin
        busy_lo.delete(i);
        busy_hi.delete(i);
        return;
      end
    end
  endfunction

  // ===========================================================================
  // Surfaces and request generation
  // ===========================================================================

  task automatic random_surfaces();
    for (int s = 0; s < SURFACES; s++) begin
      surf[s]              = '0;
      surf[s].depth_base   = ADDR_W'({$urandom_range(32'h07FF_FFFF), 12'h000});
      surf[s].stencil_base = ADDR_W'({$urandom_range(32'h07FF_FFFF), 12'h000});
      surf[s].hiz_base     = ADDR_W'({$urandom_range(32'h07FF_FFFF), 12'h000});
      surf[s].tstate_base  = ADDR_W'({$urandom_range(32'h07FF_FFFF), 12'h000});
      surf[s].format       = wz_format_e'($urandom_range(2));
      surf[s].samples_log2 = 2'($urandom_range(3));
      surf[s].tiles_x_log2 = 4'($urandom_range(12));
      surf[s].tiles_y_log2 = 4'($urandom_range(12));
    end
  endtask

  function automatic request_t blank_request();
    request_t r;
    r.req = '0;
    r.client = 0;
    r.start = 0;
    r.half = 0;
    r.line = 0;
    r.beats = 0;
    r.bus_beats = 0;
    r.bursts = 0;
    r.bursts_done = 0;
    r.received = 0;
    r.error = 0;
    r.merged_into = 0;
    r.merge_host = 0;
    r.range_lo = 0;
    r.range_hi = 0;
    return r;
  endfunction

  function automatic beat_t random_beat();
    beat_t d;
    for (int i = 0; i < 8; i++) d[i*32+:32] = $urandom();
    return d;
  endfunction

  function automatic request_t make_request(input int unsigned client);
    request_t r;
    wz_surface_t s;
    int unsigned total;
    r = blank_request();
    r.client = client;
    r.req.surface = SURF_IDX_W'($urandom_range(SURFACES - 1));
    s = surf[r.req.surface];
    r.req.tile_x = TILE_COORD_W'($urandom_range((1 << s.tiles_x_log2) - 1));
    r.req.tile_y = TILE_COORD_W'($urandom_range((1 << s.tiles_y_log2) - 1));
    case (client)
      0: begin
        r.req.id  = AXI_ID_W'($urandom_range(31));
        r.req.obj = ($urandom_range(3) == 0) ? OBJ_STENCIL : OBJ_DEPTH;
      end
      1: begin
        r.req.id  = AXI_ID_W'(32 + $urandom_range(15));
        r.req.obj = OBJ_TSTATE;
      end
      default: begin
        r.req.id  = AXI_ID_W'(48 + $urandom_range(15));
        r.req.obj = OBJ_HIZ;
      end
    endcase
    total = object_beats(r.req.obj, r.req.surface);
    if (r.req.obj == OBJ_TSTATE || r.req.obj == OBJ_HIZ) begin
      r.req.first_beat = '0;
      r.req.beats = 7'd1;
    end else if ($urandom_range(3) == 0) begin
      r.req.first_beat = MEM_BEAT_IDX_W'($urandom_range(total - 1));
      r.req.beats = 7'($urandom_range(1, total - r.req.first_beat));
    end else begin
      r.req.first_beat = '0;
      r.req.beats = 7'(total);
    end
    r.beats = r.req.beats;
    r.line = (r.req.obj == OBJ_TSTATE);
    r.range_lo = object_addr(r.req);
    r.range_hi = r.range_lo + (r.line ? 16 : 32 * r.beats);
    r.start = r.range_lo & ~addr_t'(31);
    r.half = r.line && r.range_lo[4];
    return r;
  endfunction

  // The other line of a tile-state beat, written right after its neighbour
  function automatic request_t pair_line(input request_t first);
    request_t r;
    wz_surface_t s;
    addr_t index;
    r = first;
    r.req.id = AXI_ID_W'(32 + ((first.req.id - 32 + 1 + $urandom_range(14)) % 16));
    s = surf[r.req.surface];
    index = tile_index(r.req.tile_x, r.req.tile_y, s.tiles_x_log2, s.tiles_y_log2) ^ 64;
    // Find a tile in the neighbouring 64-tile block by search over coordinates
    for (int unsigned t = 0; t < 4096; t++) begin
      int unsigned x;
      int unsigned y;
      x = $urandom_range((1 << s.tiles_x_log2) - 1);
      y = $urandom_range((1 << s.tiles_y_log2) - 1);
      if ((tile_index(x, y, s.tiles_x_log2, s.tiles_y_log2) >> 6) == (index >> 6)) begin
        r.req.tile_x = TILE_COORD_W'(x);
        r.req.tile_y = TILE_COORD_W'(y);
        r.range_lo = object_addr(r.req);
        r.range_hi = r.range_lo + 16;
        r.start = r.range_lo & ~addr_t'(31);
        r.half = r.range_lo[4];
        return r;
      end
    end
    r.beats = 0;
    return r;
  endfunction

  // ===========================================================================
  // Client drivers
  // ===========================================================================

  task automatic client_cycle(input int unsigned c);
    // Requests
    if (rst_n && generate_on && rd_queue[c].size() < 2 && $urandom_range(99) < 20) begin
      request_t r;
      r = make_request(c);
      if (range_free(r.range_lo, r.range_hi)) begin
        busy_lo.push_back(r.range_lo);
        busy_hi.push_back(r.range_hi);
        rd_queue[c].push_back(r);
      end
    end
    if (rst_n && generate_on && wr_queue[c].size() < 2 && $urandom_range(99) < 15) begin
      request_t r;
      request_t p;
      r = make_request(c);
      if (range_free(r.range_lo, r.range_hi)) begin
        busy_lo.push_back(r.range_lo);
        busy_hi.push_back(r.range_hi);
        wr_queue[c].push_back(r);
        for (int k = 0; k < r.beats; k++) wq_data[c].push_back(random_beat());
        if (c == 1 && surf[r.req.surface].tiles_x_log2 + surf[r.req.surface].tiles_y_log2 >= 7 &&
            $urandom_range(
                1
            ) == 1) begin
          p = pair_line(r);
          if (p.beats != 0 && range_free(p.range_lo, p.range_hi)) begin
            busy_lo.push_back(p.range_lo);
            busy_hi.push_back(p.range_hi);
            wr_queue[c].push_back(p);
            wq_data[c].push_back(random_beat());
          end
        end
      end
    end
    rd_valid[c] = rst_n && rd_queue[c].size() != 0;
    rd_req[c] = (rd_queue[c].size() != 0) ? rd_queue[c][0].req : '0;
    wr_valid[c] = rst_n && wr_queue[c].size() != 0;
    wr_req[c] = (wr_queue[c].size() != 0) ? wr_queue[c][0].req : '0;

    // Write data, in request order, with gaps
    wdata_valid[c] = rst_n && wbeat_data[c].size() != 0 && $urandom_range(99) < 80;
    if (wbeat_data[c].size() != 0) begin
      wdata[c].data = wbeat_data[c][0];
      wdata[c].strb = wbeat_strb[c][0];
      wdata[c].last = wbeat_last[c][0];
    end else begin
      wdata[c] = '0;
    end
  endtask

  // ===========================================================================
  // AXI memory model
  // ===========================================================================

  bit          r_hold;
  bit          b_hold;
  int unsigned r_hold_id;
  int unsigned b_hold_index;

  task automatic memory_cycle();
    arready = rst_n && ($urandom_range(99) < 70);
    awready = rst_n && ($urandom_range(99) < 70);
    wready  = rst_n && (aw_queue.size() != 0) && ($urandom_range(99) < 75);

    // Read data: any ID whose head burst is due, interleaved at random
    if (!r_hold) begin
      int unsigned candidates[$];
      for (int id = 0; id < 64; id++) begin
        if (r_bursts[id].size() != 0 && r_bursts[id][0].due <= cycle) candidates.push_back(id);
      end
      rvalid = 1'b0;
      if (rst_n && candidates.size() != 0 && $urandom_range(99) < 85) begin
        burst_t b;
        r_hold_id = candidates[$urandom_range(candidates.size()-1)];
        b         = r_bursts[r_hold_id][0];
        rvalid    = 1'b1;
        rid       = AXI_ID_W'(r_hold_id);
        rdata_axi = memory_read(b.addr + 32 * b.beat);
        rresp     = (b.beat >= b.error_from) ? b.resp : AXI_RESP_OKAY;
        rlast     = (b.beat == b.len);
        r_hold    = 1'b1;
      end
    end

    // Write responses
    if (!b_hold) begin
      int unsigned candidates[$];
      for (int i = 0; i < b_pending.size(); i++) begin
        if (b_pending[i].due <= cycle) candidates.push_back(i);
      end
      bvalid = 1'b0;
      if (rst_n && candidates.size() != 0 && $urandom_range(99) < 85) begin
        b_hold_index = candidates[$urandom_range(candidates.size()-1)];
        bvalid = 1'b1;
        bid = AXI_ID_W'(b_pending[b_hold_index].id);
        bresp = b_pending[b_hold_index].error ? (($urandom_range(1) == 1) ? AXI_RESP_DECERR : AXI_RESP_SLVERR)
            : (($urandom_range(9) == 0) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY);
        b_hold = 1'b1;
      end
    end
    fault_ready = ($urandom_range(99) < 80);
  endtask

  // ===========================================================================
  // Monitors at the clock edge
  // ===========================================================================

  function automatic int find_read(input int unsigned id, input bit for_bus);
    for (int i = 0; i < rd_expect[id].size(); i++) begin
      if (for_bus ? (rd_expect[id][i].bus_beats < rd_expect[id][i].beats) :
                    (rd_expect[id][i].received < rd_expect[id][i].beats)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic void expect_fault(input bit [1:0] resp, input addr_t addr, input wz_mem_req_t req);
    fault_t f;
    f.cause = (resp == AXI_RESP_DECERR) ? FAULT_AXI_DECERR : FAULT_AXI_SLVERR;
    f.addr = addr;
    f.surface = req.surface;
    f.tile_x = req.tile_x;
    f.tile_y = req.tile_y;
    f.time_seen = cycle;
    faults_expected.push_back(f);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
    end

    if (rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        // Write responses
        if (wresp_valid[c]) begin
          int unsigned id;
          request_t r;
          id = wresp[c].id;
          check(wr_active[id], $sformatf("write response for idle id %0d", id));
          r = wr_expect[id];
          check(client_of_id(id) == c, $sformatf("write response of id %0d to client %0d", id, c));
          check(r.bus_beats == r.beats || r.merged_into, $sformatf("id %0d answered before all beats", id));
          check(r.merged_into || r.bursts_done == r.bursts, $sformatf(
                "id %0d answered before all responses", id));
          check(wresp[c].error == r.error, $sformatf(
                "id %0d write error flag %b expected %b", id, wresp[c].error, r.error));
          wr_active[id] = 1'b0;
          range_release(r.range_lo, r.range_hi);
        end

        // Accepted requests
        if (rd_valid[c] && rd_ready[c]) begin
          request_t r;
          r = rd_queue[c].pop_front();
          rd_expect[r.req.id].push_back(r);
        end
        if (wr_valid[c] && wr_ready[c]) begin
          request_t r;
          r = wr_queue[c].pop_front();
          check(!wr_active[r.req.id], $sformatf("write id %0d accepted twice", r.req.id));
          wr_expect[r.req.id] = r;
          wr_active[r.req.id] = 1'b1;
          wr_data[r.req.id].delete();
          for (int k = 0; k < r.beats; k++) begin
            beat_t d;
            d = wq_data[c].pop_front();
            wr_data[r.req.id].push_back(d);
            wbeat_data[c].push_back(d);
            wbeat_strb[c].push_back(r.line ? 32'h0000_FFFF : 32'hFFFF_FFFF);
            wbeat_last[c].push_back(k == r.beats - 1);
          end
        end
        if (wdata_valid[c] && wdata_ready[c]) begin
          void'(wbeat_data[c].pop_front());
          void'(wbeat_strb[c].pop_front());
          void'(wbeat_last[c].pop_front());
        end

        // Read data delivered to the client
        if (rdata_valid[c]) begin
          int i;
          int unsigned id;
          id = rdata[c].id;
          i  = find_read(id, 1'b0);
          check(i >= 0, $sformatf("read data for id %0d with nothing outstanding", id));
          check(r_sent_data[id].size() != 0, $sformatf("read data for id %0d not sent by memory", id));
          if (i >= 0 && r_sent_data[id].size() != 0) begin
            beat_t sent;
            bit sent_error;
            request_t r;
            r = rd_expect[id][i];
            sent = r_sent_data[id].pop_front();
            sent_error = r_sent_error[id].pop_front();
            if (r.half) sent = {sent[127:0], sent[255:128]};
            check(client_of_id(id) == c, $sformatf("read data of id %0d to client %0d", id, c));
            check(rdata[c].beat == MEM_BEAT_IDX_W'(r.req.first_beat + r.received), $sformatf(
                  "id %0d beat %0d expected %0d", id, rdata[c].beat, r.req.first_beat + r.received));
            check(rdata[c].data == sent, $sformatf("id %0d read data mismatch", id));
            check(rdata[c].error == sent_error, $sformatf("id %0d read error flag", id));
            rd_expect[id][i].received++;
            if (rd_expect[id][i].received == r.beats) begin
              range_release(r.range_lo, r.range_hi);
              rd_expect[id].delete(i);
            end
          end
        end

      end

      // AR
      if (arvalid && arready) begin
        int i;
        burst_t b;
        i = find_read(arid, 1'b1);
        check(
            arsize == 3'b101 && arburst == 2'b01 && arcache == 4'b0011 && !arlock && arprot == 0 && arqos == 0,
            "AR attributes");
        check(i >= 0, $sformatf("AR for id %0d with no request", arid));
        if (i >= 0) begin
          request_t r;
          r = rd_expect[arid][i];
          check(araddr == ADDR_W'(r.start + 32 * r.bus_beats), $sformatf(
                "AR id %0d address %h expected %h", arid, araddr, r.start + 32 * r.bus_beats));
          check(r.bus_beats + arlen + 1 <= r.beats, $sformatf("AR id %0d too long", arid));
          rd_expect[arid][i].bus_beats += arlen + 1;
          b.id = arid;
          b.addr = araddr;
          b.len = arlen;
          b.beat = 0;
          b.due = cycle + $urandom_range(4, 60);
          b.logged = 1'b0;
          b.resp = ($urandom_range(1) == 1) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
          b.error_from = ($urandom_range(99) < ErrorPercent) ? $urandom_range(arlen) : 99;
          r_bursts[arid].push_back(b);
          // Stash the request fields for the fault record
          r_req_of_burst[arid].push_back(r.req);
        end
      end

      // R
      if (rvalid && rready) begin
        burst_t b;
        b = r_bursts[rid][0];
        r_sent_data[rid].push_back(rdata_axi);
        r_sent_error[rid].push_back(rresp[1]);
        read_beats++;
        bytes_read_seen += 32;
        if (rresp[1] && !b.logged) begin
          expect_fault(rresp, b.addr, r_req_of_burst[rid][0]);
          r_bursts[rid][0].logged = 1'b1;
        end
        r_bursts[rid][0].beat++;
        if (b.beat == b.len) begin
          void'(r_bursts[rid].pop_front());
          void'(r_req_of_burst[rid].pop_front());
        end
        r_hold = 1'b0;
      end

      // AW
      if (awvalid && awready) begin
        burst_t b;
        check(wr_active[awid], $sformatf("AW for idle id %0d", awid));
        check(
            awsize == 3'b101 && awburst == 2'b01 && awcache == 4'b0011 && !awlock && awprot == 0 && awqos == 0,
            "AW attributes");
        if (wr_active[awid]) begin
          request_t r;
          r = wr_expect[awid];
          // The read counter serves as the AW cursor of a write
          check(awaddr == ADDR_W'(r.start + 32 * r.received), $sformatf(
                "AW id %0d address %h expected %h", awid, awaddr, r.start + 32 * r.received));
          check(r.received + awlen + 1 <= r.beats, $sformatf("AW id %0d too long", awid));
          wr_expect[awid].bursts++;
          wr_expect[awid].received += awlen + 1;
        end
        b.id = awid;
        b.addr = awaddr;
        b.len = awlen;
        b.beat = 0;
        b.error_from = ($urandom_range(99) < ErrorPercent) ? 0 : 99;
        aw_queue.push_back(b);
      end

      // W, in AW order
      if (wvalid && wready) begin
        burst_t b;
        request_t r;
        int unsigned k;
        b = aw_queue[0];
        r = wr_expect[b.id];
        k = (b.addr - r.start) / 32 + b.beat;
        check(wlast == (b.beat == b.len), $sformatf("W last wrong in burst of id %0d", b.id));
        write_beats++;
        bytes_written_seen += $countones(wstrb);
        if (wstrb == '0 && inject_double_left[b.id] != 0) begin
          inject_double_left[b.id]--;
          inject_double_seen++;
        end else if (r.line) begin
          beat_t expect_data;
          bit [31:0] expect_strb;
          expect_data = r.half ? {wr_data[b.id][0][127:0], 128'b0} : {128'b0, wr_data[b.id][0][127:0]};
          expect_strb = r.half ? 32'hFFFF_0000 : 32'h0000_FFFF;
          if (wstrb == 32'hFFFF_FFFF) begin
            int partner;
            partner = -1;
            for (int id = 32; id < 48; id++) begin
              if (wr_active[id] && id != b.id && wr_expect[id].line && wr_expect[id].start == r.start &&
                  wr_expect[id].half != r.half && wr_expect[id].bus_beats == 0 && !wr_expect[id].merged_into) begin
                partner = id;
              end
            end
            check(partner >= 0, $sformatf("merged beat of id %0d without a partner", b.id));
            if (partner >= 0) begin
              request_t p;
              p = wr_expect[partner];
              expect_data = r.half ? {wr_data[b.id][0][127:0], wr_data[partner][0][127:0]} :
                  {wr_data[partner][0][127:0], wr_data[b.id][0][127:0]};
              expect_strb = '1;
              wr_expect[partner].merged_into = 1'b1;
              wr_expect[partner].merge_host = b.id;
              merged_beats++;
            end
          end
          check(wstrb == expect_strb && wdata_axi == expect_data, $sformatf(
                "tile-state write data of id %0d", b.id));
        end else begin
          check(wstrb == 32'hFFFF_FFFF && wdata_axi == wr_data[b.id][k], $sformatf(
                "write data of id %0d beat %0d", b.id, k));
        end
        for (int i = 0; i < 32; i++) begin
          beat_t m;
          m = memory_read(b.addr + 32 * b.beat);
          if (wstrb[i]) m[i*8+:8] = wdata_axi[i*8+:8];
          memory[b.addr+32*b.beat] = m;
        end
        wr_expect[b.id].bus_beats++;
        aw_queue[0].beat++;
        if (b.beat == b.len) begin
          bresp_t p;
          p.id = b.id;
          p.error = (b.error_from == 0);
          p.due = cycle + $urandom_range(2, 40);
          b_pending.push_back(p);
          b_addr_of[b.id].push_back(b.addr);
          void'(aw_queue.pop_front());
        end
      end

      // B
      if (bvalid && bready) begin
        int unsigned id;
        addr_t baddr;
        id = b_pending[b_hold_index].id;
        b_pending.delete(b_hold_index);
        baddr = b_addr_of[id].pop_front();
        wr_expect[id].bursts_done++;
        if (bresp[1]) begin
          wr_expect[id].error = 1'b1;
          expect_fault(bresp, baddr, wr_expect[id].req);
          for (int p = 32; p < 48; p++) begin
            if (wr_active[p] && wr_expect[p].merged_into && wr_expect[p].merge_host == id) begin
              wr_expect[p].error = 1'b1;
            end
          end
        end
        b_hold = 1'b0;
      end

      // Fault records
      if (fault_valid && fault_ready) begin
        int match;
        match = -1;
        for (int i = 0; i < faults_expected.size(); i++) begin
          if (faults_expected[i].cause == fault.cause && ADDR_W'(faults_expected[i].addr) == fault.addr &&
              faults_expected[i].surface == fault.surface && faults_expected[i].tile_x == fault.tile_x &&
              faults_expected[i].tile_y == fault.tile_y && match < 0) begin
            match = i;
          end
        end
        check(match >= 0, $sformatf("unexpected fault cause %0d address %h", fault.cause, fault.addr));
        check(fault.draw_idx == '0, "fault draw index");
        if (match >= 0) begin
          check(cycle - faults_expected[match].time_seen <= FaultLatencyMax, $sformatf(
                "fault took %0d cycles", cycle - faults_expected[match].time_seen));
          faults_expected.delete(match);
        end
        faults_seen++;
      end

      bytes_read_dut += bytes_read;
      bytes_written_dut += bytes_written;
    end
  end

  wz_mem_req_t r_req_of_burst[64][$];
  addr_t       b_addr_of     [64][$];

  function automatic int unsigned client_of_id(input int unsigned id);
    return (id < 32) ? 0 : ((id < 48) ? 1 : 2);
  endfunction

  // ===========================================================================
  // Write-buffer injection
  // ===========================================================================

  localparam int unsigned WbufCtlW = AXI_ID_W + 1;
  localparam int unsigned WbufWordW = 72;
  localparam int unsigned WbufCodedW = (AXI_DATA_W / 64) * (WbufWordW + secded_check_w(WbufWordW)) +
      WbufCtlW + secded_check_w(WbufCtlW);

  // One flip at a time on the word at the head of the coded buffer, which is decoded
  // when it leaves. Tile-state beats are left alone, because a merged beat answers two
  // IDs. The flip lands in the first cycle a word is at the head, because the FIFO
  // checker requires a head that was offered and not taken to stay unchanged.
  bit w_head_held;

  always @(posedge clk) begin
    w_head_held <= u_dut.u_wr.u_wbuf.u_w_fifo.fifo_out_valid && !u_dut.u_wr.u_wbuf.u_w_fifo.fifo_out_ready;
  end

  always @(negedge clk) begin
    if (rst_n && inject_on && !inject_wait_pop && u_dut.u_wr.u_wbuf.u_w_fifo.fifo_out_valid && !w_head_held &&
        $urandom_range(99) < 3) begin
      int unsigned id;
      int unsigned word;
      int unsigned position;
      logic [WbufCodedW-1:0] mask;
      id = int'(u_dut.u_wr.u_wbuf.w_coded_out.ctl[WbufCtlW-1:1]);
      if (id < 32 || id >= 48) begin
        word = $urandom_range(AXI_DATA_W / 64 - 1);
        position = WbufCtlW + WbufWordW * word + $urandom_range(62);
        mask = '0;
        mask[position] = 1'b1;
        if ($urandom_range(99) < 40) begin
          fault_t f;
          mask[position+1] = 1'b1;
          inject_double_left[id]++;
          inject_double_count++;
          wr_expect[id].error = 1'b1;
          f.cause = FAULT_WB_ERROR;
          f.addr = wr_expect[id].start;
          f.surface = wr_expect[id].req.surface;
          f.tile_x = wr_expect[id].req.tile_x;
          f.tile_y = wr_expect[id].req.tile_y;
          f.time_seen = cycle;
          faults_expected.push_back(f);
        end else begin
          inject_single_count++;
        end
        u_dut.u_wr.u_wbuf.u_w_fifo.inject_error(mask);
        inject_wait_pop = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (u_dut.u_wr.u_wbuf.w_coded_pop) begin
      inject_wait_pop <= 1'b0;
    end
    if (rst_n && ecc_corrected) begin
      corrected_seen++;
    end
  end

  // ===========================================================================
  // Request register injection
  // ===========================================================================

  // One or two bits of one copy of a held request, in its first cycle held, so that
  // the grant never reads it before the check
  localparam int unsigned ReqW = $bits(wz_mem_req_t);

  logic        [1:0][Clients-1:0] req_held_seen;
  int unsigned                    req_inject_count;
  int unsigned                    req_corrected_seen;

  function automatic logic [ReqW-1:0] req_flip();
    logic [ReqW-1:0] mask;
    int unsigned     position;
    position = $urandom_range(ReqW - 2);
    mask = '0;
    mask[position] = 1'b1;
    if ($urandom_range(1) == 1) mask[position+1] = 1'b1;
    return mask;
  endfunction

  always @(posedge clk) begin
    req_held_seen[0] <= u_dut.u_rd.u_arb.held_valid_q;
    req_held_seen[1] <= u_dut.u_wr.u_arb.held_valid_q;
    if (rst_n) begin
      req_corrected_seen += int'(req_corrected[0]) + int'(req_corrected[1]);
    end
  end

  always @(negedge clk) begin
    if (rst_n && inject_on) begin
      for (int c = 0; c < Clients; c++) begin
        if (u_dut.u_rd.u_arb.held_valid_q[c] && !req_held_seen[0][c] && $urandom_range(99) < 10) begin
          u_dut.u_rd.u_arb.inject_error(c, $urandom_range(1), req_flip());
          req_inject_count++;
        end
        if (u_dut.u_wr.u_arb.held_valid_q[c] && !req_held_seen[1][c] && $urandom_range(99) < 10) begin
          u_dut.u_wr.u_arb.inject_error(c, $urandom_range(1), req_flip());
          req_inject_count++;
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(negedge clk) begin
    for (int c = 0; c < Clients; c++) begin
      client_cycle(c);
    end
    memory_cycle();
  end

  task automatic clear_state();
    for (int id = 0; id < 64; id++) begin
      rd_expect[id].delete();
      wr_active[id] = 1'b0;
      r_bursts[id].delete();
      r_req_of_burst[id].delete();
      r_sent_data[id].delete();
      r_sent_error[id].delete();
      b_addr_of[id].delete();
    end
    aw_queue.delete();
    b_pending.delete();
    faults_expected.delete();
    busy_lo.delete();
    busy_hi.delete();
    for (int c = 0; c < Clients; c++) begin
      rd_queue[c].delete();
      wr_queue[c].delete();
      wq_data[c].delete();
      wbeat_data[c].delete();
      wbeat_strb[c].delete();
      wbeat_last[c].delete();
    end
    r_hold = 1'b0;
    b_hold = 1'b0;
  endtask

  function automatic bit all_done();
    if (aw_queue.size() != 0 || b_pending.size() != 0 || faults_expected.size() != 0) return 1'b0;
    for (int id = 0; id < 64; id++) begin
      if (rd_expect[id].size() != 0 || wr_active[id] || r_bursts[id].size() != 0) return 1'b0;
    end
    for (int c = 0; c < Clients; c++) begin
      if (rd_queue[c].size() != 0 || wr_queue[c].size() != 0 || wbeat_data[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain();
    int unsigned waited;
    generate_on = 1'b0;
    waited = 0;
    while (!all_done() && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(all_done(), "traffic did not drain");
    repeat (10) @(posedge clk);
    check(idle, "memory interface not idle after drain");
  endtask

  initial begin
    int unsigned seed;
    seed = 32'h3e3_0001;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle = 0;
    passed = 0;
    failed = 0;
    merged_beats = 0;
    read_beats = 0;
    write_beats = 0;
    faults_seen = 0;
    inject_on = 1'b0;
    inject_wait_pop = 1'b0;
    inject_single_count = 0;
    inject_double_count = 0;
    inject_double_seen = 0;
    corrected_seen = 0;
    req_inject_count = 0;
    req_corrected_seen = 0;
    foreach (inject_double_left[id]) inject_double_left[id] = 0;
    bytes_read_seen = 0;
    bytes_written_seen = 0;
    bytes_read_dut = 0;
    bytes_written_dut = 0;
    generate_on = 1'b0;
    rst_n = 1'b0;
    rd_valid = '0;
    wr_valid = '0;
    wdata_valid = '0;
    rd_req = '0;
    wr_req = '0;
    wdata = '0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    rid = '0;
    rdata_axi = '0;
    rresp = '0;
    rlast = 1'b0;
    bid = '0;
    bresp = '0;
    fault_ready = 1'b0;
    clear_state();
    random_surfaces();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int round = 0; round <= Resets; round++) begin
      // Traffic, the first request offered in the first cycle after reset
      generate_on = 1'b1;
      inject_on = (round == Resets);
      repeat (TrafficCycles / (Resets + 1)) @(posedge clk);
      if (round == Resets) begin
        inject_on = 1'b0;
        drain();
      end else begin
        // Reset in mid-traffic, memory reset with the block
        @(negedge clk);
        #2;
        rst_n = 1'b0;
        clear_state();
        random_surfaces();
        // Byte counts restart, because a reset drops the counts in flight
        bytes_read_seen = 0;
        bytes_written_seen = 0;
        bytes_read_dut = 0;
        bytes_written_dut = 0;
        repeat (3) @(negedge clk);
        check(!arvalid && !awvalid && !wvalid && !rready && !bready, "AXI quiet in reset");
        rst_n = 1'b1;
      end
    end

    check(merged_beats != 0, "no tile-state writes were merged");
    check(inject_single_count != 0 && inject_double_count != 0, $sformatf(
          "write-buffer injections: %0d single, %0d double", inject_single_count, inject_double_count));
    check(corrected_seen == inject_single_count, $sformatf(
          "corrected write-buffer words %0d, single-bit errors injected %0d", corrected_seen, inject_single_count));
    check(inject_double_seen == inject_double_count, $sformatf(
          "beats written with no strobe %0d, double-bit errors injected %0d", inject_double_seen,
          inject_double_count));
    check(req_inject_count != 0 && req_corrected_seen == req_inject_count, $sformatf(
          "request registers: %0d flips, %0d corrections", req_inject_count, req_corrected_seen));
    check(bytes_read_dut == bytes_read_seen, $sformatf(
          "bytes read %0d expected %0d", bytes_read_dut, bytes_read_seen));
    check(bytes_written_dut == bytes_written_seen, $sformatf(
          "bytes written %0d expected %0d", bytes_written_dut, bytes_written_seen));
    $display("read beats %0d, write beats %0d, merged beats %0d, faults %0d", read_beats, write_beats,
             merged_beats, faults_seen);
    $display("write buffer: %0d single-bit errors corrected, %0d double-bit errors written with no strobe",
             corrected_seen, inject_double_seen);
    $display("request registers: %0d one- or two-bit flips in one copy, %0d corrections", req_inject_count,
             req_corrected_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "wz_mem_if_tb failed");
    end
    $finish;
  end

endmodule
