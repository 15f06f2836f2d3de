// =============================================================================
// wz_hiz_tb.sv : HiZ unit testbench and reference model
// =============================================================================

module wz_hiz_tb;
  import wz_pkg::*;

  // The model works in 32-bit integers and narrows only where it drives the ports
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  // Model processes share its queues and update them with blocking assignments on purpose
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVENPROC */
  /* verilator lint_off PROCASSINIT */
  // Model functions take whole words and read the fields they need
  /* verilator lint_off UNUSEDSIGNAL */
  // The bound checkers sample the reset in their disable iff
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned Entries = 1024;
  localparam int unsigned SeqW = 4;
  localparam logic [ADDR_W-1:0] HizBase0 = 40'h00_0001_0000;
  localparam logic [ADDR_W-1:0] HizBase1 = 40'h00_0002_0000;
  localparam logic [ADDR_W-1:0] HizBase2 = 40'h00_0003_0000;
  localparam logic [ADDR_W-1:0] HizBase3 = 40'h00_0004_0000;
  localparam logic [ADDR_W-1:0] HizBaseQueue = 40'h00_0005_0000;
  localparam logic [ADDR_W-1:0] HizBaseWide = 40'h00_0006_0000;
  localparam int unsigned HizTagW = SURF_IDX_W + wz_hiz_pkg::LINE_INDEX_W - $clog2(Entries / 64);
  localparam int unsigned InvalTries = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int unsigned seed;
  bit debug;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // DUT ports
  // ===========================================================================

  wz_draw_state_t      [DRAW_STATES-1:0] draw_states;
  wz_surface_t         [   SURFACES-1:0] surfaces;
  logic                                  desc_valid = 1'b0;
  logic                                  desc_ready;
  logic                                  range_valid;
  wz_desc_range_t                        range_value;
  logic                                  range_pop;
  wz_desc_t                              desc_in;
  logic                                  out_valid;
  logic                                  out_ready;
  wz_desc_t                              out_desc;
  logic                                  cull_valid;
  logic                [STORE_IDX_W-1:0] cull_store;
  logic                [ DRAW_IDX_W-1:0] cull_draw;
  logic                                  inval_valid = 1'b0;
  logic                [ SURF_IDX_W-1:0] inval_idx = '0;
  logic                                  inval_done;
  logic                                  clear_valid = 1'b0;
  logic                                  clear_ready;
  wz_clear_cmd_t                         clear_cmd;
  logic                                  clear_done;
  logic                                  lookup_valid;
  logic                                  lookup_ready;
  wz_hiz_ttab_lookup_t                   lookup;
  logic                                  state_valid;
  wz_hiz_ttab_state_t                    state_rsp;
  logic                                  update_valid;
  logic                                  update_ready;
  wz_ttab_update_t                       update;
  logic                                  report_valid = 1'b0;
  logic                                  report_ready;
  wz_hiz_report_t                        report;
  logic                                  cpoison_valid = 1'b0;
  logic                                  cpoison_ready;
  wz_hiz_poison_t                        cpoison;
  logic                                  tpoison_valid = 1'b0;
  logic                                  tpoison_ready;
  wz_hiz_poison_t                        tpoison;
  logic                                  abort_discard = 1'b0;
  logic                                  abort_mark = 1'b0;
  logic [SURFACES-1:0]                   unreliable_mark = '0;
  logic                                  flush_req = 1'b0;
  logic                                  flush_done;
  logic                                  fault_valid;
  logic                                  fault_ready = 1'b1;
  wz_fault_rec_t                         fault;
  logic                                  culled_tile;
  logic [TILE_SAMPLE_CNT_W-1:0]          culled_samples;
  logic                                  accepted_tile;
  logic                                  corrected;
  logic                                  idle;
  logic                                  rd_valid;
  logic                                  rd_ready;
  wz_mem_req_t                           rd_req;
  logic                                  rdata_valid;
  wz_mem_rdata_t                         rdata;
  logic                                  wr_valid;
  logic                                  wr_ready;
  wz_mem_req_t                           wr_req;
  logic                                  wdata_valid;
  logic                                  wdata_ready;
  wz_mem_wdata_t                         wdata;
  logic                                  wresp_valid;
  wz_mem_wresp_t                         wresp;

  logic                                  out_direct;
  logic                                  peek_valid;
  wz_tile_ref_t                          peek;
  logic [HIZ_SEQ_W-1:0]                  writer_count_out;

  wz_hiz #(
      .HIZ_ENTRIES(Entries),
      .SEQ_W      (SeqW)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .front_all_draw_state      (draw_states),
      .front_all_surface         (surfaces),
      .front_hiz_desc_valid      (desc_valid),
      .hiz_front_desc_ready      (desc_ready),
      .front_hiz_desc            (desc_in),
      .front_hiz_range_valid     (range_valid),
      .front_hiz_range           (range_value),
      .hiz_front_range_pop       (range_pop),
      .hiz_cache_desc_valid      (out_valid),
      .cache_hiz_desc_ready      (out_ready),
      .hiz_cache_desc            (out_desc),
      .hiz_cache_desc_direct     (out_direct),
      .hiz_cache_peek_valid      (peek_valid),
      .hiz_cache_peek            (peek),
      .hiz_cache_writer_count    (writer_count_out),
      .hiz_front_cull_valid      (cull_valid),
      .hiz_front_cull_store_idx  (cull_store),
      .hiz_front_cull_draw       (cull_draw),
      .front_hiz_surf_inval_valid(inval_valid),
      .front_hiz_surf_inval_idx  (inval_idx),
      .hiz_front_surf_inval_done (inval_done),
      .front_hiz_clear_valid     (clear_valid),
      .hiz_front_clear_ready     (clear_ready),
      .front_hiz_clear           (clear_cmd),
      .hiz_front_clear_done      (clear_done),
      .hiz_ttab_lookup_valid     (lookup_valid),
      .ttab_hiz_lookup_ready     (lookup_ready),
      .hiz_ttab_lookup           (lookup),
      .ttab_hiz_state_valid      (state_valid),
      .ttab_hiz_state            (state_rsp),
      .hiz_ttab_update_valid     (update_valid),
      .ttab_hiz_update_ready     (update_ready),
      .hiz_ttab_update           (update),
      .cache_hiz_report_valid    (report_valid),
      .hiz_cache_report_ready    (report_ready),
      .cache_hiz_report          (report),
      .cache_hiz_poison_valid    (cpoison_valid),
      .hiz_cache_poison_ready    (cpoison_ready),
      .cache_hiz_poison          (cpoison),
      .ttab_hiz_poison_valid     (tpoison_valid),
      .hiz_ttab_poison_ready     (tpoison_ready),
      .ttab_hiz_poison           (tpoison),
      .ctrl_all_abort_discard    (abort_discard),
      .ctrl_hiz_abort_mark       (abort_mark),
      .ttab_hiz_unreliable_mark  (unreliable_mark),
      .ctrl_hiz_flush_req        (flush_req),
      .hiz_ctrl_flush_done       (flush_done),
      .hiz_ctrl_fault_valid      (fault_valid),
      .ctrl_hiz_fault_ready      (fault_ready),
      .hiz_ctrl_fault            (fault),
      .hiz_ctrl_culled_tile      (culled_tile),
      .hiz_ctrl_culled_samples   (culled_samples),
      .hiz_ctrl_accepted_tile    (accepted_tile),
      .hiz_ctrl_ecc_corrected    (corrected),
      .hiz_ctrl_idle             (idle),
      .hiz_mem_rd_valid          (rd_valid),
      .mem_hiz_rd_ready          (rd_ready),
      .hiz_mem_rd_req            (rd_req),
      .mem_hiz_rdata_valid       (rdata_valid),
      .mem_hiz_rdata             (rdata),
      .hiz_mem_wr_valid          (wr_valid),
      .mem_hiz_wr_ready          (wr_ready),
      .hiz_mem_wr_req            (wr_req),
      .hiz_mem_wdata_valid       (wdata_valid),
      .mem_hiz_wdata_ready       (wdata_ready),
      .hiz_mem_wdata             (wdata),
      .mem_hiz_wresp_valid       (wresp_valid),
      .mem_hiz_wresp             (wresp)
  );

  // ===========================================================================
  // Tile index of the specification (section 9.1)
  // ===========================================================================

  function automatic int unsigned spec_index(input int unsigned u, input int unsigned v,
                                             input int unsigned lx, input int unsigned ly);
    int unsigned n;
    int unsigned index;
    n = (lx < ly) ? lx : ly;
    index = 0;
    for (int i = 0; i < n; i++) begin
      index |= ((u >> i) & 1) << (2 * i);
      index |= ((v >> i) & 1) << (2 * i + 1);
    end
    index |= ((lx > ly) ? (u >> n) : (v >> n)) << (2 * n);
    return index;
  endfunction

  // Depth ALWAYS writer over the whole viewport
  function automatic wz_draw_state_t always_writer(input logic [SURF_IDX_W-1:0] surface);
    wz_draw_state_t state;
    state                = '0;
    state.surface        = surface;
    state.depth_test_en  = 1'b1;
    state.depth_write_en = 1'b1;
    state.depth_func     = CMP_ALWAYS;
    state.viewport_max   = 32'h3F80_0000;
    return state;
  endfunction

  function automatic int unsigned tile_key(input int unsigned surface, input int unsigned index);
    return (surface << 24) | index;
  endfunction

  // ===========================================================================
  // Memory model: HiZ beats by address, random latency, error injection
  // ===========================================================================

  logic [AXI_DATA_W-1:0] memory[longint unsigned];
  bit read_error_armed[longint unsigned];
  bit write_error_armed[longint unsigned];
  bit write_error_sticky[longint unsigned];
  bit write_error_every = 1'b0;
  int unsigned write_errors_at[longint unsigned];
  int unsigned max_latency = 40;
  int unsigned read_latency = 0;
  bit read_hold = 1'b0;
  longint unsigned reads_taken[$];
  int unsigned fills_seen = 0;
  int unsigned writes_seen = 0;
  int unsigned fills_open = 0;
  int unsigned fills_open_max = 0;
  int unsigned read_beats_sent = 0;
  int unsigned write_responses_sent = 0;

  // Record words in memory, eight tiles to a 32-byte line
  function automatic longint unsigned record_address(input longint unsigned base, input int unsigned index);
    return base + longint'(index / 8) * 32;
  endfunction

  function automatic logic [31:0] memory_record(input longint unsigned base, input int unsigned index);
    longint unsigned addr;
    addr = record_address(base, index);
    return memory.exists(addr) ? memory[addr][32*(index%8)+:32] : 32'd0;
  endfunction

  function automatic void set_memory_record(input longint unsigned base, input int unsigned index,
                                            input logic [31:0] value);
    longint unsigned addr;
    addr = record_address(base, index);
    if (!memory.exists(addr)) memory[addr] = '0;
    memory[addr][32*(index%8)+:32] = value;
  endfunction

  function automatic longint unsigned beat_address(input wz_mem_req_t req);
    int unsigned index;
    index = spec_index(
        req.tile_x,
        req.tile_y,
        surfaces[req.surface].tiles_x_log2,
        surfaces[req.surface].tiles_y_log2
    );
    // A request may name any tile of its line and moves the line's beat
    return record_address(surfaces[req.surface].hiz_base, index);
  endfunction

  typedef struct {
    longint unsigned due;
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
  } pending_t;

  pending_t reads[$];
  pending_t writes[$];
  wz_mem_req_t write_reqs[$];
  longint unsigned open_write_addr[$];

  assign rd_ready = rst_n && !read_hold && ($urandom_range(0, 3) != 0);
  assign wr_ready = rst_n && ($urandom_range(0, 3) != 0);
  assign wdata_ready = rst_n && ($urandom_range(0, 3) != 0);

  always @(posedge clk) begin
    if (rst_n && rd_valid && rd_ready) begin
      pending_t p;
      p.addr = beat_address(rd_req);
      check(
          rd_req.obj == OBJ_HIZ && rd_req.beats == 7'd1 && rd_req.first_beat == '0 && (p.addr % 32) == 0,
          $sformatf("fill request shape, address %h", p.addr));
      check(rd_req.id >= 6'd48, "fill ID in the HiZ range");
      foreach (open_write_addr[i]) begin
        check(open_write_addr[i] != p.addr, $sformatf("read of %h overtakes its write", p.addr));
      end
      p.due = cycle + ((read_latency != 0) ? read_latency : $urandom_range(1, max_latency));
      p.id  = rd_req.id;
      reads.push_back(p);
      reads_taken.push_back(p.addr);
      fills_seen++;
      fills_open++;
      if (fills_open > fills_open_max) fills_open_max = fills_open;
    end
    if (rst_n && wr_valid && wr_ready) begin
      write_reqs.push_back(wr_req);
      open_write_addr.push_back(beat_address(wr_req));
    end
    if (rst_n && wdata_valid && wdata_ready) begin
      wz_mem_req_t req;
      pending_t p;
      check(write_reqs.size() != 0, "write data before its request");
      if (write_reqs.size() != 0) begin
        req = write_reqs.pop_front();
        p.addr = beat_address(req);
        check(wdata.last, "single-beat write carries last");
        if (!memory.exists(p.addr)) memory[p.addr] = '0;
        // A write that will be answered with an error leaves memory unchanged
        if (!write_error_armed.exists(p.addr) && !write_error_sticky.exists(p.addr) && !write_error_every) begin
          for (int b = 0; b < AXI_STRB_W; b++) begin
            if (wdata.strb[b]) memory[p.addr][8*b+:8] = wdata.data[8*b+:8];
          end
        end
        p.due = cycle + $urandom_range(1, max_latency);
        p.id  = req.id;
        writes.push_back(p);
        writes_seen++;
      end
    end
  end

  // Fill request held while it waits
  bit          rd_waiting = 1'b0;
  wz_mem_req_t rd_waiting_req;
  int unsigned rd_wait_checks = 0;

  always @(posedge clk) begin
    if (rst_n && rd_waiting) begin
      check(rd_valid && rd_req == rd_waiting_req, $sformatf(
            "fill request of %h held while it waits, offered %0d %h", beat_address(rd_waiting_req), rd_valid,
            beat_address(rd_req)));
      rd_wait_checks++;
    end
    rd_waiting = rst_n && rd_valid && !rd_ready;
    rd_waiting_req = rd_req;
  end

  // One read beat and one write response per cycle, oldest due first
  always @(posedge clk) begin
    rdata_valid <= 1'b0;
    wresp_valid <= 1'b0;
    if (reads.size() != 0) begin
      int pick;
      pick = -1;
      foreach (reads[i]) if (pick < 0 && reads[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        rdata_valid <= 1'b1;
        rdata.id <= reads[pick].id;
        rdata.beat <= '0;
        rdata.data <= memory.exists(reads[pick].addr) ? memory[reads[pick].addr] : '0;
        rdata.error <= read_error_armed.exists(reads[pick].addr);
        if (read_error_armed.exists(reads[pick].addr)) read_error_armed.delete(reads[pick].addr);
        reads.delete(pick);
        fills_open--;
        read_beats_sent++;
      end
    end
    if (writes.size() != 0) begin
      int pick;
      pick = -1;
      foreach (writes[i]) if (pick < 0 && writes[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        wresp_valid <= 1'b1;
        wresp.id <= writes[pick].id;
        wresp.error <= write_error_armed.exists(writes[pick].addr) ||
            write_error_sticky.exists(writes[pick].addr) || write_error_every;
        if (write_error_armed.exists(writes[pick].addr) || write_error_sticky.exists(writes[pick].addr) ||
            write_error_every) begin
          if (!write_errors_at.exists(writes[pick].addr)) write_errors_at[writes[pick].addr] = 0;
          write_errors_at[writes[pick].addr]++;
        end
        if (write_error_armed.exists(writes[pick].addr))
          write_error_armed.delete(writes[pick].addr);
        foreach (open_write_addr[i]) begin
          if (open_write_addr[i] == writes[pick].addr) begin
            open_write_addr.delete(i);
            break;
          end
        end
        writes.delete(pick);
        write_responses_sent++;
      end
    end
  end

  // ===========================================================================
  // Tile-table model: states by tile, answers in any order
  // ===========================================================================

  wz_tile_state_e tile_state[int unsigned];
  bit state_poisoned[int unsigned];
  bit lost_poisoned[int unsigned];
  int unsigned lookups_seen[$];
  typedef struct {
    longint unsigned due;
    logic [HIZ_REQ_ID_W-1:0] id;
    wz_tile_state_e state;
    bit poisoned;
  } answer_t;
  answer_t answers[$];
  int unsigned lookups_taken = 0;
  int unsigned answers_sent = 0;
  wz_ttab_update_t updates_seen[$];

  assign lookup_ready = rst_n && ($urandom_range(0, 2) != 0);
  assign update_ready = rst_n && ($urandom_range(0, 2) != 0);

  always @(posedge clk) begin
    state_valid <= 1'b0;
    if (rst_n && lookup_valid && lookup_ready) begin
      answer_t a;
      int unsigned key;
      key = tile_key(
        lookup.tile.surface,
        spec_index(
          lookup.tile.tile_x,
          lookup.tile.tile_y,
          surfaces[lookup.tile.surface].tiles_x_log2,
          surfaces[lookup.tile.surface].tiles_y_log2)
      );
      a.due = cycle + $urandom_range(1, 12);
      a.id = lookup.id;
      a.state = tile_state.exists(key) ? tile_state[key] : TSTATE_CLEARED;
      a.poisoned = state_poisoned.exists(key);
      if (a.poisoned) a.state = TSTATE_RAW;
      answers.push_back(a);
      lookups_seen.push_back(key);
      lookups_taken++;
    end
    if (answers.size() != 0) begin
      int pick;
      pick = -1;
      foreach (answers[i])
      if (pick < 0 && answers[i].due <= cycle && $urandom_range(0, 1)) pick = i;
      if (pick >= 0) begin
        state_valid <= 1'b1;
        state_rsp.id <= answers[pick].id;
        state_rsp.state <= answers[pick].state;
        state_rsp.poisoned <= answers[pick].poisoned;
        answers.delete(pick);
        answers_sent++;
      end
    end
    if (rst_n && update_valid && update_ready) begin
      updates_seen.push_back(update);
      // A later line fill must find the state that HiZ wrote
      tile_state[tile_key(
          update.surface,
          spec_index(
              update.tile_x,
              update.tile_y,
              surfaces[update.surface].tiles_x_log2,
              surfaces[update.surface].tiles_y_log2))] = update.state;
    end
  end

  // ===========================================================================
  // Reference model, written from the interface specification
  // ===========================================================================

  typedef struct {
    logic [15:0] lo;
    logic [15:0] hi;
    bit seq_valid;
    int unsigned seq;
    bit present;
  } model_rec_t;

  model_rec_t model[int unsigned];
  int unsigned pend_reports_model = 0;
  bit line_touched[int unsigned];
  int unsigned writer_count = 0;
  bit unreliable[SURFACES];

  // Provisional ranges as the unit holds them, one per low bits of the tile index, so that a
  // later writer of another tile with the same low bits replaces the range
  localparam int unsigned PendSlots = wz_hiz_pkg::HIZ_PEND_ENTRIES;

  typedef struct {
    bit valid;
    int unsigned key;
    logic [15:0] lo;
    logic [15:0] hi;
    int unsigned seq;
  } pend_rec_t;

  pend_rec_t pend[PendSlots];
  int unsigned pend_out = 0;

  function automatic void pend_drop(input int unsigned key);
    if (pend[key%PendSlots].valid && pend[key%PendSlots].key == key) pend[key%PendSlots].valid = 0;
  endfunction

  function automatic void pend_drop_surface(input int unsigned surface);
    for (int i = 0; i < PendSlots; i++) if ((pend[i].key >> 24) == surface) pend[i].valid = 0;
  endfunction

  function automatic void pend_drop_all();
    for (int i = 0; i < PendSlots; i++) pend[i].valid = 0;
  endfunction

  function automatic logic [15:0] fmt_code(input logic [31:0] d, input wz_format_e f);
    return (f == FMT_D16) ? d[15:0] : (f == FMT_D24S8) ? d[23:8] : d[29:14];
  endfunction

  function automatic bit fmt_low(input logic [31:0] d, input wz_format_e f);
    return (f == FMT_D16) ? 1'b0 : (f == FMT_D24S8) ? (d[7:0] != 0) : (d[13:0] != 0);
  endfunction

  function automatic logic [15:0] fmt_floor(input logic [31:0] d, input wz_format_e f);
    logic [15:0] c;
    c = fmt_code(d, f);
    return (c > 16'hFFFE) ? 16'hFFFE : c;
  endfunction

  function automatic logic [15:0] fmt_ceil(input logic [31:0] d, input wz_format_e f);
    logic [15:0] c;
    c = fmt_code(d, f);
    return (fmt_low(d, f) && c != 16'hFFFF) ? c + 1 : c;
  endfunction

  function automatic real f32_value(input logic [31:0] b);
    real scale;
    int  exponent;
    if (b[30:23] == 0) return 0.0;
    exponent = int'(b[30:23]) - 150;
    scale = 1.0;
    for (int i = 0; i < -exponent; i++) scale = scale / 2.0;
    for (int i = 0; i < exponent; i++) scale = scale * 2.0;
    return (8388608.0 + real'(b[22:0])) * scale;
  endfunction

  function automatic logic [31:0] f32_bits(input real r);
    logic [63:0] d;
    if (r <= 0.0) return 32'd0;
    d = $realtobits(r);
    return {1'b0, 8'(int'(d[62:52]) - 1023 + 127), d[51:29]};
  endfunction

  // Viewport limit one format unit outward of floor(f * (2^n - 1) + 1/2)
  function automatic logic [31:0] vp_value(input logic [31:0] fbits, input wz_format_e f,
                                           input bit upper);
    real r;
    longint unsigned u;
    longint unsigned lim;
    if (f == FMT_D32FS8) return fbits;
    r   = f32_value(fbits);
    lim = (f == FMT_D16) ? 65535 : 16777215;
    u   = longint'($floor(r * ((f == FMT_D16) ? 65536.0 : 16777216.0)));
    if (upper) u = (u + 1 > lim) ? lim : u + 1;
    else u = (u == 0) ? 0 : ((u - 1 > lim) ? lim : u - 1);
    return 32'(u);
  endfunction

  function automatic model_rec_t install_value(input logic [31:0] mem_word,
                                               input wz_tile_state_e st,
                                               input logic [31:0] clear_depth, input wz_format_e f);
    model_rec_t r;
    logic [15:0] clo;
    logic [15:0] chi;
    r.lo = mem_word[15:0];
    r.hi = mem_word[31:16];
    r.seq_valid = 0;
    r.seq = 0;
    r.present = 1;
    if (st == TSTATE_CLEARED) begin
      clo = fmt_floor(clear_depth, f);
      chi = fmt_ceil(clear_depth, f);
      if (r.lo > r.hi) begin
        r.lo = clo;
        r.hi = chi;
      end else begin
        r.lo = (r.lo < clo) ? r.lo : clo;
        r.hi = (r.hi > chi) ? r.hi : chi;
      end
    end
    return r;
  endfunction

  // First touch of a tile installs every tile of its line that is not present
  task automatic model_touch(input int unsigned surface, input int unsigned index,
                             input bit fill_fails);
    longint unsigned addr;
    int unsigned line_key;
    addr = record_address(surfaces[surface].hiz_base, index);
    line_key = tile_key(surface, index / 8);
    if (model.exists(tile_key(surface, index)) && model[tile_key(surface, index)].present) return;
    if (state_poisoned.exists(tile_key(surface, index))) fill_fails = 1;
    if (fill_fails) begin
      model_rec_t r;
      r.lo = 16'hFFFF;
      r.hi = 16'h0000;
      r.seq_valid = 0;
      r.seq = 0;
      r.present = 1;
      model[tile_key(surface, index)] = r;
      pend_drop(tile_key(surface, index));
      line_touched[line_key] = 1;
      return;
    end
    for (int t = 0; t < 8; t++) begin
      int unsigned key;
      logic [31:0] word;
      key  = tile_key(surface, (index / 8) * 8 + t);
      word = memory.exists(addr) ? memory[addr][32*t+:32] : 32'd0;
      if (!(model.exists(key) && model[key].present)) begin
        model[key] = install_value(
            word,
            tile_state.exists(
                key
            ) ? tile_state[key] : TSTATE_CLEARED,
            surfaces[surface].clear_depth,
            surfaces[surface].format
        );
        if (state_poisoned.exists(key) || lost_poisoned.exists(key)) begin
          model[key].lo = 16'hFFFF;
          model[key].hi = 16'h0000;
          pend_drop(key);
        end
      end
    end
    line_touched[line_key] = 1;
  endtask

  typedef struct {
    bit culled;
    bit pending;
    bit accepted;
    bit poisoned;
    bit writer;
    int unsigned seq;
    bit direct;
    logic [15:0] direct_lo;
    logic [15:0] direct_hi;
  } verdict_t;

  function automatic wz_cmp_e effective_func(input wz_draw_state_t ds);
    if (!ds.depth_test_en) return CMP_ALWAYS;
    if (!ds.reverse_z) return ds.depth_func;
    case (ds.depth_func)
      CMP_LESS: return CMP_GREATER;
      CMP_GREATER: return CMP_LESS;
      CMP_LEQUAL: return CMP_GEQUAL;
      CMP_GEQUAL: return CMP_LEQUAL;
      default: return ds.depth_func;
    endcase
  endfunction

  function automatic verdict_t model_desc(input wz_desc_t d);
    verdict_t v;
    model_rec_t r;
    wz_draw_state_t ds;
    wz_cmp_e fn;
    wz_stencil_face_t face;
    logic [15:0] lo, hi, tmin, tmax, bmin_ceil, bmax_code, bmax_floor, wlo, whi, vlo, vhi, vloc, vhif;
    logic [15:0] pmin, pmax;
    bit cull_cmp, acc_cmp, cull_b, inside_b, safe, usable, full, pend_hit, pend_cmp, pend_b;
    int unsigned key;
    v.direct = 0;
    v.direct_lo = '0;
    v.direct_hi = '0;
    key = tile_key(
        d.surface,
        spec_index(
            d.tile_x, d.tile_y, surfaces[d.surface].tiles_x_log2, surfaces[d.surface].tiles_y_log2)
    );
    r = model[key];
    ds = draw_states[d.draw_idx];
    fn = effective_func(ds);
    lo = d.range_lo;
    hi = d.range_hi;
    tmin = r.lo;
    tmax = r.hi;
    cull_cmp = 0;
    acc_cmp = 0;
    case (fn)
      CMP_NEVER: cull_cmp = 1;
      CMP_LESS: begin
        cull_cmp = lo >= tmax;
        acc_cmp  = hi < tmin;
      end
      CMP_LEQUAL: begin
        cull_cmp = lo > tmax;
        acc_cmp  = hi <= tmin;
      end
      CMP_GREATER: begin
        cull_cmp = hi <= tmin;
        acc_cmp  = lo > tmax;
      end
      CMP_GEQUAL: begin
        cull_cmp = hi < tmin;
        acc_cmp  = lo >= tmax;
      end
      CMP_EQUAL: cull_cmp = (hi < tmin) || (lo > tmax);
      CMP_NOTEQUAL: acc_cmp = (hi < tmin) || (lo > tmax);
      default: acc_cmp = 1;
    endcase
    bmin_ceil = fmt_ceil(ds.bounds_min, d.format);
    bmax_code = fmt_code(ds.bounds_max, d.format);
    bmax_floor = fmt_floor(ds.bounds_max, d.format);
    cull_b = ds.bounds_en && ((tmax < bmin_ceil) || (tmin > bmax_code));
    inside_b = !ds.bounds_en || ((tmin >= bmin_ceil) && (tmax <= bmax_floor));
    face = d.back_facing ? ds.back : ds.front;
    safe = !d.stencil_test || face.write_mask == 0 || (face.fail_op == SOP_KEEP && face.depth_fail_op == SOP_KEEP);
    v.poisoned = r.lo > r.hi;
    usable = !v.poisoned && !unreliable[d.surface];
    v.culled = usable && safe && (cull_cmp || cull_b) && (d.test_mode == MODE_EARLY || d.test_mode == MODE_EARLY_REJECT);
    // The same compare against the tile's provisional range
    if (abort_discard) pend_drop_all();
    if (unreliable[d.surface]) pend_drop_surface(d.surface);
    pend_hit = pend[key%PendSlots].valid && pend[key%PendSlots].key == key;
    pmin = pend[key%PendSlots].lo;
    pmax = pend[key%PendSlots].hi;
    pend_cmp = 0;
    case (fn)
      CMP_NEVER: pend_cmp = 1;
      CMP_LESS: pend_cmp = lo >= pmax;
      CMP_LEQUAL: pend_cmp = lo > pmax;
      CMP_GREATER: pend_cmp = hi <= pmin;
      CMP_GEQUAL: pend_cmp = hi < pmin;
      CMP_EQUAL: pend_cmp = (hi < pmin) || (lo > pmax);
      default: pend_cmp = 0;
    endcase
    pend_b = ds.bounds_en && ((pmax < bmin_ceil) || (pmin > bmax_code));
    v.pending = usable && pend_hit && !v.culled && safe && (pend_cmp || pend_b) &&
        (d.test_mode == MODE_EARLY || d.test_mode == MODE_EARLY_REJECT);
    v.accepted = usable && !v.culled && acc_cmp && inside_b && d.test_mode == MODE_EARLY && !v.pending;
    v.writer = d.writes_depth && !v.culled && !abort_discard && !v.poisoned && !v.pending;
    if (v.poisoned) pend_drop(key);
    // A record without a writer number gives one half the number space behind the count
    v.seq = r.seq_valid ? r.seq : (writer_count + (1 << SeqW) - (1 << (SeqW - 1))) % (1 << SeqW);
    if (v.writer) begin
      v.seq = writer_count % (1 << SeqW);
      wlo = lo;
      whi = hi;
      if (ds.shader_writes_depth) begin
        vlo = fmt_floor(vp_value(ds.viewport_min, d.format, 0), d.format);
        vloc = fmt_ceil(vp_value(ds.viewport_min, d.format, 1), d.format);
        vhif = fmt_floor(vp_value(ds.viewport_max, d.format, 0), d.format);
        vhi = fmt_ceil(vp_value(ds.viewport_max, d.format, 1), d.format);
        wlo = vlo;
        whi = vhi;
        if (ds.cons_depth == CONS_GREATER_EQUAL) wlo = (lo < vhif) ? lo : vhif;
        if (ds.cons_depth == CONS_LESS_EQUAL) whi = (hi > vloc) ? hi : vloc;
      end
      // A full-coverage writer widens as any writer and carries its direct range
      full = d.full_cover && !unreliable[d.surface] && d.test_mode == MODE_EARLY && !ds.shader_writes_depth &&
          !d.stencil_test && !ds.shader_discards && !ds.bounds_en && lo <= hi;
      if (full && v.accepted) begin
        v.direct = 1;
        v.direct_lo = lo;
        v.direct_hi = hi;
      end else if (full && (fn == CMP_LESS || fn == CMP_LEQUAL)) begin
        v.direct = 1;
        v.direct_lo = (tmin < lo) ? tmin : lo;
        v.direct_hi = (tmax < hi) ? tmax : hi;
      end else if (full && (fn == CMP_GREATER || fn == CMP_GEQUAL)) begin
        v.direct = 1;
        v.direct_lo = (tmin > lo) ? tmin : lo;
        v.direct_hi = (tmax > hi) ? tmax : hi;
      end
      // A direct writer sets the provisional range, and any other writer widens it
      if (v.direct) begin
        pend[key%PendSlots] = '{1, key, v.direct_lo, v.direct_hi, v.seq};
      end else if (pend_hit) begin
        pend[key%PendSlots].lo = (pmin < wlo) ? pmin : wlo;
        pend[key%PendSlots].hi = (pmax > whi) ? pmax : whi;
      end
      r.lo = (tmin < wlo) ? tmin : wlo;
      r.hi = (tmax > whi) ? tmax : whi;
      r.seq_valid = 1;
      r.seq = v.seq;
      writer_count++;
    end
    model[key] = r;
    return v;
  endfunction

  // ===========================================================================
  // Stimulus bookkeeping and output checking
  // ===========================================================================

  wz_desc_t expected_out[$];
  longint unsigned accepted_at[$];
  // Writer number a descriptor carries when it is tested as poisoned
  int unsigned expected_poison_seq[$];
  bit out_hold = 1'b0;
  bit out_always = 1'b0;
  int unsigned marked_out = 0;
  longint unsigned min_latency = 1000;
  wz_desc_t expected_cull[$];
  bit expected_drop[$];
  int unsigned drops = 0;
  int unsigned tiles_out[int unsigned];
  bit fail_next_fill[int unsigned];
  int unsigned culls = 0;
  int unsigned accepts = 0;
  int unsigned poisoned_out = 0;
  wz_desc_t direct_out[$];
  int unsigned directs_out = 0;
  bit record_outputs = 1'b0;
  int unsigned outs_taken = 0;
  wz_desc_t outputs_seen[int];
  bit culls_seen[int];
  int unsigned corrected_count = 0;
  int unsigned culled_counted = 0;
  int unsigned accepted_counted = 0;
  wz_fault_rec_t faults_seen[$];
  longint unsigned fault_cycles[$];

  // The tile front sends a descriptor's range five cycles after the descriptor itself
  localparam int unsigned RangeLag = 5;

  wz_desc_range_t  range_q    [$];
  longint unsigned range_due_q[$];
  int unsigned     range_early = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      range_q.delete();
      range_due_q.delete();
    end else begin
      if (range_pop) begin
        if (!range_valid) range_early++;
        check(range_valid, "range popped before the tile front could send it");
        if (range_q.size() != 0) begin
          void'(range_q.pop_front());
          void'(range_due_q.pop_front());
        end
      end
      if (desc_valid && desc_ready) begin
        range_q.push_back('{desc_in.range_lo, desc_in.range_hi, desc_in.sample_count});
        range_due_q.push_back(cycle + RangeLag);
      end
    end
  end

  always @(negedge clk) begin
    range_valid = (range_q.size() != 0) && (range_due_q[0] <= cycle);
    range_value = (range_q.size() != 0) ? range_q[0] : '0;
  end

  // The model follows the order in which the ports hand requests over
  always @(posedge clk) begin
    if (rst_n && tpoison_valid && tpoison_ready) begin
      int unsigned idx;
      idx = spec_index(
        tpoison.tile.tile_x,
        tpoison.tile.tile_y,
        surfaces[tpoison.tile.surface].tiles_x_log2,
        surfaces[tpoison.tile.surface].tiles_y_log2
      );
      model_touch(tpoison.tile.surface, idx, fail_next_fill.exists(
                  tile_key(tpoison.tile.surface, idx / 8)));
      if (fail_next_fill.exists(tile_key(tpoison.tile.surface, idx / 8))) begin
        fail_next_fill.delete(tile_key(tpoison.tile.surface, idx / 8));
      end
      model[tile_key(tpoison.tile.surface, idx)].lo = 16'hFFFF;
      model[tile_key(tpoison.tile.surface, idx)].hi = 16'h0000;
      model[tile_key(tpoison.tile.surface, idx)].seq_valid = 0;
      pend_drop(tile_key(tpoison.tile.surface, idx));
    end
    if (rst_n && cpoison_valid && cpoison_ready) begin
      int unsigned idx;
      idx = spec_index(
        cpoison.tile.tile_x,
        cpoison.tile.tile_y,
        surfaces[cpoison.tile.surface].tiles_x_log2,
        surfaces[cpoison.tile.surface].tiles_y_log2
      );
      model_touch(cpoison.tile.surface, idx, 0);
      model[tile_key(cpoison.tile.surface, idx)].lo = 16'hFFFF;
      model[tile_key(cpoison.tile.surface, idx)].hi = 16'h0000;
      model[tile_key(cpoison.tile.surface, idx)].seq_valid = 0;
      pend_drop(tile_key(cpoison.tile.surface, idx));
    end
    if (rst_n && report_valid && report_ready) begin
      int unsigned key;
      key = tile_key(
        report.tile.surface,
        spec_index(
          report.tile.tile_x,
          report.tile.tile_y,
          surfaces[report.tile.surface].tiles_x_log2,
          surfaces[report.tile.surface].tiles_y_log2)
      );
      if (pend[key%PendSlots].valid && pend[key%PendSlots].key == key) pend_reports_model++;
      if (model.exists(
              key
          ) && model[key].present && model[key].lo <= model[key].hi && model[key].seq_valid &&
              model[key].seq == (report.seq % (1 << SeqW))) begin
        // the record is narrowed to its overlap with the report
        logic [15:0] lo;
        logic [15:0] hi;
        lo = (report.range_lo > model[key].lo) ? report.range_lo : model[key].lo;
        hi = (report.range_hi < model[key].hi) ? report.range_hi : model[key].hi;
        if (lo <= hi) begin
          model[key].lo = lo;
          model[key].hi = hi;
          if (pend[key%PendSlots].valid && pend[key%PendSlots].key == key &&
              pend[key%PendSlots].seq == (report.seq % (1 << SeqW))) begin
            pend[key%PendSlots].valid = 0;
          end
        end
      end
    end else if (rst_n && desc_valid && desc_ready) begin
      wz_desc_t e;
      e = desc_in;
      if (!desc_in.is_marker) begin
        verdict_t v;
        int unsigned idx;
        idx = spec_index(
          desc_in.tile_x,
          desc_in.tile_y,
          surfaces[desc_in.surface].tiles_x_log2,
          surfaces[desc_in.surface].tiles_y_log2
        );
        model_touch(desc_in.surface, idx, fail_next_fill.exists(tile_key(desc_in.surface, idx / 8)
                    ));
        if (fail_next_fill.exists(tile_key(desc_in.surface, idx / 8))) begin
          fail_next_fill.delete(tile_key(desc_in.surface, idx / 8));
        end
        if (debug) begin
          model_rec_t r0;
          r0 = model[tile_key(desc_in.surface, idx)];
          $display(
              "  model store %0d s%0d tile %0d draw %0d mode %0d func %0d rz %0d dt %0d range %h-%h rec %h-%h",
              desc_in.store_idx, desc_in.surface, idx, desc_in.draw_idx, desc_in.test_mode,
              draw_states[desc_in.draw_idx].depth_func, draw_states[desc_in.draw_idx].reverse_z,
              draw_states[desc_in.draw_idx].depth_test_en, desc_in.range_lo, desc_in.range_hi,
              r0.lo, r0.hi);
        end
        v = model_desc(desc_in);
        e.hiz_accept = v.accepted;
        e.cull_pending = v.pending;
        e.poisoned = v.poisoned;
        e.hiz_seq = HIZ_SEQ_W'(v.seq);
        e.direct_update = v.direct;
        e.direct_lo = v.direct_lo;
        e.direct_hi = v.direct_hi;
        // A discard abort drops every packet that is not culled, through the cull port
        if (v.culled || abort_discard) begin
          expected_cull.push_back(e);
          expected_drop.push_back(!v.culled);
        end else begin
          expected_out.push_back(e);
          accepted_at.push_back(cycle);
          expected_poison_seq.push_back((writer_count + (1 << SeqW) - (1 << (SeqW - 1)) - v.writer) %
                                        (1 << SeqW));
        end
      end else begin
        expected_out.push_back(e);
        accepted_at.push_back(cycle);
        expected_poison_seq.push_back(0);
      end
    end
  end

  bit out_ready_draw = 1'b0;

  always @(negedge clk) out_ready_draw = $urandom_range(0, 4) != 0;

  assign out_ready = rst_n && !out_hold && (out_always || out_ready_draw);

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      wz_desc_t e;
      if (expected_out.size() == 0) begin
        check(0, "descriptor out with none expected");
      end else begin
        e = expected_out.pop_front();
        if (expected_poison_seq.size() != 0) void'(expected_poison_seq.pop_front());
        if (accepted_at.size() != 0) begin
          longint unsigned taken;
          taken = accepted_at.pop_front();
          if (cycle - taken < min_latency) min_latency = cycle - taken;
        end
        if (out_desc != e) $display("  got %p\n  exp %p", out_desc, e);
        check(out_desc == e, $sformatf(
              "descriptor store %0d tile (%0d,%0d): accept %0d/%0d poisoned %0d/%0d seq %0d/%0d",
              e.store_idx,
              e.tile_x,
              e.tile_y,
              out_desc.hiz_accept,
              e.hiz_accept,
              out_desc.poisoned,
              e.poisoned,
              out_desc.hiz_seq,
              e.hiz_seq
              ));
        if (!e.is_marker) begin
          tiles_out[tile_key(
            e.surface,
            spec_index(
              e.tile_x,
              e.tile_y,
              surfaces[e.surface].tiles_x_log2,
              surfaces[e.surface].tiles_y_log2)
          )] = 1;
        end
        if (out_desc.hiz_accept && !out_desc.is_marker) accepts++;
        if (out_desc.direct_update && out_desc == e) begin
          directs_out++;
          if (report_live && $urandom_range(0, 3) != 0) begin
            report_wait.push_back('{cycle + longint'($urandom_range(0, 40)), out_desc});
          end else begin
            direct_out.push_back(out_desc);
          end
        end
        if (record_outputs) outputs_seen[int'(out_desc.store_idx)] = out_desc;
        outs_taken++;
        if (out_desc.poisoned) poisoned_out++;
        if (out_desc.cull_pending) pend_out++;
      end
    end
    if (rst_n && cull_valid) begin
      if (expected_cull.size() == 0) begin
        check(0, $sformatf("cull of store %0d not expected", cull_store));
      end else begin
        wz_desc_t e;
        bit       dropped;
        e       = expected_cull.pop_front();
        dropped = expected_drop.pop_front();
        if (dropped) e.sample_count = '0;
        check(culled_samples == e.sample_count, $sformatf(
              "cull of store %0d counts %0d samples, expected %0d", cull_store, culled_samples, e.sample_count));
        check(cull_store == e.store_idx && cull_draw == e.draw_idx, $sformatf(
              "cull store %0d expected %0d", cull_store, e.store_idx));
        if (dropped) drops++;
        else culls++;
        if (record_outputs) culls_seen[int'(cull_store)] = 1;
      end
    end
    // A depth-cache poison request marks every descriptor of its tile that has not left yet
    if (rst_n && cpoison_valid && cpoison_ready) begin
      for (int i = 0; i < expected_out.size(); i++) begin
        if (!expected_out[i].is_marker && expected_out[i].surface == cpoison.tile.surface &&
            expected_out[i].tile_x == cpoison.tile.tile_x && expected_out[i].tile_y == cpoison.tile.tile_y) begin
          expected_out[i].poisoned = 1'b1;
          expected_out[i].hiz_accept = 1'b0;
          expected_out[i].cull_pending = 1'b0;
          expected_out[i].direct_update = 1'b0;
          expected_out[i].direct_lo = '0;
          expected_out[i].direct_hi = '0;
          expected_out[i].hiz_seq = HIZ_SEQ_W'(expected_poison_seq[i]);
          marked_out++;
        end
      end
    end
    if (rst_n && corrected) corrected_count++;
    if (rst_n && culled_tile) culled_counted++;
    if (rst_n && accepted_tile) accepted_counted++;
    if (rst_n && fault_valid && fault_ready) begin
      faults_seen.push_back(fault);
      fault_cycles.push_back(cycle);
    end
  end

  // ===========================================================================
  // Direct reports during random traffic
  // ===========================================================================

  // Most direct ranges come back a random number of cycles after their writer leaves, as the
  // depth cache returns them after a fill. A number that has aged half the number space by
  // then is given up, because the depth cache drops such a reference number.
  typedef struct {
    longint unsigned due;
    wz_desc_t        desc;
  } report_wait_t;

  bit           report_live = 1'b0;
  report_wait_t report_wait[$];
  bit           report_sending = 1'b0;
  int unsigned  live_reports_sent = 0;
  int unsigned  live_reports_aged = 0;

  initial begin
    forever begin
      int pick;
      @(posedge clk);
      pick = -1;
      foreach (report_wait[i]) if (pick < 0 && report_wait[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        wz_desc_t d;
        d = report_wait[pick].desc;
        report_wait.delete(pick);
        if (((writer_count + (1 << SeqW) - int'(d.hiz_seq)) % (1 << SeqW)) >= (1 << (SeqW - 1))) begin
          live_reports_aged++;
        end else begin
          report_sending = 1'b1;
          send_report(d.surface, d.tile_x, d.tile_y, d.direct_lo, d.direct_hi, d.hiz_seq);
          report_sending = 1'b0;
          live_reports_sent++;
        end
      end
    end
  end

  // Reports that reach the test stage while their tile holds a provisional range. A report
  // carries no descriptor fields, so the rules' verdict on it is void, and the second count
  // only shows how often that verdict reads as a provisional cull.
  int unsigned pend_reports_tested = 0;
  int unsigned pend_reports_as_cull = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_pipe.s3_valid_q && u_dut.u_pipe.s3_op_q.kind == wz_hiz_pkg::OP_REPORT &&
        u_dut.u_pipe.pend_hit) begin
      pend_reports_tested++;
      if (u_dut.u_pipe.rules_pend_culled) pend_reports_as_cull++;
    end
  end

  always @(posedge clk) begin
    if (debug && u_dut.u_pipe.s3_valid_q) begin
      $display(
          "  dut %0d kind %0d store %0d line %0d slot %0d rec %h culled %0d acc %0d wmask %b tv %b",
          cycle, u_dut.u_pipe.s3_op_q.kind, u_dut.u_pipe.s3_op_q.desc.store_idx,
          u_dut.u_pipe.s3_op_q.line, u_dut.u_pipe.s3_op_q.slot,
          u_dut.u_pipe.checked[u_dut.u_pipe.s3_op_q.slot].range, u_dut.u_pipe.rules_culled,
          u_dut.u_pipe.rules_accepted, u_dut.u_pipe.write_mask, u_dut.u_pipe.meta_pipe_tile_valid);
    end
  end

  // ===========================================================================
  // Request drivers
  // ===========================================================================

  // Every request port has one driver. A task queues its request, the driver offers the queue
  // head from a falling edge, and the head leaves the queue only at the rising edge that sees
  // valid and ready, so valid never drops before its transfer and no two tasks write a port.
  localparam int unsigned PortDesc = 0;
  localparam int unsigned PortReport = 1;
  localparam int unsigned PortCachePoison = 2;
  localparam int unsigned PortTtabPoison = 3;
  localparam int unsigned PortClear = 4;
  localparam int unsigned Ports = 5;

  localparam string PortNames[Ports] = '{
      "descriptors", "reports", "cache poison requests", "tile-table poison requests", "clears"
  };

  wz_desc_t       desc_queue   [$];
  wz_hiz_report_t report_queue [$];
  wz_hiz_poison_t cpoison_queue[$];
  wz_hiz_poison_t tpoison_queue[$];
  wz_clear_cmd_t  clear_queue  [$];

  int unsigned port_sent [Ports] = '{default: 0};
  int unsigned port_taken[Ports] = '{default: 0};
  int unsigned phase_sent [Ports] = '{default: 0};
  int unsigned phase_taken[Ports] = '{default: 0};
  int unsigned head_mismatches = 0;
  longint unsigned taken_cycle[Ports];

  always @(negedge clk) begin
    desc_valid = rst_n && desc_queue.size() != 0;
    if (desc_queue.size() != 0) desc_in = desc_queue[0];
    report_valid = rst_n && report_queue.size() != 0;
    if (report_queue.size() != 0) report = report_queue[0];
    cpoison_valid = rst_n && cpoison_queue.size() != 0;
    if (cpoison_queue.size() != 0) cpoison = cpoison_queue[0];
    tpoison_valid = rst_n && tpoison_queue.size() != 0;
    if (tpoison_queue.size() != 0) tpoison = tpoison_queue[0];
    clear_valid = rst_n && clear_queue.size() != 0;
    if (clear_queue.size() != 0) clear_cmd = clear_queue[0];
  end

  // Handshakes
  always @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready) begin
      if (desc_queue.size() == 0 || desc_in != desc_queue[0]) head_mismatches++;
      if (desc_queue.size() != 0) void'(desc_queue.pop_front());
      port_taken[PortDesc]++;
      taken_cycle[PortDesc] = cycle;
    end
    if (rst_n && report_valid && report_ready) begin
      if (report_queue.size() == 0 || report != report_queue[0]) head_mismatches++;
      if (report_queue.size() != 0) void'(report_queue.pop_front());
      port_taken[PortReport]++;
      taken_cycle[PortReport] = cycle;
    end
    if (rst_n && cpoison_valid && cpoison_ready) begin
      if (cpoison_queue.size() == 0 || cpoison != cpoison_queue[0]) head_mismatches++;
      if (cpoison_queue.size() != 0) void'(cpoison_queue.pop_front());
      port_taken[PortCachePoison]++;
      taken_cycle[PortCachePoison] = cycle;
    end
    if (rst_n && tpoison_valid && tpoison_ready) begin
      if (tpoison_queue.size() == 0 || tpoison != tpoison_queue[0]) head_mismatches++;
      if (tpoison_queue.size() != 0) void'(tpoison_queue.pop_front());
      port_taken[PortTtabPoison]++;
      taken_cycle[PortTtabPoison] = cycle;
    end
    if (rst_n && clear_valid && clear_ready) begin
      if (clear_queue.size() == 0 || clear_cmd != clear_queue[0]) head_mismatches++;
      if (clear_queue.size() != 0) void'(clear_queue.pop_front());
      port_taken[PortClear]++;
      taken_cycle[PortClear] = cycle;
    end
  end

  function automatic bit requests_waiting();
    return desc_queue.size() != 0 || report_queue.size() != 0 || cpoison_queue.size() != 0 ||
        tpoison_queue.size() != 0 || clear_queue.size() != 0;
  endfunction

  // Returns once the DUT has taken the port's requests up to the given count
  task automatic wait_taken(input int unsigned port, input int unsigned count);
    wait (port_taken[port] >= count);
  endtask

  task automatic offer_desc(input wz_desc_t d);
    desc_queue.push_back(d);
    port_sent[PortDesc]++;
  endtask

  task automatic drive_desc(input wz_desc_t d);
    offer_desc(d);
    wait_taken(PortDesc, port_sent[PortDesc]);
  endtask

  task automatic drive_report(input wz_hiz_report_t r);
    report_queue.push_back(r);
    port_sent[PortReport]++;
    wait_taken(PortReport, port_sent[PortReport]);
  endtask

  task automatic offer_cache_poison_request(input wz_hiz_poison_t p);
    cpoison_queue.push_back(p);
    port_sent[PortCachePoison]++;
  endtask

  task automatic drive_cache_poison(input wz_hiz_poison_t p);
    offer_cache_poison_request(p);
    wait_taken(PortCachePoison, port_sent[PortCachePoison]);
  endtask

  task automatic drive_ttab_poison(input wz_hiz_poison_t p);
    tpoison_queue.push_back(p);
    port_sent[PortTtabPoison]++;
    wait_taken(PortTtabPoison, port_sent[PortTtabPoison]);
  endtask

  task automatic drive_clear(input wz_clear_cmd_t c);
    clear_queue.push_back(c);
    port_sent[PortClear]++;
    wait_taken(PortClear, port_sent[PortClear]);
  endtask

  function automatic wz_hiz_poison_t poison_request(input int unsigned surface, input int unsigned x,
                                                    input int unsigned y);
    wz_hiz_poison_t p;
    p = '0;
    p.tile.surface = SURF_IDX_W'(surface);
    p.tile.tile_x = TILE_COORD_W'(x);
    p.tile.tile_y = TILE_COORD_W'(y);
    return p;
  endfunction

  function automatic wz_clear_cmd_t clear_request(input int unsigned surface, input int unsigned x0,
                                                  input int unsigned y0, input int unsigned x1,
                                                  input int unsigned y1, input logic [31:0] depth);
    wz_clear_cmd_t c;
    c = '0;
    c.surface = SURF_IDX_W'(surface);
    c.x0 = TILE_COORD_W'(x0);
    c.y0 = TILE_COORD_W'(y0);
    c.x1 = TILE_COORD_W'(x1);
    c.y1 = TILE_COORD_W'(y1);
    c.clear_depth = depth;
    return c;
  endfunction

  // Every request a phase sent must have been taken exactly once when the phase ends
  task automatic phase_end(input string phase);
    int unsigned waited;
    string counts;
    waited = 0;
    while (requests_waiting() && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    counts = "";
    for (int p = 0; p < Ports; p++) begin
      int unsigned sent;
      int unsigned taken;
      sent  = port_sent[p] - phase_sent[p];
      taken = port_taken[p] - phase_taken[p];
      check(taken == sent, $sformatf("%s: %0d %s sent, %0d taken", phase, sent, PortNames[p], taken));
      if (sent != 0 || taken != 0) counts = {counts, $sformatf(", %0d/%0d %s", taken, sent, PortNames[p])};
      phase_sent[p]  = port_sent[p];
      phase_taken[p] = port_taken[p];
    end
    check(head_mismatches == 0, $sformatf("%s: %0d requests taken that were not the queue head", phase,
                                          head_mismatches));
    head_mismatches = 0;
    $display("%s: taken/sent%s", phase, counts);

    // Answers of the memory and tile-table models
    waited = 0;
    while ((reads.size() != 0 || writes.size() != 0 || answers.size() != 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(read_beats_sent == fills_seen && write_responses_sent == writes_seen && answers_sent == lookups_taken,
          $sformatf("%s: %0d of %0d fill reads, %0d of %0d writes and %0d of %0d state lookups answered", phase,
                    read_beats_sent, fills_seen, write_responses_sent, writes_seen, answers_sent, lookups_taken));
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned store_next = 0;

  function automatic wz_draw_state_t random_draw(input int unsigned surface);
    wz_draw_state_t ds;
    ds = '0;
    ds.surface = SURF_IDX_W'(surface);
    ds.depth_test_en = $urandom_range(0, 9) != 0;
    ds.depth_write_en = $urandom_range(0, 3) != 0;
    ds.depth_func = wz_cmp_e'($urandom_range(0, 7));
    ds.reverse_z = $urandom_range(0, 1);
    ds.stencil_en = $urandom_range(0, 3) == 0;
    ds.bounds_en = $urandom_range(0, 5) == 0;
    ds.cons_depth = wz_cons_depth_e'($urandom_range(0, 2));
    ds.shader_writes_depth = $urandom_range(0, 4) == 0;
    ds.shader_discards = $urandom_range(0, 4) == 0;
    ds.front.write_mask = $urandom_range(0, 1) ? 8'hFF : 8'h00;
    ds.front.fail_op = wz_stencil_op_e'($urandom_range(0, 1) ? 0 : $urandom_range(0, 7));
    ds.front.depth_fail_op = wz_stencil_op_e'($urandom_range(0, 1) ? 0 : $urandom_range(0, 7));
    ds.back = ds.front;
    ds.bounds_min = $urandom_range(0, 32'h0040_0000);
    ds.bounds_max = ds.bounds_min + $urandom_range(0, 32'h00C0_0000);
    ds.viewport_min = f32_bits(real'($urandom_range(0, 400)) / 1000.0);
    ds.viewport_max = f32_bits(real'($urandom_range(600, 1000)) / 1000.0);
    return ds;
  endfunction

  function automatic wz_desc_t random_desc(input int unsigned surface, input int unsigned x,
                                            input int unsigned y, input int unsigned draw,
                                            input int unsigned center, input int unsigned spread);
    wz_desc_t d;
    int unsigned a;
    int unsigned b;
    d = '0;
    d.store_idx = STORE_IDX_W'(store_next++);
    d.tile_x = TILE_COORD_W'(x);
    d.tile_y = TILE_COORD_W'(y);
    d.surface = SURF_IDX_W'(surface);
    d.draw_idx = DRAW_IDX_W'(draw);
    d.format = surfaces[surface].format;
    a = center + $urandom_range(0, spread);
    b = center + $urandom_range(0, spread);
    if (a > 16'hFFFE) a = 16'hFFFE;
    if (b > 16'hFFFE) b = 16'hFFFE;
    d.range_lo = 16'((a < b) ? a : b);
    d.range_hi = 16'((a < b) ? b : a) + 16'($urandom_range(0, 1));
    // The tile front can cross the ends when the vertex range and the plane disagree
    if ($urandom_range(0, 30) == 0) begin
      d.range_lo = d.range_hi + 16'($urandom_range(1, 16));
    end
    d.quad_mask = '1;
    d.quad_count = 5'd16;
    d.sample_count = TILE_SAMPLE_CNT_W'($urandom_range(1, 512));
    d.test_mode = wz_test_mode_e'($urandom_range(0, 2));
    d.back_facing = $urandom_range(0, 1);
    d.full_cover = $urandom_range(0, 1);
    d.writes_depth = draw_states[draw].depth_test_en && draw_states[draw].depth_write_en;
    d.stencil_test = draw_states[draw].stencil_en;
    d.needs_tile = 1'b1;
    return d;
  endfunction

  task automatic send_desc(input int unsigned surface, input int unsigned x, input int unsigned y,
                           input int unsigned draw, input int unsigned center,
                           input int unsigned spread);
    drive_desc(random_desc(surface, x, y, draw, center, spread));
  endtask

  // A full-coverage EARLY writer of draw 12 or 13 with one to four packets of its tile behind
  localparam int unsigned MinPendCulls = 200;
  localparam int unsigned MinPendReports = 120;
  localparam wz_cmp_e DirectFuncs[4] = '{CMP_LESS, CMP_LEQUAL, CMP_GREATER, CMP_GEQUAL};

  int unsigned writer_bursts = 0;

  task automatic send_writer_burst(input int unsigned surface);
    wz_desc_t    d;
    int unsigned x;
    int unsigned y;
    int unsigned front;
    wz_cmp_e     func;
    x = $urandom_range(0, (1 << surfaces[surface].tiles_x_log2) - 1);
    y = $urandom_range(0, (1 << surfaces[surface].tiles_y_log2) - 1);
    func = effective_func(draw_states[12+surface]);

    // Writer range toward the side its compare keeps, so that it usually passes
    front = (func == CMP_LESS || func == CMP_LEQUAL) ? $urandom_range(0, 16'h6000) :
        $urandom_range(16'h8000, 16'hE000);
    d = random_desc(surface, x, y, 12 + surface, front, $urandom_range(0, 16'h800));
    d.test_mode = MODE_EARLY;
    d.full_cover = 1'b1;
    if (d.range_lo > d.range_hi) d.range_lo = d.range_hi;
    drive_desc(d);
    writer_bursts++;

    repeat ($urandom_range(1, 4)) begin
      int unsigned draw;
      case ($urandom_range(0, 2))
        0: draw = 12 + surface;
        1: draw = 14 + surface;
        default: draw = 2 * $urandom_range(0, 7) + surface;
      endcase
      if ($urandom_range(0, 2) == 0) @(posedge clk);
      drive_desc(random_desc(surface, x, y, draw, $urandom_range(0, 16'hE000), $urandom_range(0, 16'h2000)));
    end
  endtask

  // A LATE packet of draw 14 whose range lies inside the record, so it only takes a number
  task automatic send_late_inside(input int unsigned x, input int unsigned y, input logic [15:0] code);
    wz_desc_t d;
    d = '0;
    d.store_idx = STORE_IDX_W'(store_next++);
    d.tile_x = TILE_COORD_W'(x);
    d.tile_y = TILE_COORD_W'(y);
    d.surface = 2'd0;
    d.draw_idx = 4'd14;
    d.format = surfaces[0].format;
    d.range_lo = code;
    d.range_hi = code;
    d.quad_mask = '1;
    d.quad_count = 5'd16;
    d.test_mode = MODE_LATE;
    d.writes_depth = 1'b1;
    d.needs_tile = 1'b1;
    drive_desc(d);
  endtask

  task automatic send_marker();
    wz_desc_t d;
    d = '0;
    d.is_marker = 1'b1;
    d.marker_code = EVT_FENCE;
    d.marker_arg = 32'(store_next++);
    drive_desc(d);
  endtask

  task automatic send_report(input int unsigned surface, input int unsigned x, input int unsigned y,
                             input logic [15:0] lo, input logic [15:0] hi, input int unsigned seq);
    wz_hiz_report_t r;
    r = '0;
    r.tile.surface = SURF_IDX_W'(surface);
    r.tile.tile_x = TILE_COORD_W'(x);
    r.tile.tile_y = TILE_COORD_W'(y);
    r.range_lo = lo;
    r.range_hi = hi;
    r.seq = HIZ_SEQ_W'(seq);
    r.exact = 1'b1;
    drive_report(r);
  endtask

  task automatic drain(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    repeat (4) @(posedge clk);
    while ((requests_waiting() || expected_out.size() != 0 || expected_cull.size() != 0 || !idle) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "unit drains within the bound");
  endtask

  task automatic flush();
    flush_req <= 1'b1;
    @(posedge clk);
    flush_req <= 1'b0;
    fork
      begin : wait_done
        while (!flush_done) @(posedge clk);
      end
      begin : timeout
        repeat (20000) @(posedge clk);
        check(0, "flush done");
      end
    join_any
    disable fork;
    @(posedge clk);
  endtask

  // Memory after a flush holds the model's range for every touched tile
  // Surface invalidate, and the model forgets the surface's records
  task automatic invalidate_surface(input int unsigned surface);
    inval_idx   <= 2'(surface);
    inval_valid <= 1'b1;
    @(posedge clk);
    inval_valid <= 1'b0;
    while (!inval_done) @(posedge clk);
    foreach (model[k]) if ((k >> 24) == surface) model[k].present = 0;
    pend_drop_surface(surface);
  endtask

  task automatic check_memory(input string phase);
    int unsigned bad;
    bad = 0;
    foreach (model[key]) begin
      if (model[key].present) begin
        int unsigned surface;
        int unsigned index;
        logic [31:0] word;
        surface = key >> 24;
        index = key & 32'hFF_FFFF;
        word = memory_record(surfaces[surface].hiz_base, index);
        if (word != {model[key].hi, model[key].lo}) begin
          if (bad < 5)
            $display(
                "  %s: tile %0d of surface %0d memory %h model %h",
                phase,
                index,
                surface,
                word,
                {
                  model[key].hi, model[key].lo
                }
            );
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d records differ in memory after flush", phase, bad));
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    draw_states = '0;
    surfaces = '0;
    surfaces[0].format = FMT_D24S8;
    surfaces[0].tiles_x_log2 = 4'd4;
    surfaces[0].tiles_y_log2 = 4'd4;
    surfaces[0].hiz_base = HizBase0;
    surfaces[0].clear_depth = 32'h00FF_FFFF;
    surfaces[1].format = FMT_D16;
    surfaces[1].tiles_x_log2 = 4'd5;
    surfaces[1].tiles_y_log2 = 4'd3;
    surfaces[1].hiz_base = HizBase1;
    surfaces[1].clear_depth = 32'h0000_8000;
    surfaces[2].format = FMT_D24S8;
    surfaces[2].tiles_x_log2 = 4'd2;
    surfaces[2].tiles_y_log2 = 4'd2;
    surfaces[2].hiz_base = HizBaseQueue;
    surfaces[2].clear_depth = 32'h00FF_FFFF;
    for (int d = 0; d < DRAW_STATES; d++) draw_states[d] = random_draw(d % 2);

    // Full-coverage writers of surfaces 0 and 1, and the same tests without the write
    for (int s = 0; s < 2; s++) begin
      draw_states[12+s] = always_writer(SURF_IDX_W'(s));
      draw_states[12+s].depth_func = DirectFuncs[$urandom_range(0, 3)];
      draw_states[12+s].reverse_z = $urandom_range(0, 1);
      draw_states[14+s] = draw_states[12+s];
      draw_states[14+s].depth_write_en = 1'b0;
    end

    // Memory records and tile states: some raw with real ranges, some cleared
    for (int s = 0; s < 3; s++) begin
      int unsigned tiles;
      tiles = 1 << (surfaces[s].tiles_x_log2 + surfaces[s].tiles_y_log2);
      for (int i = 0; i < tiles; i++) begin
        logic [15:0] lo;
        logic [15:0] hi;
        lo = 16'($urandom_range(0, 16'hC000));
        hi = lo + 16'($urandom_range(0, 16'h3000));
        set_memory_record(surfaces[s].hiz_base, i, {hi, lo});
        tile_state[tile_key(s, i)] = $urandom_range(0, 2) ? TSTATE_RAW : TSTATE_CLEARED;
      end
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Phase 1: random tiles and draws, every compare function, hits under misses. Some packets
    // are full-coverage writers followed by packets of their tile, and most of their direct
    // ranges come back while the packets behind them still meet the provisional range.
    report_live = 1'b1;
    for (int n = 0; n < 3000; n++) begin
      int unsigned s;
      s = $urandom_range(0, 1);
      if ($urandom_range(0, 40) == 0) begin
        send_marker();
      end else if ($urandom_range(0, 5) == 0) begin
        send_writer_burst(s);
      end else begin
        int unsigned draw;
        draw = 2 * $urandom_range(0, 7) + s;
        send_desc(s, $urandom_range(0, (1 << surfaces[s].tiles_x_log2) - 1), $urandom_range(
                  0, (1 << surfaces[s].tiles_y_log2) - 1), draw, $urandom_range(0, 16'hE000),
                  $urandom_range(0, 16'h2000));
      end
      if ($urandom_range(0, 5) == 0) @(posedge clk);
    end
    drain(5000);
    begin
      int unsigned waited;
      waited = 0;
      while ((report_wait.size() != 0 || report_sending) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 5000, "direct reports of phase 1 returned");
    end
    report_live = 1'b0;
    drain(5000);
    $display("phase 1: %0d writer bursts, %0d direct ranges out, %0d returned, %0d given up as aged",
             writer_bursts, directs_out, live_reports_sent, live_reports_aged);
    $display("phase 1: %0d cull-pending descriptors, %0d reports met a provisional range (%0d at S3, %0d compared as a cull)",
             pend_out, pend_reports_model, pend_reports_tested, pend_reports_as_cull);
    check(pend_out >= MinPendCulls, $sformatf("phase 1 saw %0d provisional culls, at least %0d needed", pend_out,
                                              MinPendCulls));
    check(pend_reports_model >= MinPendReports, $sformatf(
          "phase 1 saw %0d reports meet a provisional range, at least %0d needed", pend_reports_model, MinPendReports));
    check(pend_reports_tested == pend_reports_model, $sformatf(
          "%0d reports tested against a provisional range, %0d expected", pend_reports_tested, pend_reports_model));
    check(culls > 0 && accepts > 0, $sformatf(
          "phase 1 saw %0d culls and %0d accepts", culls, accepts));
    check(fills_open_max >= 2, $sformatf("fills in flight reached %0d", fills_open_max));
    check(culled_counted == culls && accepted_counted == accepts, $sformatf(
          "counters %0d culled %0d accepted", culled_counted, accepted_counted));

    phase_end("phase 1");

    // Phase 2: reports against the writer number, including a stale one
    for (int n = 0; n < 300; n++) begin
      int unsigned keys[$];
      foreach (tiles_out[k]) if ((k >> 24) == 0) keys.push_back(k);
      if (keys.size() != 0) begin
        int unsigned k;
        int unsigned x;
        int unsigned y;
        logic [15:0] lo;
        k = keys[$urandom_range(0, keys.size()-1)];
        x = 0;
        y = 0;
        for (int i = 0; i < 4; i++) begin
          x |= ((k >> (2 * i)) & 1) << i;
          y |= ((k >> (2 * i + 1)) & 1) << i;
        end
        lo = 16'($urandom_range(0, 16'hC000));
        send_report(0, x, y, lo, lo + 16'($urandom_range(0, 16'h1000)), $urandom_range(0, 1
                    ) ? model[k].seq : $urandom_range(0, 15));
        if ($urandom_range(0, 1)) begin
          send_desc(0, x, y, 0, $urandom_range(0, 16'hE000), 16'h800);
        end
      end
    end
    drain(5000);

    // Direct ranges return as the depth cache would send them, late and in any order, so a
    // range whose writer has been passed by another must leave the record alone
    begin
      int unsigned direct_sent;
      direct_sent = 0;
      direct_out.shuffle();
      while (direct_out.size() != 0) begin
        wz_desc_t d;
        d = direct_out.pop_front();
        send_report(d.surface, d.tile_x, d.tile_y, d.direct_lo, d.direct_hi, d.hiz_seq);
        direct_sent++;
      end
      drain(5000);
      check(direct_sent > 0, $sformatf("%0d direct ranges sent back", direct_sent));
    end

    phase_end("phase 2");

    // Phase 3: flush, then memory must hold every record
    flush();
    drain(5000);
    check_memory("after flush");

    // A report alone must make a clean line dirty: a writer inside the record sets the
    // writer number without widening, then a matching report narrows the record
    draw_states[14] = '0;
    draw_states[14].depth_test_en = 1'b1;
    draw_states[14].depth_write_en = 1'b1;
    draw_states[14].depth_func = CMP_ALWAYS;
    for (int n = 0; n < 8; n++) begin
      int unsigned k;
      logic [15:0] mid;
      k = tile_key(0, spec_index(n, 7, 4, 4));
      if (model.exists(k) && model[k].present && model[k].lo < model[k].hi) begin
        mid = model[k].lo + ((model[k].hi - model[k].lo) >> 1);
        send_late_inside(n, 7, mid);
        drain(2000);
        send_report(0, n, 7, model[k].lo + 1, mid, model[k].seq);
      end
    end
    drain(2000);
    flush();
    drain(3000);
    check_memory("after reports on clean lines");

    phase_end("phase 3");

    // Phase 4: single-bit errors change nothing, double-bit errors poison one tile
    begin
      int unsigned corrected_before;
      int unsigned faults_before;
      longint unsigned start;
      int unsigned line;
      corrected_before = corrected_count;
      faults_before = faults_seen.size();
      // Tile (0,0) of surface 0 is at way 0 or another way of set 0; find its line by probing
      line = find_line(0, 0);
      if (line != 32'hFFFF_FFFF) begin
        inject(line, 0, 39'h1);
        send_desc(0, 0, 0, 0, 16'h4000, 16'h100);
        drain(2000);
        check(corrected_count == corrected_before + 1, "single-bit error corrected and counted");
        check(faults_seen.size() == faults_before, "single-bit error logs no fault");
        inject(line, 0, 39'h3);
        start = cycle;
        model[tile_key(0, 0)].lo = 16'hFFFF;
        model[tile_key(0, 0)].hi = 16'h0000;
        model[tile_key(0, 0)].seq_valid = 0;
        send_desc(0, 0, 0, 0, 16'h4000, 16'h100);
        drain(2000);
        check(faults_seen.size() == faults_before + 1, "double-bit error logs one fault record");
        if (faults_seen.size() == faults_before + 1) begin
          check(
              faults_seen[$].cause == FAULT_ECC_HIZ && faults_seen[$].tile_x == 0 && faults_seen[$].tile_y == 0 &&
                faults_seen[$].addr == HizBase0,
              "fault record names the tile");
          check(fault_cycles[$] - start <= 64, $sformatf(
                "fault logged within 64 cycles (%0d)", fault_cycles[$] - start));
        end
        check(
            updates_seen.size() != 0 && updates_seen[$].state == TSTATE_RAW && updates_seen[$].tile_x == 0 &&
              updates_seen[$].tile_y == 0,
            "poisoned tile set to RAW");
      end else begin
        check(0, "tile (0,0) resident for the error test");
      end
    end

    phase_end("phase 4");

    // Phase 4b: queue word errors on descriptors that wait at the queue head for their line fill
    begin
      int unsigned corrected_before;
      int unsigned faults_before;
      int unsigned updates_before;
      int unsigned index;
      corrected_before = corrected_count;
      faults_before = faults_seen.size();
      queue_flip(2, 0, 0, 2'b01);
      send_desc(2, 0, 0, 0, 16'h4000, 16'h100);
      drain(2000);
      check(queue_flips == 1, "single-bit queue flip applied");
      check(corrected_count == corrected_before + 1, "single-bit queue error corrected and counted");
      check(faults_seen.size() == faults_before, "single-bit queue error logs no fault");

      // The victim's line is installed in the model first, so that only its own record is poisoned
      index = spec_index(2, 2, 2, 2);
      model_touch(2, index, 1'b0);
      model[tile_key(2, index)].lo = 16'hFFFF;
      model[tile_key(2, index)].hi = 16'h0000;
      model[tile_key(2, index)].seq_valid = 0;
      updates_before = updates_seen.size();
      queue_flip(2, 2, 2, 2'b11);
      send_desc(2, 2, 2, 3, 16'h4000, 16'h100);
      drain(2000);
      check(queue_flips == 2, "double-bit queue flip applied");
      check(faults_seen.size() == faults_before + 1, "double-bit queue error logs one fault record");
      if (faults_seen.size() == faults_before + 1) begin
        check(faults_seen[$].cause == FAULT_ECC_STORE && faults_seen[$].surface == 2 && faults_seen[$].tile_x == 2 &&
                faults_seen[$].tile_y == 2 && faults_seen[$].draw_idx == 3 &&
                faults_seen[$].addr == HizBaseQueue + ADDR_W'(4 * index),
              $sformatf("queue fault record names the tile: cause %0d surface %0d tile %0d,%0d draw %0d addr %0h",
                        faults_seen[$].cause, faults_seen[$].surface, faults_seen[$].tile_x,
                        faults_seen[$].tile_y, faults_seen[$].draw_idx, faults_seen[$].addr));
        check(fault_cycles[$] >= queue_flip_pop_cycle && fault_cycles[$] - queue_flip_pop_cycle <= 64, $sformatf(
              "queue fault logged within 64 cycles of the pop (%0d)", fault_cycles[$] - queue_flip_pop_cycle));
      end
      check(updates_seen.size() == updates_before + 1 && updates_seen[$].state == TSTATE_RAW &&
              updates_seen[$].surface == 2 && updates_seen[$].tile_x == 2 && updates_seen[$].tile_y == 2,
            "tile of the failed queue word set to RAW");
    end

    phase_end("phase 4b");

    // Phase 4c: a queue word error on a descriptor of a resident tile whose record holds a writer
    // number. The descriptor waits behind another surface's line fill, so its own line is a hit.
    begin
      int unsigned faults_before;
      int unsigned index;
      int unsigned key;
      index = spec_index(3, 5, 4, 4);
      key   = tile_key(0, index);
      send_late_inside(3, 5, 16'h5000);
      drain(2000);
      check(model.exists(key) && model[key].seq_valid, "tile (3,5) of surface 0 holds a writer number");

      faults_before = faults_seen.size();
      invalidate_surface(1);
      read_latency = 200;
      send_desc(1, 3, 1, 1, 16'h1000, 16'h100);
      model[key].lo = 16'hFFFF;
      model[key].hi = 16'h0000;
      model[key].seq_valid = 0;
      queue_flip(0, 3, 5, 2'b11);
      send_desc(0, 3, 5, 0, 16'h4000, 16'h100);
      drain(3000);
      read_latency = 0;
      check(queue_flips == 3, "double-bit queue flip applied behind a fill");
      check(
          faults_seen.size() == faults_before + 1 && faults_seen[$].cause == FAULT_ECC_STORE &&
              faults_seen[$].surface == 0 && faults_seen[$].tile_x == 3 && faults_seen[$].tile_y == 5,
          "queue error behind a fill logs one fault record for its tile");
    end

    phase_end("phase 4c");

    // Phase 5: fill error poisons only the requesting tile, write-back error keeps the line
    begin
      longint unsigned addr;
      int unsigned updates_before;
      updates_before = updates_seen.size();
      invalidate_surface(1);
      addr = longint'(HizBase1);
      read_error_armed[addr] = 1;
      fail_next_fill[tile_key(1, 0)] = 1;
      send_desc(1, 0, 0, 1, 16'h1000, 16'h100);
      send_desc(1, 1, 0, 1, 16'h1000, 16'h100);
      drain(3000);
      check(
          updates_seen.size() == updates_before + 1 && updates_seen[$].surface == 1 &&
            updates_seen[$].tile_x == 0 && updates_seen[$].tile_y == 0,
          "fill error sets the requesting tile RAW");
      write_error_armed[addr] = 1;
      flush();
      flush();
      drain(3000);
      check_memory("after write error and second flush");
    end

    phase_end("phase 5");

    // Phase 6: poison requests, fast clear and abort
    begin
      drive_ttab_poison(poison_request(0, 3, 2));
      send_desc(0, 3, 2, 0, 16'h100, 16'h10);
      drive_cache_poison(poison_request(1, 9, 5));
      send_desc(1, 9, 5, 1, 16'h100, 16'h10);
      drain(3000);
      drive_clear(clear_request(0, 0, 0, 7, 3, 32'h0080_0000));
      pend_drop_surface(0);
      while (!clear_done) @(posedge clk);
      foreach (model[k]) begin
        if ((k >> 24) == 0 && model[k].present) begin
          int unsigned x;
          int unsigned y;
          x = 0;
          y = 0;
          for (int i = 0; i < 4; i++) begin
            x |= ((k >> (2 * i)) & 1) << i;
            y |= ((k >> (2 * i + 1)) & 1) << i;
          end
          if (x <= 7 && y <= 3) begin
            model[k].lo = 16'h8000;
            model[k].hi = 16'h8000;
            model[k].seq_valid = 0;
          end
        end
      end
      // Discarding abort: packets are tested, make no update, and are dropped unless culled
      abort_discard = 1'b1;
      send_desc(0, 1, 1, 14, 16'h4000, 16'h1000);
      for (int n = 0; n < 100; n++) begin
        send_desc(0, $urandom_range(0, 15), $urandom_range(0, 15), 2 * $urandom_range(0, 7),
                  $urandom_range(0, 16'hE000), 16'h1000);
      end
      drain(5000);
      check(drops > 0, "no packet dropped by the discarding abort");
      abort_discard = 1'b0;
      abort_mark <= 1'b1;
      @(posedge clk);
      abort_mark <= 1'b0;
      unreliable[0] = 1;
      unreliable[1] = 1;
      pend_drop_all();
      for (int n = 0; n < 300; n++) begin
        send_desc(0, $urandom_range(0, 15), $urandom_range(0, 15), 2 * $urandom_range(0, 7),
                  $urandom_range(0, 16'hE000), 16'h1000);
      end
      drain(5000);
      flush();
      drain(3000);
      check_memory("after poison, clear and abort");
    end

    phase_end("phase 6");

    // Phase 7: a surface commit that moves the surface while a dirty line's write-back fails.
    // The line is written again to its old address before the commit takes effect, and after
    // the last allowed try it is dropped; it never serves or reaches the new surface.
    commit_with_write_error(HizBase2, 0);
    commit_with_write_error(HizBase3, 1);

    phase_end("phase 7");

    // Phase 8: two uncorrectable records found by one line write-back are both logged and
    // both set RAW, and memory gets the poison code for each
    begin
      int unsigned line;
      int unsigned faults_before;
      int unsigned updates_before;
      bit seen[2];
      draw_states[13] = always_writer(2'd1);
      send_desc(1, 0, 0, 13, 16'h0002, 16'h0);
      send_desc(1, 1, 0, 13, 16'hFFF8, 16'h0);
      drain(3000);
      line = find_line_of(1, 0, 0);
      check(line != 32'hFFFF_FFFF && u_dut.meta_dirty_q[line], "line of tile (0,0) of surface 1 resident and dirty");
      if (line != 32'hFFFF_FFFF) begin
        faults_before  = faults_seen.size();
        updates_before = updates_seen.size();
        inject(line, spec_index(0, 0, 5, 3) % 8, 39'h3);
        inject(line, spec_index(1, 0, 5, 3) % 8, 39'h6);
        for (int t = 0; t < 2; t++) begin
          model[tile_key(1, spec_index(t, 0, 5, 3))].lo = 16'hFFFF;
          model[tile_key(1, spec_index(t, 0, 5, 3))].hi = 16'h0000;
          model[tile_key(1, spec_index(t, 0, 5, 3))].seq_valid = 0;
        end
        flush();
        drain(3000);
        check(faults_seen.size() == faults_before + 2, $sformatf(
              "two uncorrectable records in one write-back give %0d fault records", faults_seen.size() - faults_before));
        check(updates_seen.size() == updates_before + 2, $sformatf(
              "two uncorrectable records in one write-back give %0d tile-state updates",
              updates_seen.size() - updates_before));
        seen = '{0, 0};
        for (int i = faults_before; i < faults_seen.size(); i++) begin
          if (faults_seen[i].cause == FAULT_ECC_HIZ && faults_seen[i].surface == 1 && faults_seen[i].tile_y == 0 &&
              faults_seen[i].tile_x < 2) begin
            seen[faults_seen[i].tile_x] = 1;
          end
        end
        check(seen[0] && seen[1], "both tiles named by a HiZ fault record");
        seen = '{0, 0};
        for (int i = updates_before; i < updates_seen.size(); i++) begin
          if (updates_seen[i].state == TSTATE_RAW && updates_seen[i].surface == 1 && updates_seen[i].tile_y == 0 &&
              updates_seen[i].tile_x < 2) begin
            seen[updates_seen[i].tile_x] = 1;
          end
        end
        check(seen[0] && seen[1], "both tiles set RAW");
        check_memory("after two uncorrectable records in one write-back");
      end
    end

    phase_end("phase 8");

    // Phase 9: a flipped tag bit in either copy of a resident line is rewritten from the other
    // copy and counted once, and the line still serves its tiles and writes back to its address
    begin
      int unsigned line;
      int unsigned corrected_before;
      send_desc(1, 2, 0, 13, 16'h0004, 16'h0);
      drain(3000);
      line = find_line_of(1, 2, 0);
      check(line != 32'hFFFF_FFFF, "line of tile (2,0) of surface 1 resident");
      if (line != 32'hFFFF_FFFF) begin
        for (int copy = 0; copy < 2; copy++) begin
          corrected_before = corrected_count;
          u_dut.inject_tag_error(copy, line, 32'h1 << copy);
          repeat (Entries / 8 + 16) @(posedge clk);
          check(corrected_count == corrected_before + 1, $sformatf(
                "tag error in copy %0d counted %0d times", copy, corrected_count - corrected_before));
          check(u_dut.meta_tag_q[line] == ~u_dut.meta_tag_copy_q[line], $sformatf(
                "tag copy %0d rewritten from the other", copy));
        end
        u_dut.inject_tag_error(0, line, 32'h2);
        send_desc(1, 2, 0, 13, 16'h0003, 16'h0);
        send_desc(1, 0, 0, 13, 16'h0001, 16'h0);
        drain(3000);
        flush();
        drain(3000);
        check_memory("after tag errors in both copies");
      end
    end

    phase_end("phase 9");

    // Phase 10: two flips in one tag copy are corrected from the other copy. Two flips in both
    // copies of a dirty line leave no identity: one record with every field at 0, every surface
    // HiZ-unreliable, and the line never written back.
    begin
      int unsigned line;
      int unsigned corrected_before;
      int unsigned faults_before;
      int unsigned changed;
      logic [AXI_DATA_W-1:0] memory_before[longint unsigned];
      send_desc(1, 2, 0, 13, 16'h0004, 16'h0);
      drain(3000);
      line = find_line_of(1, 2, 0);
      check(line != 32'hFFFF_FFFF, "line of tile (2,0) of surface 1 resident for the double flips");
      if (line != 32'hFFFF_FFFF) begin
        corrected_before = corrected_count;
        u_dut.inject_tag_error(1, line, 32'h5);
        repeat (Entries / 8 + 16) @(posedge clk);
        check(corrected_count == corrected_before + 1, $sformatf(
              "double flip in one tag copy counted %0d times", corrected_count - corrected_before));
        check(u_dut.meta_tag_q[line] == ~u_dut.meta_tag_copy_q[line], "tag copy 1 rewritten after a double flip");
        flush();
        drain(3000);
        check_memory("after a double flip in one tag copy");

        // The range is pinned outside the record, because a crossed random range, or a record
        // that phase 1 already widened to it, would leave the line clean
        begin
          wz_desc_t d;
          model_rec_t r;
          r = model[tile_key(1, spec_index(2, 0, 5, 3))];
          d = random_desc(1, 2, 0, 13, 16'h0001, 16'h0);
          d.range_lo = (r.lo != 16'h0000) ? r.lo - 16'h1 : r.hi + 16'h1;
          d.range_hi = d.range_lo;
          check(r.lo != 16'h0000 || r.hi < 16'hFFFE, $sformatf("record of tile (2,0) [%h, %h] leaves room to widen",
                                                           r.lo, r.hi));
          drive_desc(d);
        end
        drain(3000);
        check(u_dut.meta_dirty_q[line], "line of tile (2,0) dirty before the flips in both copies");
        memory_before = memory;
        faults_before = faults_seen.size();
        u_dut.inject_tag_error(0, line, 32'h3);
        u_dut.inject_tag_error(1, line, 32'h3);
        repeat (64) @(posedge clk);
        check(faults_seen.size() == faults_before + 1, $sformatf(
              "flips in both tag copies gave %0d records", faults_seen.size() - faults_before));
        if (faults_seen.size() == faults_before + 1) begin
          check(faults_seen[faults_before].cause == FAULT_ECC_TAG && faults_seen[faults_before].addr == '0 &&
                faults_seen[faults_before].surface == '0 && faults_seen[faults_before].tile_x == '0 &&
                faults_seen[faults_before].tile_y == '0 && faults_seen[faults_before].draw_idx == '0,
                "record of a lost tag carries cause 11 and no other field");
        end
        check(u_dut.unreliable_q == '1, "every surface HiZ-unreliable after a lost tag");
        flush();
        drain(3000);
        changed = 0;
        foreach (memory[addr]) begin
          if (!memory_before.exists(addr) || memory_before[addr] != memory[addr]) changed++;
        end
        check(changed == 0, $sformatf("%0d HiZ lines written after the tag was lost", changed));
      end
    end

    phase_end("phase 10");
    check(writer_count_out == HIZ_SEQ_W'(writer_count % (1 << SeqW)), $sformatf(
          "writer count %0d at the depth cache port, %0d writers passed", writer_count_out, writer_count));
    // Phase 11: a line fill asks for the requesting tile's state first. When that answer is
    // poisoned, only the requesting tile is installed, with the poison code, and no other tile
    // is looked up. A poisoned answer for another tile installs the poison code for that tile.
    begin
      int unsigned key;
      int unsigned updates_before;
      int unsigned index;
      invalidate_surface(1);
      state_poisoned[tile_key(1, 1)] = 1;
      lookups_seen.delete();
      updates_before = updates_seen.size();
      send_desc(1, 1, 0, 1, 16'h1000, 16'h100);
      drain(3000);
      check(lookups_seen.size() == 1 && lookups_seen[0] == tile_key(1, 1), $sformatf(
            "poisoned requesting tile looked up alone (%0d lookups)", lookups_seen.size()));
      check(updates_seen.size() == updates_before + 1 && updates_seen[$].surface == 1 &&
              updates_seen[$].tile_x == 1 && updates_seen[$].tile_y == 0,
            "poisoned requesting tile set RAW");
      index = spec_index(0, 2, 5, 3);
      check(index == 8, "tile (0,2) of surface 1 opens line 1");
      state_poisoned[tile_key(1, spec_index(0, 3, 5, 3))] = 1;
      lookups_seen.delete();
      send_desc(1, 0, 2, 1, 16'h1000, 16'h100);
      drain(3000);
      check(lookups_seen.size() == 8 && lookups_seen[0] == tile_key(1, index), $sformatf(
            "line looked up from its requesting tile (%0d lookups)", lookups_seen.size()));
      flush();
      drain(3000);
      key = tile_key(1, spec_index(0, 3, 5, 3));
      check(model.exists(key) && model[key].present && model[key].lo == 16'hFFFF,
            "poisoned tile of the line installed with the poison code");
      check_memory("after poisoned tile-state answers");
      state_poisoned.delete();
    end

    phase_end("phase 11");

    // Phase 12: every HiZ write fails. A flush keeps the 8 dirty lines of one set, and a miss in
    // that set writes one of them again until its fourth failed write drops it and marks its
    // surface HiZ-unreliable.
    begin
      int unsigned kept_lines[$];
      int unsigned tiles_x[8];
      int unsigned tiles_y[8];
      int unsigned dropped;
      surfaces[3].format = FMT_D16;
      surfaces[3].tiles_x_log2 = 4'd5;
      surfaces[3].tiles_y_log2 = 4'd5;
      surfaces[3].hiz_base = HizBaseWide;
      surfaces[3].clear_depth = 32'h0000_8000;
      repeat (4) @(posedge clk);
      drive_clear(clear_request(3, 0, 0, 31, 31, 32'h0000_8000));
      pend_drop_surface(3);
      while (!clear_done) @(posedge clk);
      @(posedge clk);
      check(!u_dut.unreliable_q[3], "surface 3 reliable after its whole-surface clear");
      unreliable[3] = 0;
      for (int k = 0; k < 8; k++) begin
        for (int y = 0; y < 32; y++) begin
          for (int x = 0; x < 32; x++) begin
            if (spec_index(x, y, 5, 5) == 128 * k) begin
              tiles_x[k] = x;
              tiles_y[k] = y;
            end
          end
        end
        send_desc(3, tiles_x[k], tiles_y[k], 1, 16'h1000, 16'h100);
        drain(3000);
      end
      for (int k = 0; k < 8; k++) begin
        int unsigned line;
        line = find_line_of(3, tiles_x[k], tiles_y[k]);
        check(line != 32'hFFFF_FFFF && u_dut.meta_dirty_q[line], $sformatf("line %0d of the set resident and dirty", k));
        kept_lines.push_back(line);
      end
      write_error_every = 1'b1;
      flush();
      foreach (kept_lines[k]) begin
        check(u_dut.meta_held_q[kept_lines[k]], $sformatf("line %0d kept after its failed flush write", k));
      end
      send_desc(1, 0, 0, 1, 16'h1000, 16'h100);
      drain(20000);
      check(find_line_of(1, 0, 0) != 32'hFFFF_FFFF, "miss in a set of kept lines installs its line");
      dropped = 0;
      for (int k = 0; k < 8; k++) begin
        longint unsigned addr;
        addr = longint'(HizBaseWide) + longint'(128 * k / 8) * 32;
        if (find_line_of(3, tiles_x[k], tiles_y[k]) == 32'hFFFF_FFFF) begin
          dropped++;
          check(write_errors_at.exists(addr) && write_errors_at[addr] == InvalTries, $sformatf(
                "dropped line %0d failed %0d writes", k, write_errors_at.exists(addr) ? write_errors_at[addr] : 0));
        end
      end
      check(dropped == 1, $sformatf("%0d kept lines dropped", dropped));
      check(u_dut.unreliable_q[3], "surface of the dropped line HiZ-unreliable");
      unreliable[3] = 1;
      write_error_every = 1'b0;
      foreach (model[k]) if ((k >> 24) == 3) model[k].present = 0;
      flush();
      drain(3000);
      check_memory("after a line dropped for failed writes");
    end

    phase_end("phase 12");

    // Phase 13: memory holds fill reads back while a lower fill slot starts to wait. The line
    // offered first stays offered, unchanged, and is read first.
    begin
      int unsigned tiles_x[3];
      int unsigned tiles_y[3];
      longint unsigned line_addr[3];
      int unsigned waited;
      int unsigned reads_before;
      flush();
      drain(3000);
      invalidate_surface(0);
      for (int k = 0; k < 3; k++) begin
        for (int y = 0; y < 16; y++) begin
          for (int x = 0; x < 16; x++) begin
            if (spec_index(x, y, 4, 4) == 8 * k + 3) begin
              tiles_x[k] = x;
              tiles_y[k] = y;
            end
          end
        end
        line_addr[k] = longint'(surfaces[0].hiz_base) + longint'(k) * 32;
      end
      read_latency = 60;
      reads_before = fills_seen;
      send_desc(0, tiles_x[0], tiles_y[0], 0, 16'h4000, 16'h1000);
      waited = 0;
      while (fills_seen == reads_before && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      check(fills_seen == reads_before + 1, "first line read taken before the hold");
      read_hold <= 1'b1;
      send_desc(0, tiles_x[1], tiles_y[1], 2, 16'h4000, 16'h1000);

      // The first line installs and frees its slot while the second line's read waits
      waited = 0;
      while ((expected_out.size() > 1 || u_dut.u_mem.busy[0]) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      check(u_dut.u_mem.busy == 4'b0010 && u_dut.u_mem.request_q == 4'b0010, $sformatf(
            "second line waits in slot 1 alone (busy %b, requests %b)", u_dut.u_mem.busy,
            u_dut.u_mem.request_q));
      send_desc(0, tiles_x[2], tiles_y[2], 4, 16'h4000, 16'h1000);
      repeat (16) @(posedge clk);
      check(u_dut.u_mem.request_q == 4'b0011, $sformatf(
            "third line waits in the lower slot 0 (requests %b)", u_dut.u_mem.request_q));
      reads_taken.delete();
      read_hold <= 1'b0;
      drain(3000);
      check(reads_taken.size() == 2 && reads_taken[0] == line_addr[1] && reads_taken[1] == line_addr[2],
            $sformatf("held line read first (%0d reads, first %h)", reads_taken.size(),
                      (reads_taken.size() != 0) ? reads_taken[0] : 0));
      read_latency = 0;
      flush();
      drain(3000);
      check_memory("after fill reads held back");
    end
    check(rd_wait_checks > 0, $sformatf("%0d cycles of a waiting fill request checked", rd_wait_checks));

    phase_end("phase 13");

    // Phase 14: a depth-cache poison request marks the descriptors of its tile held anywhere in HiZ
    drain(3000);
    poison_marks_held();
    poison_marks_in_flight();

    phase_end("phase 14");

    // Phase 15: a line that holds poison codes is dropped after failed writes, and its poisoned
    // tile is installed poisoned again until a fast clear covers it
    lost_poison_line();

    phase_end("phase 15");

    // Phase 16: acceptance is counted as a descriptor leaves, after any poison mark
    accepted_after_mark();

    phase_end("phase 16");

    // Phase 17: provisional culls behind full-coverage writers and their give-up rules
    provisional_culls();

    phase_end("phase 17");

    // Phase 18: direct reports that meet the provisional range of their tile
    reports_on_provisional_ranges();

    phase_end("phase 18");

    $display("hit latency %0d cycles from descriptor taken to descriptor out", min_latency);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // ===========================================================================
  // Provisional culls
  // ===========================================================================

  // An EARLY packet of surface 3 with a given range, mode and coverage
  task automatic send_exact(input int unsigned index, input int unsigned draw, input logic [15:0] lo,
                            input logic [15:0] hi, input wz_test_mode_e mode, input bit full);
    wz_desc_t d;
    d = '0;
    for (int y = 0; y < 32; y++) begin
      for (int x = 0; x < 32; x++) begin
        if (spec_index(x, y, 5, 5) == index) begin
          d.tile_x = TILE_COORD_W'(x);
          d.tile_y = TILE_COORD_W'(y);
        end
      end
    end
    d.store_idx = STORE_IDX_W'(store_next++);
    d.surface = 2'd3;
    d.draw_idx = DRAW_IDX_W'(draw);
    d.format = surfaces[3].format;
    d.range_lo = lo;
    d.range_hi = hi;
    d.quad_mask = '1;
    d.quad_count = 5'd16;
    d.sample_count = TILE_SAMPLE_CNT_W'(256);
    d.test_mode = mode;
    d.full_cover = full;
    d.writes_depth = draw_states[draw].depth_test_en && draw_states[draw].depth_write_en;
    d.needs_tile = 1'b1;
    drive_desc(d);
  endtask

  // Surface 3 is cleared to 0x8000, so a near writer is accepted and sets the provisional range
  // [0x1000, 0x1000], which a packet behind it at 0x4000 fails against while the widened record
  // [0x1000, 0x8000] does not cull it
  localparam logic [15:0] Near = 16'h1000;
  localparam logic [15:0] Mid = 16'h4000;

  task automatic expect_pending(input string what, input int unsigned pend_before, input int unsigned count);
    drain(3000);
    check(pend_out - pend_before == count, $sformatf("%s: %0d cull-pending descriptors, expected %0d", what,
                                                pend_out - pend_before, count));
  endtask

  task automatic provisional_culls();
    int unsigned pend_before;
    int unsigned culls_before;
    int unsigned counted_before;
    int unsigned key;
    draw_states[12] = always_writer(2'd3);
    draw_states[12].depth_func = CMP_LESS;
    draw_states[13] = draw_states[12];
    draw_states[13].depth_write_en = 1'b0;
    out_always <= 1'b1;

    // Packets right behind the writer, in EARLY, EARLY_REJECT and LATE mode
    pend_before = pend_out;
    counted_before = culled_counted;
    send_exact(12'h181, 12, Near, Near, MODE_EARLY, 1'b1);
    send_exact(12'h181, 13, Mid, Mid + 16'h800, MODE_EARLY, 1'b0);
    send_exact(12'h181, 13, Mid, Mid + 16'h800, MODE_EARLY_REJECT, 1'b0);
    send_exact(12'h181, 13, Mid, Mid + 16'h800, MODE_LATE, 1'b0);
    send_exact(12'h181, 12, Mid, Mid + 16'h800, MODE_EARLY, 1'b1);
    expect_pending("behind a full-coverage writer", pend_before, 3);
    check(culled_counted == counted_before, "provisional culls are not counted as culled by HiZ");

    // A second writer widens the provisional range, so a packet in front of it is not culled
    pend_before = pend_out;
    send_exact(12'h18A, 12, Near, Near, MODE_EARLY, 1'b1);
    send_exact(12'h18A, 12, 16'h6000, 16'h7000, MODE_LATE, 1'b0);
    send_exact(12'h18A, 13, 16'h5000, 16'h5800, MODE_EARLY, 1'b0);
    send_exact(12'h18A, 13, 16'h7800, 16'h7900, MODE_EARLY, 1'b0);
    expect_pending("after a widening writer", pend_before, 1);

    // A poison request gives the range up
    pend_before = pend_out;
    send_exact(12'h193, 12, Near, Near, MODE_EARLY, 1'b1);
    drain(3000);
    poison_tile(3, tile_x_of(12'h193), tile_y_of(12'h193));
    send_exact(12'h193, 13, Mid, Mid + 16'h800, MODE_EARLY, 1'b0);
    expect_pending("after a poison request", pend_before, 0);

    // A fast clear of the tile rewrites its samples, so the range must go with the record
    pend_before = pend_out;
    send_exact(12'h19C, 12, Near, Near, MODE_EARLY, 1'b1);
    drain(3000);
    clear_surface3(tile_x_of(12'h19C), tile_y_of(12'h19C), tile_x_of(12'h19C), tile_y_of(12'h19C));
    key = tile_key(3, 12'h19C);
    model[key].lo = 16'h8000;
    model[key].hi = 16'h8000;
    model[key].seq_valid = 0;
    send_exact(12'h19C, 13, Mid, Mid + 16'h800, MODE_EARLY, 1'b0);
    expect_pending("after a fast clear", pend_before, 0);

    // The writer's own direct report narrows the record, which then culls in its own right
    pend_before = pend_out;
    culls_before = culls;
    send_exact(12'h1AE, 12, Near, Near, MODE_EARLY, 1'b1);
    drain(3000);
    key = tile_key(3, 12'h1AE);
    send_report(3, tile_x_of(12'h1AE), tile_y_of(12'h1AE), Near, Near, model[key].seq);
    send_exact(12'h1AE, 13, Mid, Mid + 16'h800, MODE_EARLY, 1'b0);
    expect_pending("after the writer's report", pend_before, 0);
    check(culls - culls_before == 1, $sformatf("%0d culls against the narrowed record", culls - culls_before));

    // A writer of another tile with the same low index bits takes the slot
    pend_before = pend_out;
    send_exact(12'h1B7, 12, Near, Near, MODE_EARLY, 1'b1);
    send_exact(12'h1D7, 12, Near, Near, MODE_EARLY, 1'b1);
    send_exact(12'h1B7, 13, Mid, Mid + 16'h800, MODE_EARLY, 1'b0);
    send_exact(12'h1D7, 13, Mid, Mid + 16'h800, MODE_EARLY, 1'b0);
    expect_pending("after a slot replacement", pend_before, 1);

    // A surface marked HiZ-unreliable gives its ranges up
    pend_before = pend_out;
    send_exact(12'h1A5, 12, Near, Near, MODE_EARLY, 1'b1);
    drain(3000);
    unreliable_mark <= 4'b1000;
    @(posedge clk);
    unreliable_mark <= '0;
    unreliable[3] = 1;
    @(posedge clk);
    send_exact(12'h1A5, 13, Mid, Mid + 16'h800, MODE_EARLY, 1'b0);
    expect_pending("on a HiZ-unreliable surface", pend_before, 0);
    invalidate_surface(3);
    clear_surface3(0, 0, 31, 31);
    unreliable[3] = 0;
    send_exact(12'h1A5, 13, Mid, Mid + 16'h800, MODE_EARLY, 1'b0);
    expect_pending("after the surface is reliable again", pend_before, 0);

    out_always <= 1'b0;
    $display("provisional culls: %0d cull-pending descriptors out", pend_out);
  endtask

  // ===========================================================================
  // Direct reports on provisional ranges
  // ===========================================================================

  int unsigned fate_culls = 0;
  int unsigned fate_accepts = 0;

  task automatic send_tracked(output int store, input int unsigned index, input int unsigned draw,
                              input logic [15:0] lo, input logic [15:0] hi, input bit full);
    store = int'(STORE_IDX_W'(store_next));
    send_exact(index, draw, lo, hi, MODE_EARLY, full);
  endtask

  task automatic expect_fate(input string what, input int store, input bit culled, input bit pending,
                             input bit accepted, input bit poisoned);
    if (culled) begin
      fate_culls++;
      check(culls_seen.exists(store) && !outputs_seen.exists(store), $sformatf(
            "%s: store %0d culled by HiZ (culled %0d, left %0d)", what, store, culls_seen.exists(store),
            outputs_seen.exists(store)));
    end else begin
      if (accepted) fate_accepts++;
      check(outputs_seen.exists(store) && !culls_seen.exists(store), $sformatf(
            "%s: store %0d left for the depth cache (culled %0d, left %0d)", what, store, culls_seen.exists(store),
            outputs_seen.exists(store)));
      if (outputs_seen.exists(store)) begin
        wz_desc_t d;
        d = outputs_seen[store];
        check(d.cull_pending == pending && d.hiz_accept == accepted && d.poisoned == poisoned, $sformatf(
              "%s: store %0d left cull-pending %0d accepted %0d poisoned %0d, expected %0d %0d %0d", what, store,
              d.cull_pending, d.hiz_accept, d.poisoned, pending, accepted, poisoned));
      end
    end
  endtask

  task automatic expect_direct(input string what, input int store, input bit direct, input logic [15:0] lo,
                               input logic [15:0] hi);
    if (outputs_seen.exists(store)) begin
      wz_desc_t d;
      d = outputs_seen[store];
      check(d.direct_update == direct && (!direct || (d.direct_lo == lo && d.direct_hi == hi)), $sformatf(
            "%s: store %0d direct %0d [%h, %h], expected %0d [%h, %h]", what, store, d.direct_update, d.direct_lo,
            d.direct_hi, direct, lo, hi));
    end
  endtask

  function automatic int unsigned number_of(input int store);
    return outputs_seen.exists(store) ? int'(outputs_seen[store].hiz_seq) : 32'hFFFF_FFFF;
  endfunction

  task automatic expect_number(input string what, input int store, input int unsigned number);
    check(number_of(store) == number, $sformatf("%s: store %0d carries writer %0d, expected %0d", what, store,
                                                number_of(store), number));
  endtask

  task automatic wait_out(input int store);
    int unsigned waited;
    waited = 0;
    while (!outputs_seen.exists(store) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic report_tile(input int unsigned index, input logic [15:0] lo, input logic [15:0] hi,
                             input int unsigned number);
    send_report(3, tile_x_of(index), tile_y_of(index), lo, hi, number);
  endtask

  // Surface 3 tiles with records [0x2000, 0x9000], except tile 4 at [0x0000, 0x3000], in
  // different lines and provisional slots. Draw 0 is the writer, so a report at the test stage
  // is judged with draw 0's compare and empty descriptor fields.
  localparam int unsigned ReportTiles[6] = '{12'h208, 12'h211, 12'h21A, 12'h223, 12'h22C, 12'h235};
  localparam int unsigned FillLatency = 300;

  task automatic reports_on_provisional_ranges();
    int unsigned tested_before;
    int unsigned as_cull_before;
    int unsigned culled_before;
    int unsigned accepted_before;
    int unsigned number;
    int w;
    int v;
    int a;
    int b;
    int c;
    int e;
    int unsigned t;
    drain(3000);
    invalidate_surface(3);
    foreach (ReportTiles[i]) begin
      t = ReportTiles[i];
      set_memory_record(surfaces[3].hiz_base, t, (i == 4) ? 32'h3000_0000 : 32'h9000_2000);
      tile_state[tile_key(3, t)] = TSTATE_RAW;
    end
    draw_states[0] = always_writer(2'd3);
    draw_states[0].depth_func = CMP_LESS;
    draw_states[1] = always_writer(2'd3);
    draw_states[1].depth_test_en = 1'b0;
    draw_states[1].depth_write_en = 1'b0;
    draw_states[2] = draw_states[0];
    draw_states[2].depth_write_en = 1'b0;
    draw_states[3] = always_writer(2'd3);
    draw_states[4] = draw_states[2];
    draw_states[4].depth_func = CMP_GEQUAL;
    outputs_seen.delete();
    culls_seen.delete();
    record_outputs = 1'b1;
    out_always <= 1'b1;
    fate_culls = 0;
    fate_accepts = 0;
    tested_before = pend_reports_tested;
    as_cull_before = pend_reports_as_cull;
    culled_before = culled_counted;
    accepted_before = accepted_counted;

    // Writer at depth 0, a packet with the depth test off and one behind the range, then the
    // writer's report one fill latency later
    t = ReportTiles[0];
    send_tracked(w, t, 0, 16'h0000, 16'h0000, 1'b1);
    send_tracked(a, t, 1, 16'h5000, 16'h5000, 1'b1);
    send_tracked(b, t, 2, 16'h3000, 16'h3800, 1'b0);
    drain(3000);
    number = number_of(w);
    repeat (FillLatency) @(posedge clk);
    report_tile(t, 16'h0000, 16'h0000, number);
    send_tracked(c, t, 2, 16'h3000, 16'h3800, 1'b0);
    drain(3000);
    expect_fate("matching report, writer", w, 0, 0, 1, 0);
    expect_direct("matching report, writer", w, 1, 16'h0000, 16'h0000);
    expect_fate("matching report, depth test off", a, 0, 0, 1, 0);
    expect_direct("matching report, depth test off", a, 0, '0, '0);
    expect_number("matching report, depth test off", a, number);
    expect_fate("matching report, behind the range", b, 0, 1, 0, 0);
    expect_number("matching report, behind the range", b, number);
    expect_fate("matching report, after it", c, 1, 0, 0, 0);

    // A stale number leaves the range held, and the writer's own number gives it up
    t = ReportTiles[1];
    send_tracked(w, t, 0, 16'h0000, 16'h0000, 1'b1);
    drain(3000);
    number = number_of(w);
    report_tile(t, 16'h0000, 16'h0000, (number + (1 << SeqW) - 1) % (1 << SeqW));
    send_tracked(b, t, 2, 16'h3000, 16'h3800, 1'b0);
    drain(3000);
    repeat (FillLatency) @(posedge clk);
    report_tile(t, 16'h0000, 16'h0000, number);
    send_tracked(c, t, 2, 16'h3000, 16'h3800, 1'b0);
    drain(3000);
    expect_fate("stale report, writer", w, 0, 0, 1, 0);
    expect_fate("stale report, after it", b, 0, 1, 0, 0);
    expect_fate("stale report, after the matching one", c, 1, 0, 0, 0);

    // A second writer widens the range and takes the record, so the first writer's report is
    // stale. The second writer's exact report narrows the record, which then culls.
    t = ReportTiles[2];
    send_tracked(w, t, 0, 16'h0000, 16'h0000, 1'b1);
    send_tracked(v, t, 3, 16'h4000, 16'h5000, 1'b0);
    drain(3000);
    number = number_of(w);
    expect_number("widened range, second writer", v, (number + 1) % (1 << SeqW));
    expect_direct("widened range, second writer", v, 0, '0, '0);
    repeat (FillLatency) @(posedge clk);
    report_tile(t, 16'h0000, 16'h0000, number);
    send_tracked(b, t, 2, 16'h6000, 16'h7000, 1'b0);
    send_tracked(e, t, 2, 16'h4800, 16'h4900, 1'b0);
    drain(3000);
    report_tile(t, 16'h0000, 16'h5000, number_of(v));
    send_tracked(c, t, 2, 16'h6000, 16'h7000, 1'b0);
    drain(3000);
    expect_fate("widened range, first writer", w, 0, 0, 1, 0);
    expect_fate("widened range, second writer", v, 0, 0, 1, 0);
    expect_fate("widened range, behind it", b, 0, 1, 0, 0);
    expect_fate("widened range, inside it", e, 0, 0, 0, 0);
    expect_fate("widened range, after the second report", c, 1, 0, 0, 0);

    // A poison request between the writer and its report gives the range up, and the report
    // then finds a poisoned record
    t = ReportTiles[3];
    send_tracked(w, t, 0, 16'h0000, 16'h0000, 1'b1);
    send_tracked(b, t, 2, 16'h3000, 16'h3800, 1'b0);
    drain(3000);
    number = number_of(w);
    poison_tile(3, tile_x_of(t), tile_y_of(t));
    drain(3000);
    report_tile(t, 16'h0000, 16'h0000, number);
    send_tracked(c, t, 2, 16'h3000, 16'h3800, 1'b0);
    drain(3000);
    expect_fate("poison between, writer", w, 0, 0, 1, 0);
    expect_fate("poison between, before the request", b, 0, 1, 0, 0);
    expect_fate("poison between, after the report", c, 0, 0, 0, 1);

    // GEQUAL writer on a record that reaches 0, reported as soon as it leaves
    draw_states[0].depth_func = CMP_GEQUAL;
    t = ReportTiles[4];
    send_tracked(w, t, 0, 16'h5000, 16'h5000, 1'b1);
    send_tracked(b, t, 4, 16'h1000, 16'h2000, 1'b0);
    wait_out(w);
    report_tile(t, 16'h5000, 16'h5000, number_of(w));
    drain(3000);
    send_tracked(c, t, 4, 16'h1000, 16'h2000, 1'b0);
    send_tracked(e, t, 4, 16'h5000, 16'h6000, 1'b0);
    drain(3000);
    expect_fate("GEQUAL writer", w, 0, 0, 1, 0);
    expect_direct("GEQUAL writer", w, 1, 16'h5000, 16'h5000);
    expect_fate("GEQUAL writer, behind the range", b, 0, 1, 0, 0);
    expect_fate("GEQUAL writer, after its report", c, 1, 0, 0, 0);
    expect_fate("GEQUAL writer, in front after its report", e, 0, 0, 1, 0);
    draw_states[0].depth_func = CMP_LESS;

    // A second full-coverage writer sets the range again, so only its own report gives it up
    t = ReportTiles[5];
    send_tracked(w, t, 0, 16'h1000, 16'h1000, 1'b1);
    send_tracked(v, t, 0, 16'h0800, 16'h0800, 1'b1);
    drain(3000);
    report_tile(t, 16'h1000, 16'h1000, number_of(w));
    send_tracked(b, t, 2, 16'h0C00, 16'h0D00, 1'b0);
    drain(3000);
    report_tile(t, 16'h0800, 16'h0800, number_of(v));
    send_tracked(c, t, 2, 16'h0C00, 16'h0D00, 1'b0);
    drain(3000);
    expect_fate("second direct writer, first", w, 0, 0, 1, 0);
    expect_direct("second direct writer, first", w, 1, 16'h1000, 16'h1000);
    expect_fate("second direct writer", v, 0, 0, 1, 0);
    expect_direct("second direct writer", v, 1, 16'h0800, 16'h0800);
    expect_number("second direct writer", v, (number_of(w) + 1) % (1 << SeqW));
    expect_fate("second direct writer, behind its range", b, 0, 1, 0, 0);
    expect_fate("second direct writer, after its report", c, 1, 0, 0, 0);

    // Counters and the records in memory
    check(culled_counted - culled_before == fate_culls, $sformatf(
          "culled-tile counter %0d, HiZ culls %0d", culled_counted - culled_before, fate_culls));
    check(accepted_counted - accepted_before == fate_accepts, $sformatf(
          "accepted-tile counter %0d, accepted descriptors %0d", accepted_counted - accepted_before, fate_accepts));
    check(pend_reports_tested - tested_before == 8, $sformatf(
          "%0d reports tested against a held provisional range, 8 sent", pend_reports_tested - tested_before));
    record_outputs = 1'b0;
    out_always <= 1'b0;
    flush();
    drain(3000);
    check(memory_record(surfaces[3].hiz_base, ReportTiles[0]) == 32'h0000_0000, $sformatf(
          "record after a matching report %h", memory_record(surfaces[3].hiz_base, ReportTiles[0])));
    check(memory_record(surfaces[3].hiz_base, ReportTiles[1]) == 32'h0000_0000, $sformatf(
          "record after a stale and a matching report %h", memory_record(surfaces[3].hiz_base, ReportTiles[1])));
    check(memory_record(surfaces[3].hiz_base, ReportTiles[2]) == 32'h5000_0000, $sformatf(
          "record after a widening writer's report %h", memory_record(surfaces[3].hiz_base, ReportTiles[2])));
    check(memory_record(surfaces[3].hiz_base, ReportTiles[3]) == 32'h0000_FFFF, $sformatf(
          "record after a poison request %h", memory_record(surfaces[3].hiz_base, ReportTiles[3])));
    check(memory_record(surfaces[3].hiz_base, ReportTiles[4]) == 32'h5000_5000, $sformatf(
          "record after a GEQUAL writer's report %h", memory_record(surfaces[3].hiz_base, ReportTiles[4])));
    check(memory_record(surfaces[3].hiz_base, ReportTiles[5]) == 32'h0800_0800, $sformatf(
          "record after the second direct writer's report %h", memory_record(surfaces[3].hiz_base, ReportTiles[5])));
    check_memory("after reports on provisional ranges");
    $display("reports on provisional ranges: %0d tested against a held range, %0d compared as a cull",
             pend_reports_tested - tested_before, pend_reports_as_cull - as_cull_before);
  endtask

  function automatic int unsigned tile_x_of(input int unsigned index);
    for (int y = 0; y < 32; y++) for (int x = 0; x < 32; x++) if (spec_index(x, y, 5, 5) == index) return x;
    return 0;
  endfunction

  function automatic int unsigned tile_y_of(input int unsigned index);
    for (int y = 0; y < 32; y++) for (int x = 0; x < 32; x++) if (spec_index(x, y, 5, 5) == index) return y;
    return 0;
  endfunction

  // ===========================================================================
  // Poison marks
  // ===========================================================================

  // A LATE packet that writes no depth is neither culled, accepted nor a writer, so its
  // verdict is the same whether it is tested before or after its tile is poisoned
  function automatic wz_desc_t late_plain(input int unsigned x, input int unsigned y);
    wz_desc_t d;
    d = '0;
    d.store_idx = STORE_IDX_W'(store_next++);
    d.tile_x = TILE_COORD_W'(x);
    d.tile_y = TILE_COORD_W'(y);
    d.surface = 2'd0;
    d.draw_idx = 4'd14;
    d.format = surfaces[0].format;
    d.range_lo = 16'($urandom_range(0, 16'h8000));
    d.range_hi = d.range_lo + 16'($urandom_range(0, 16'h4000));
    d.quad_mask = '1;
    d.quad_count = 5'd16;
    d.sample_count = TILE_SAMPLE_CNT_W'($urandom_range(1, 512));
    d.test_mode = MODE_LATE;
    d.needs_tile = 1'b1;
    return d;
  endfunction

  // Packets back to back, valid held high from the first to the last
  task automatic send_late_stream(input int unsigned xs[$], input int unsigned ys[$]);
    for (int n = 0; n < xs.size(); n++) offer_desc(late_plain(xs[n], ys[n]));
    wait_taken(PortDesc, port_sent[PortDesc]);
  endtask

  function automatic bit is_tile(input wz_hiz_pkg::hiz_op_t op, input int unsigned x, input int unsigned y);
    return op.kind == wz_hiz_pkg::OP_DESC && op.tile.surface == 2'd0 && op.tile.tile_x == TILE_COORD_W'(x) &&
        op.tile.tile_y == TILE_COORD_W'(y);
  endfunction

  // Descriptor output held: tile (5,6) waits in the output queue, the operation queue, L2 and
  // L1 between packets of other tiles when its poison request comes
  task automatic poison_marks_held();
    int unsigned marked_before;
    int unsigned poisoned_before;
    int unsigned waited;
    int unsigned in_queue;
    int unsigned in_out_queue;
    int unsigned xs[$];
    int unsigned ys[$];
    int unsigned outs_before;
    longint unsigned offered;
    marked_before = marked_out;
    send_late_stream('{5, 6, 7, 5}, '{6, 6, 6, 9});
    drain(3000);
    poisoned_before = poisoned_out;
    out_hold <= 1'b1;
    xs.delete();
    ys.delete();
    for (int n = 0; n < 30; n++) begin
      xs.push_back((n % 2 == 0) ? 5 : ((n % 4 == 1) ? 6 : ((n % 8 == 3) ? 7 : 5)));
      ys.push_back((n % 2 == 0) ? 6 : ((n % 4 == 1) ? 6 : ((n % 8 == 3) ? 6 : 9)));
    end
    fork
      send_late_stream(xs, ys);
    join_none
    repeat (120) @(posedge clk);
    in_queue = 0;
    for (int q = 0; q < 16; q++) begin
      if (((q + 16 - u_dut.u_queue_marks.read_ptr_q) % 16) < u_dut.queue_count && u_dut.u_queue_marks.slot_desc_q[q] &&
          u_dut.u_queue_marks.slot_tile_q[q] == {2'd0, TILE_COORD_W'(5), TILE_COORD_W'(6)}) in_queue++;
    end
    in_out_queue = 0;
    for (int d = 0; d < 8; d++) begin
      if (((d + 8 - u_dut.u_desc_marks.read_ptr_q) % 8) < u_dut.desc_count && u_dut.u_desc_marks.slot_desc_q[d] &&
          u_dut.u_desc_marks.slot_tile_q[d] == {2'd0, TILE_COORD_W'(5), TILE_COORD_W'(6)}) in_out_queue++;
    end
    check(in_out_queue >= 2 && in_queue >= 2, $sformatf(
          "tile (5,6) held %0d times in the output queue and %0d times in the operation queue",
          in_out_queue, in_queue));
    check(u_dut.u_lookup.l1_valid_q && u_dut.u_lookup.l2_valid_q &&
          (is_tile(u_dut.u_lookup.l1_op_q, 5, 6) || is_tile(u_dut.u_lookup.l2_op_q, 5, 6)),
          "L1 and L2 held, one of them with tile (5,6)");
    outs_before = outs_taken;
    offered = cycle;
    drive_cache_poison(poison_request(0, 5, 6));
    check(taken_cycle[PortCachePoison] - offered <= 4 && outs_taken == outs_before, $sformatf(
          "poison request taken while the output is held (%0d cycles, %0d descriptors left)",
          taken_cycle[PortCachePoison] - offered, outs_taken - outs_before));
    repeat (8) @(posedge clk);
    out_hold <= 1'b0;
    wait fork;
    drain(5000);
    $display("poison marks: %0d held descriptors of tile (5,6) marked", marked_out - marked_before);
    check(marked_out - marked_before >= 8, $sformatf("%0d held descriptors of tile (5,6) marked",
          marked_out - marked_before));
    check(poisoned_out - poisoned_before >= marked_out - marked_before, $sformatf(
          "%0d descriptors left poisoned, %0d marked", poisoned_out - poisoned_before, marked_out - marked_before));
  endtask

  // Output open: tile (9,6) back to back, so that S1 to S4, L1, L2 and the direct offer hold it
  // when its poison request comes
  task automatic poison_marks_in_flight();
    int unsigned marked_before;
    int unsigned xs[$];
    int unsigned ys[$];
    bit stages;
    int unsigned waited;
    longint unsigned offered;
    marked_before = marked_out;
    send_late_stream('{9}, '{6});
    drain(3000);
    out_always <= 1'b1;
    xs.delete();
    ys.delete();
    for (int n = 0; n < 40; n++) begin
      xs.push_back(9);
      ys.push_back(6);
    end
    fork
      send_late_stream(xs, ys);
    join_none
    stages = 1'b0;
    waited = 0;
    while (!stages && waited < 200) begin
      @(negedge clk);
      stages = u_dut.u_pipe.s1_valid_q && u_dut.u_pipe.s2_valid_q && u_dut.u_pipe.s3_valid_q &&
          u_dut.u_pipe.s4_valid_q && is_tile(u_dut.u_pipe.s1_op_q, 9, 6) && is_tile(u_dut.u_pipe.s2_op_q, 9, 6) &&
          is_tile(u_dut.u_pipe.s3_op_q, 9, 6) && is_tile(u_dut.u_pipe.s4_op_q, 9, 6) &&
          is_tile(u_dut.u_lookup.l2_op_q, 9, 6) && u_dut.u_lookup.l2_valid_q;
      waited++;
    end
    check(stages, "S1 to S4 and L2 hold tile (9,6) together");
    offered = cycle;
    drive_cache_poison(poison_request(0, 9, 6));
    check(taken_cycle[PortCachePoison] - offered <= 2, $sformatf(
          "poison request taken while the pipeline is full (%0d cycles)", taken_cycle[PortCachePoison] - offered));
    wait fork;
    drain(3000);
    out_always <= 1'b0;
    $display("poison marks: %0d descriptors of tile (9,6) in flight marked", marked_out - marked_before);
    check(marked_out - marked_before >= 5, $sformatf("%0d descriptors of tile (9,6) in flight marked",
          marked_out - marked_before));
  endtask

  // ===========================================================================
  // Poison codes of dropped lines and the accepted-tile counter
  // ===========================================================================

  task automatic poison_tile(input int unsigned surface, input int unsigned x, input int unsigned y);
    drive_cache_poison(poison_request(surface, x, y));
  endtask

  task automatic clear_surface3(input int unsigned x0, input int unsigned y0, input int unsigned x1,
                                input int unsigned y1);
    drive_clear(clear_request(3, x0, y0, x1, y1, surfaces[3].clear_depth));
    pend_drop_surface(3);
    while (!clear_done) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic lost_poison_line();
    int unsigned tiles_x[8];
    int unsigned tiles_y[8];
    int unsigned lost;
    int unsigned poisoned_before;
    int unsigned key;
    drain(3000);
    invalidate_surface(3);
    clear_surface3(0, 0, 31, 31);
    unreliable[3] = 0;
    for (int k = 0; k < 8; k++) begin
      for (int y = 0; y < 32; y++) begin
        for (int x = 0; x < 32; x++) begin
          if (spec_index(x, y, 5, 5) == 128 * k) begin
            tiles_x[k] = x;
            tiles_y[k] = y;
          end
        end
      end
      send_desc(3, tiles_x[k], tiles_y[k], 1, 16'h1000, 16'h100);
      drain(3000);
      poison_tile(3, tiles_x[k], tiles_y[k]);
      drain(3000);
    end
    for (int k = 0; k < 8; k++) begin
      int unsigned line;
      line = find_line_of(3, tiles_x[k], tiles_y[k]);
      check(line != 32'hFFFF_FFFF && u_dut.meta_poison_q[line] == 8'h01, $sformatf(
            "line %0d of the set resident with the poison code of its first tile", k));
    end

    // One of the kept lines is dropped by a miss in the set
    invalidate_surface(1);
    write_error_every = 1'b1;
    flush();
    send_desc(1, 0, 0, 1, 16'h1000, 16'h100);
    drain(20000);
    write_error_every = 1'b0;
    lost = 8;
    for (int k = 0; k < 8; k++) begin
      if (find_line_of(3, tiles_x[k], tiles_y[k]) == 32'hFFFF_FFFF) lost = k;
    end
    check(lost < 8, "one line of poisoned tiles dropped");
    if (lost < 8) begin
      key = tile_key(3, 128 * lost);
      lost_poisoned[key] = 1;
      check(u_dut.u_lost.entry_valid_q != '0, "poison code of the dropped line kept");
      unreliable[3] = 1;
      foreach (model[k]) if ((k >> 24) == 3) model[k].present = 0;
      flush();
      drain(3000);

      // The refilled line installs the poison code of its first tile only
      poisoned_before = poisoned_out;
      send_desc(3, tiles_x[lost], tiles_y[lost], 1, 16'h1000, 16'h100);
      drain(3000);
      check(poisoned_out == poisoned_before + 1, "tile of the dropped line still poisoned after its refill");
      poisoned_before = poisoned_out;
      send_desc(3, tiles_x[lost] + 1, tiles_y[lost], 1, 16'h1000, 16'h100);
      drain(3000);
      check(poisoned_out == poisoned_before, "other tile of the dropped line not poisoned");
      send_desc(3, tiles_x[lost], tiles_y[lost], 1, 16'h1000, 16'h100);
      drain(3000);
      check(poisoned_out == poisoned_before + 1, "later packet on the tile still poisoned");
      $display("lost poison: line of tile (%0d,%0d) dropped, its packets after the refill poisoned",
               tiles_x[lost], tiles_y[lost]);

      // A fast clear of the tile alone ends its poisoning
      clear_surface3(tiles_x[lost], tiles_y[lost], tiles_x[lost], tiles_y[lost]);
      lost_poisoned.delete(key);
      if (model.exists(key) && model[key].present) begin
        model[key].lo = 16'h8000;
        model[key].hi = 16'h8000;
        model[key].seq_valid = 0;
      end
      tile_state[key] = TSTATE_CLEARED;
      check(u_dut.u_lost.entry_valid_q == '0, "fast clear of the tile empties its entry");
      poisoned_before = poisoned_out;
      send_desc(3, tiles_x[lost], tiles_y[lost], 1, 16'h1000, 16'h100);
      drain(3000);
      check(poisoned_out == poisoned_before, "tile not poisoned after its fast clear");
    end
    flush();
    drain(3000);
    check_memory("after a line with a poison code dropped");
  endtask

  // Early packets that pass ALWAYS are accepted, and a poison request marks them while the
  // output is held
  task automatic accepted_after_mark();
    wz_desc_t d;
    int unsigned counted_before;
    int unsigned accepts_before;
    int unsigned marked_before;
    invalidate_surface(3);
    clear_surface3(0, 0, 31, 31);
    unreliable[3] = 0;
    draw_states[11] = always_writer(2'd3);
    draw_states[11].depth_write_en = 1'b0;
    send_desc(3, 6, 9, 11, 16'h1000, 16'h100);
    drain(3000);
    counted_before = accepted_counted;
    accepts_before = accepts;
    marked_before = marked_out;
    out_hold <= 1'b1;
    for (int n = 0; n < 4; n++) begin
      d = '0;
      d.store_idx = STORE_IDX_W'(store_next++);
      d.tile_x = TILE_COORD_W'(6);
      d.tile_y = TILE_COORD_W'(9);
      d.surface = 2'd3;
      d.draw_idx = 4'd11;
      d.format = surfaces[3].format;
      d.range_lo = 16'h2000;
      d.range_hi = 16'h2100;
      d.quad_mask = '1;
      d.quad_count = 5'd16;
      d.sample_count = TILE_SAMPLE_CNT_W'(64);
      d.test_mode = MODE_EARLY;
      d.needs_tile = 1'b1;
      offer_desc(d);
    end
    wait_taken(PortDesc, port_sent[PortDesc]);
    repeat (40) @(posedge clk);
    poison_tile(3, 6, 9);
    repeat (4) @(posedge clk);
    out_hold <= 1'b0;
    drain(3000);
    $display("accepted after mark: %0d marked, counter %0d, descriptors out accepted %0d",
             marked_out - marked_before, accepted_counted - counted_before, accepts - accepts_before);
    check(marked_out - marked_before == 4, $sformatf("%0d accepted descriptors marked", marked_out - marked_before));
    check(accepted_counted - counted_before == accepts - accepts_before, $sformatf(
          "accepted-tile counter %0d, descriptors leaving accepted %0d", accepted_counted - counted_before,
          accepts - accepts_before));
    invalidate_surface(3);
    clear_surface3(0, 0, 31, 31);
  endtask

  // ===========================================================================
  // Surface commit with a failing line write-back
  // ===========================================================================

  task automatic commit_with_write_error(input logic [ADDR_W-1:0] new_base, input bit sticky);
    longint unsigned old_addr;
    int unsigned line;
    int unsigned errors_before;
    int unsigned waited;
    old_addr = longint'(surfaces[0].hiz_base);

    // Dirty the line of tiles 0 to 7 with a writer whose range lies outside the records
    draw_states[12] = always_writer(2'd0);
    send_desc(0, 0, 0, 12, 16'h0004, 16'h0);
    send_desc(0, 1, 0, 12, 16'hFFF0, 16'h0);
    drain(3000);
    line = find_line(0, 0);
    check(line != 32'hFFFF_FFFF && u_dut.meta_dirty_q[line], "line of tile (0,0) resident and dirty before the commit");

    // Commit: the old entry stays in force until the invalidate is done
    if (sticky) write_error_sticky[old_addr] = 1;
    else write_error_armed[old_addr] = 1;
    errors_before = write_errors_at.exists(old_addr) ? write_errors_at[old_addr] : 0;
    inval_idx   <= 2'd0;
    inval_valid <= 1'b1;
    @(posedge clk);
    inval_valid <= 1'b0;
    waited = 0;
    while (!inval_done && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(inval_done, "surface invalidate with a failing write-back completes");
    write_error_sticky.delete(old_addr);
    if (sticky) begin
      check(write_errors_at[old_addr] - errors_before == InvalTries, $sformatf(
            "line written %0d times to its old address with every try failing",
            write_errors_at[old_addr] - errors_before));
    end else begin
      check(write_errors_at[old_addr] - errors_before == 1, "one failed write before the retry");
      check_memory("old surface after a commit whose write-back was retried");
    end
    for (int l = 0; l < Entries / 8; l++) begin
      if (u_dut.meta_valid_q[l] && (u_dut.meta_tag_q[l] >> (HizTagW - SURF_IDX_W)) == 0) begin
        check(0, $sformatf("line %0d of the committed surface still resident", l));
      end
    end

    // New entry: other records and tile states at another base
    surfaces[0].hiz_base = new_base;
    foreach (model[k]) if ((k >> 24) == 0) model[k].present = 0;
    for (int i = 0; i < 256; i++) begin
      logic [15:0] lo;
      lo = 16'($urandom_range(0, 16'hC000));
      set_memory_record(new_base, i, {lo + 16'($urandom_range(0, 16'h3000)), lo});
      tile_state[tile_key(0, i)] = $urandom_range(0, 2) ? TSTATE_RAW : TSTATE_CLEARED;
    end
    for (int n = 0; n < 8; n++) begin
      send_desc(0, n % 4, n / 4, 2 * $urandom_range(0, 7), $urandom_range(0, 16'hE000), 16'h1000);
    end
    for (int n = 0; n < 100; n++) begin
      send_desc(0, $urandom_range(0, 15), $urandom_range(0, 15), 2 * $urandom_range(0, 7),
                $urandom_range(0, 16'hE000), 16'h1000);
    end
    drain(5000);
    flush();
    drain(3000);
    check_memory(sticky ? "new surface after a dropped line" : "new surface after a retried line");
  endtask

  // ===========================================================================
  // Array access for error injection
  // ===========================================================================

  function automatic int unsigned find_line(input int unsigned x, input int unsigned y);
    int unsigned index;
    int unsigned set;
    index = spec_index(x, y, 4, 4);
    set   = (index >> 3) % (Entries / 64);
    for (int w = 0; w < 8; w++) begin
      int unsigned l;
      l = w * (Entries / 64) + set;
      if (u_dut.meta_valid_q[l] && u_dut.meta_tag_q[l] == {2'd0, 21'(index >> 3) >> $clog2(
              Entries / 64
          )}) begin
        return l;
      end
    end
    return 32'hFFFF_FFFF;
  endfunction

  function automatic int unsigned find_line_of(input int unsigned surface, input int unsigned x,
                                               input int unsigned y);
    int unsigned index;
    int unsigned set;
    index = spec_index(x, y, surfaces[surface].tiles_x_log2, surfaces[surface].tiles_y_log2);
    set   = (index >> 3) % (Entries / 64);
    for (int w = 0; w < 8; w++) begin
      int unsigned l;
      l = w * (Entries / 64) + set;
      if (u_dut.meta_valid_q[l] && u_dut.meta_tag_q[l] == HizTagW'({surface, 21'(index >> 3)} >> $clog2(
              Entries / 64
          ))) begin
        return l;
      end
    end
    return 32'hFFFF_FFFF;
  endfunction

  // A queue flip is armed for one tile and lands on the body of the head that holds its descriptor
  bit          queue_flip_armed = 1'b0;
  int unsigned queue_flip_surface;
  int unsigned queue_flip_x;
  int unsigned queue_flip_y;
  logic [1:0]  queue_flip_mask;
  int unsigned queue_flips = 0;
  bit          queue_flip_wait = 1'b0;
  longint unsigned queue_flip_pop_cycle;

  task automatic queue_flip(input int unsigned surface, input int unsigned x, input int unsigned y,
                            input logic [1:0] mask);
    queue_flip_surface = surface;
    queue_flip_x       = x;
    queue_flip_y       = y;
    queue_flip_mask    = mask;
    queue_flip_armed   = 1'b1;
  endtask

  always @(negedge clk) begin
    if (queue_flip_armed && u_dut.u_queue.coded_valid && u_dut.queue_key.kind == wz_hiz_pkg::OP_DESC &&
        32'(u_dut.queue_key.tile.surface) == queue_flip_surface && 32'(u_dut.queue_key.tile.tile_x) == queue_flip_x &&
        32'(u_dut.queue_key.tile.tile_y) == queue_flip_y) begin
      u_dut.u_queue.inject_error(384'(queue_flip_mask), '0);
      queue_flip_armed = 1'b0;
      queue_flip_wait  = 1'b1;
      queue_flips++;
    end
  end

  always @(posedge clk) begin
    if (queue_flip_wait && u_dut.u_queue.coded_pop) begin
      queue_flip_pop_cycle = cycle;
      queue_flip_wait      = 1'b0;
    end
  end

  task automatic inject(input int unsigned line, input int unsigned slot, input logic [38:0] flip);
    case (slot)
      0: u_dut.u_pipe.g_array[0].u_records.inject_error(line, 58'(flip));
      1: u_dut.u_pipe.g_array[1].u_records.inject_error(line, 58'(flip));
      2: u_dut.u_pipe.g_array[2].u_records.inject_error(line, 58'(flip));
      3: u_dut.u_pipe.g_array[3].u_records.inject_error(line, 58'(flip));
      4: u_dut.u_pipe.g_array[4].u_records.inject_error(line, 58'(flip));
      5: u_dut.u_pipe.g_array[5].u_records.inject_error(line, 58'(flip));
      6: u_dut.u_pipe.g_array[6].u_records.inject_error(line, 58'(flip));
      default: u_dut.u_pipe.g_array[7].u_records.inject_error(line, 58'(flip));
    endcase
  endtask

  initial begin
    #2000000;
    $display("FAIL: watchdog");
    for (int p = 0; p < Ports; p++) begin
      $display("  %s: %0d sent, %0d taken", PortNames[p], port_sent[p], port_taken[p]);
    end
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
