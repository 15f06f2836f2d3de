// =============================================================================
// wz_control_tb.sv : Control unit testbench with register model
// =============================================================================

module wz_control_tb;
  import wz_pkg::*;

  localparam int unsigned Sources = 4;
  localparam int unsigned FaultDepth = 16;
  localparam int unsigned FaultBound = 8;
  localparam int unsigned IrqBits = 6;
  localparam int unsigned WatchdogCycles = 2000000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Falling edge at time 1 so the asynchronous reset is seen before the first clock
  initial #1 rst_n = 1'b0;

  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic           [  APB_ADDR_W-1:0]      paddr;
  logic           [  APB_DATA_W-1:0]      pwdata;
  logic           [APB_DATA_W/8-1:0]      pstrb;
  logic           [             2:0]      pprot;
  logic           [  APB_DATA_W-1:0]      prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;
  wz_draw_state_t [ DRAW_STATES-1:0]      draw_staging;
  wz_surface_t    [    SURFACES-1:0]      surf_staging;
  logic           [            31:0]      watchdog_bound;
  logic                                   hold;
  logic                                   cache_flush_req;
  logic                                   cache_flush_done;
  logic                                   ttab_flush_req;
  logic                                   ttab_flush_done;
  logic                                   hiz_flush_req;
  logic                                   hiz_flush_done;
  logic                                   cache_flush_inval;
  logic                                   abort_discard;
  logic                                   hiz_abort_mark;
  logic           [             1:0]      fault_lost;
  logic           [             7:0]      unit_idle;
  logic                                   marker_valid;
  wz_event_e                              marker_code;
  logic                                   marker_flag;
  logic           [            31:0]      marker_arg;
  logic                                   passed_valid;
  logic           [             6:0]      passed_samples;
  logic           [     Sources-1:0]      fault_valid;
  logic           [     Sources-1:0]      fault_ready;
  wz_fault_rec_t  [     Sources-1:0]      fault_rec;
  logic           [    COUNTERS-1:0][COUNT_INC_W-1:0] count_inc;

  wz_control #(
      .MSAA_MAX       (8),
      .QUADS_IN_FLIGHT(512),
      .DCACHE_KB      (64),
      .HIZ_ENTRIES    (4096),
      .FAULT_SOURCES  (Sources)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .reset_ctrl_out_of_reset  (rst_n),
      .apb_psel                 (psel),
      .apb_penable              (penable),
      .apb_pwrite               (pwrite),
      .apb_paddr                (paddr),
      .apb_pwdata               (pwdata),
      .apb_pstrb                (pstrb),
      .apb_pprot                (pprot),
      .apb_prdata               (prdata),
      .apb_pready               (pready),
      .apb_pslverr              (pslverr),
      .irq                      (irq),
      .ctrl_front_draw_staging  (draw_staging),
      .ctrl_front_surf_staging  (surf_staging),
      .ctrl_all_watchdog_bound  (watchdog_bound),
      .ctrl_front_hold          (hold),
      .ctrl_cache_flush_req     (cache_flush_req),
      .cache_ctrl_flush_done    (cache_flush_done),
      .ctrl_ttab_flush_req      (ttab_flush_req),
      .ttab_ctrl_flush_done     (ttab_flush_done),
      .ctrl_hiz_flush_req       (hiz_flush_req),
      .hiz_ctrl_flush_done      (hiz_flush_done),
      .ctrl_cache_flush_inval   (cache_flush_inval),
      .ctrl_all_abort_discard   (abort_discard),
      .ctrl_hiz_abort_mark      (hiz_abort_mark),
      .front_ctrl_idle          (unit_idle[0]),
      .cache_ctrl_idle          (unit_idle[1]),
      .split_ctrl_idle          (unit_idle[2]),
      .early_ctrl_idle          (unit_idle[3]),
      .late_ctrl_idle           (unit_idle[4]),
      .order_ctrl_idle          (unit_idle[5]),
      .ttab_ctrl_idle           (unit_idle[6]),
      .mem_ctrl_idle            (unit_idle[7]),
      .order_ctrl_marker_valid  (marker_valid),
      .order_ctrl_marker_code   (marker_code),
      .order_ctrl_marker_flag   (marker_flag),
      .order_ctrl_marker_arg    (marker_arg),
      .order_ctrl_passed_valid  (passed_valid),
      .order_ctrl_passed_samples(passed_samples),
      .src_ctrl_fault_valid     (fault_valid),
      .ctrl_src_fault_ready     (fault_ready),
      .src_ctrl_fault           (fault_rec),
      .order_ctrl_fault_lost    (fault_lost),
      .unit_ctrl_count_inc      (count_inc)
  );

  // Second build, only its BUILD register is read
  logic                  small_psel;
  logic [APB_DATA_W-1:0] small_prdata;
  logic                  small_pready;
  logic                  small_pslverr;
  /* verilator lint_off PINCONNECTEMPTY */
  wz_control #(
      .MSAA_MAX       (2),
      .QUADS_IN_FLIGHT(128),
      .DCACHE_KB      (16),
      .HIZ_ENTRIES    (1024),
      .FAULT_SOURCES  (Sources)
  ) u_small (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .reset_ctrl_out_of_reset  (rst_n),
      .apb_psel                 (small_psel),
      .apb_penable              (penable),
      .apb_pwrite               (pwrite),
      .apb_paddr                (paddr),
      .apb_pwdata               (pwdata),
      .apb_pstrb                (pstrb),
      .apb_pprot                (pprot),
      .apb_prdata               (small_prdata),
      .apb_pready               (small_pready),
      .apb_pslverr              (small_pslverr),
      .irq                      (),
      .ctrl_front_draw_staging  (),
      .ctrl_front_surf_staging  (),
      .ctrl_all_watchdog_bound  (),
      .ctrl_front_hold          (),
      .ctrl_cache_flush_req     (),
      .cache_ctrl_flush_done    (1'b0),
      .ctrl_ttab_flush_req      (),
      .ttab_ctrl_flush_done     (1'b0),
      .ctrl_hiz_flush_req       (),
      .hiz_ctrl_flush_done      (1'b0),
      .ctrl_cache_flush_inval   (),
      .ctrl_all_abort_discard   (),
      .ctrl_hiz_abort_mark      (),
      .front_ctrl_idle          (1'b1),
      .cache_ctrl_idle          (1'b1),
      .split_ctrl_idle          (1'b1),
      .early_ctrl_idle          (1'b1),
      .late_ctrl_idle           (1'b1),
      .order_ctrl_idle          (1'b1),
      .ttab_ctrl_idle           (1'b1),
      .mem_ctrl_idle            (1'b1),
      .order_ctrl_marker_valid  (1'b0),
      .order_ctrl_marker_code   (EVT_NOP),
      .order_ctrl_marker_flag   (1'b0),
      .order_ctrl_marker_arg    (32'd0),
      .order_ctrl_passed_valid  (1'b0),
      .order_ctrl_passed_samples(7'd0),
      .src_ctrl_fault_valid     ('0),
      .ctrl_src_fault_ready     (),
      .src_ctrl_fault           ('0),
      .order_ctrl_fault_lost    (2'd0),
      .unit_ctrl_count_inc      ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  longint unsigned cyc = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("error: cycle %0d: %s", cyc, what);
    end
  endfunction

  // ===========================================================================
  // Register model
  // ===========================================================================

  logic          [       31:0] draw_words         [DRAW_STATES] [16];
  logic          [       31:0] surf_words         [   SURFACES] [16];
  logic          [       31:0] model_counter      [   COUNTERS];
  logic          [       31:0] model_query        [QUERY_SLOTS];
  logic          [        7:0] model_query_active;
  logic          [        7:0] model_query_ready;
  logic          [       31:0] model_fence;
  logic          [       31:0] model_watchdog;
  logic          [IrqBits-1:0] model_irq_status;
  logic          [IrqBits-1:0] model_irq_enable;
  logic          [        1:0] model_abort_mode;
  bit                          model_flush_busy;
  bit                          model_abort_busy;
  bit                          model_abort_pending;
  bit                          model_discard;
  bit                          model_inval;
  wz_fault_rec_t               model_fifo         [          $];
  bit                          staged_valid;
  wz_fault_rec_t               staged_rec;
  logic          [       31:0] model_overflow;

  // Writable bits of each staging word, from the register map
  function automatic logic [31:0] draw_mask(input int w);
    case (w)
      0: return 32'h0000_FFFF;
      1, 3: return 32'h00FF_FFFF;
      2, 4: return 32'h0000_0FFF;
      5, 6, 7, 8: return 32'hFFFF_FFFF;
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] surf_mask(input int w);
    case (w)
      0, 2, 4, 6: return 32'hFFFF_F000;
      1, 3, 5, 7, 10: return 32'h0000_00FF;
      8: return 32'h0000_1FFF;
      9: return 32'hFFFF_FFFF;
      11, 12: return 32'h0FFF_0FFF;
      default: return 0;
    endcase
  endfunction

  typedef enum {
    KIND_NONE,
    KIND_RW,
    KIND_RO,
    KIND_CLEAR,
    KIND_WO
  } kind_e;

  function automatic kind_e reg_kind(input int addr);
    if (addr % 4 != 0) return KIND_NONE;
    if (addr >= 'h400 && addr < 'h800) return ((addr % 64) / 4 < 9) ? KIND_RW : KIND_NONE;
    if (addr >= 'h800 && addr < 'h900) return ((addr % 64) / 4 < 13) ? KIND_RW : KIND_NONE;
    if (addr >= 'h040 && addr < 'h080) return KIND_CLEAR;
    if (addr >= 'h080 && addr < 'h0A0) return KIND_RO;
    case (addr)
      'h008, 'h010, 'h014, 'h01C: return KIND_RW;
      'h034: return KIND_WO;
      'h038: return KIND_CLEAR;
      'h000, 'h004, 'h00C, 'h018, 'h020, 'h024, 'h028, 'h02C, 'h030, 'h03C: return KIND_RO;
      default: return KIND_NONE;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit units_all_idle();
    return unit_idle == 8'hFF;
  endfunction

  function automatic bit command_busy();
    return model_flush_busy || model_abort_busy || model_abort_pending;
  endfunction

  function automatic logic [31:0] expected_read(input int addr);
    logic [31:0] value;
    case (reg_kind(
        addr
    ))
      KIND_NONE, KIND_WO: return 0;
      default: ;
    endcase
    if (addr >= 'h400 && addr < 'h800) return draw_words[(addr-'h400)/64][(addr%64)/4];
    if (addr >= 'h800 && addr < 'h900) return surf_words[(addr-'h800)/64][(addr%64)/4];
    if (addr >= 'h040 && addr < 'h080) return model_counter[(addr-'h40)/4];
    if (addr >= 'h080 && addr < 'h0A0) return model_query[(addr-'h80)/4];
    case (addr)
      'h000:   return 32'h575A_0100;
      'h004:   return {12'd0, 4'd12, 8'd64, 4'd9, 4'd3};
      'h008:   return {28'd0, model_abort_mode, 1'(model_abort_busy || model_abort_pending), 1'(model_flush_busy)};
      'h00C: begin
        value = 0;
        value[0] = units_all_idle() && !command_busy();
        value[1] = model_flush_busy;
        value[2] = model_abort_busy || model_abort_pending;
        value[3] = (model_fifo.size() != 0);
        value[15:8] = 8'(model_fifo.size());
        return value;
      end
      'h010:   return 32'(model_irq_status);
      'h014:   return 32'(model_irq_enable);
      'h018:   return model_fence;
      'h01C:   return model_watchdog;
      'h020:   return 32'(model_fifo.size());
      'h024: begin
        if (model_fifo.size() == 0) return 0;
        return {1'b1, 21'd0, model_fifo[0].draw_idx, model_fifo[0].surface, 4'(model_fifo[0].cause)};
      end
      'h028: begin
        if (model_fifo.size() == 0) return 0;
        return {4'd0, model_fifo[0].tile_y, 4'd0, model_fifo[0].tile_x};
      end
      'h02C:   return (model_fifo.size() == 0) ? 0 : model_fifo[0].addr[31:0];
      'h030:   return (model_fifo.size() == 0) ? 0 : {24'd0, model_fifo[0].addr[39:32]};
      'h038:   return model_overflow;
      'h03C:   return {16'd0, model_query_ready, model_query_active};
      default: return 0;
    endcase
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < DRAW_STATES; i++) for (int w = 0; w < 16; w++) draw_words[i][w] = 0;
    for (int s = 0; s < SURFACES; s++) for (int w = 0; w < 16; w++) surf_words[s][w] = 0;
    for (int c = 0; c < COUNTERS; c++) model_counter[c] = 0;
    for (int q = 0; q < QUERY_SLOTS; q++) model_query[q] = 0;
    model_query_active = 0;
    model_query_ready = 0;
    model_fence = 0;
    model_watchdog = 0;
    model_irq_status = 0;
    model_irq_enable = 0;
    model_abort_mode = 0;
    model_flush_busy = 0;
    model_abort_busy = 0;
    model_abort_pending = 0;
    model_discard = 0;
    model_inval = 0;
    hiz_early_open = 0;
    hiz_table_pending = 0;
    model_fifo.delete();
    staged_valid   = 0;
    model_overflow = 0;
  endfunction

  // Staging words mapped to the table entry, field by field
  function automatic bit staging_matches();
    bit ok;
    ok = 1;
    for (int i = 0; i < DRAW_STATES; i++) begin
      wz_draw_state_t d;
      d = draw_staging[i];
      ok &= d.surface == draw_words[i][0][1:0];
      ok &= d.depth_test_en == draw_words[i][0][2];
      ok &= d.depth_write_en == draw_words[i][0][3];
      ok &= d.depth_func == draw_words[i][0][6:4];
      ok &= d.reverse_z == draw_words[i][0][7];
      ok &= d.stencil_en == draw_words[i][0][8];
      ok &= d.bounds_en == draw_words[i][0][9];
      ok &= d.cons_depth == draw_words[i][0][11:10];
      ok &= d.shader_writes_depth == draw_words[i][0][12];
      ok &= d.shader_discards == draw_words[i][0][13];
      ok &= d.shader_writes_storage == draw_words[i][0][14];
      ok &= d.early_override == draw_words[i][0][15];
      ok &= {d.front.write_mask, d.front.read_mask, d.front.ref_value} == draw_words[i][1][23:0];
      ok &= {d.front.pass_op, d.front.depth_fail_op, d.front.fail_op, d.front.func} == draw_words[i][2][11:0];
      ok &= {d.back.write_mask, d.back.read_mask, d.back.ref_value} == draw_words[i][3][23:0];
      ok &= {d.back.pass_op, d.back.depth_fail_op, d.back.fail_op, d.back.func} == draw_words[i][4][11:0];
      ok &= d.bounds_min == draw_words[i][5];
      ok &= d.bounds_max == draw_words[i][6];
      ok &= d.viewport_min == draw_words[i][7];
      ok &= d.viewport_max == draw_words[i][8];
    end
    for (int s = 0; s < SURFACES; s++) begin
      wz_surface_t f;
      f = surf_staging[s];
      ok &= f.depth_base == {surf_words[s][1][7:0], surf_words[s][0]};
      ok &= f.stencil_base == {surf_words[s][3][7:0], surf_words[s][2]};
      ok &= f.hiz_base == {surf_words[s][5][7:0], surf_words[s][4]};
      ok &= f.tstate_base == {surf_words[s][7][7:0], surf_words[s][6]};
      ok &= f.format == surf_words[s][8][1:0];
      ok &= f.samples_log2 == surf_words[s][8][3:2];
      ok &= f.tiles_x_log2 == surf_words[s][8][7:4];
      ok &= f.tiles_y_log2 == surf_words[s][8][11:8];
      ok &= f.compress_en == surf_words[s][8][12];
      ok &= f.clear_depth == surf_words[s][9];
      ok &= f.clear_stencil == surf_words[s][10][7:0];
      ok &= f.clear_x0 == surf_words[s][11][11:0];
      ok &= f.clear_y0 == surf_words[s][11][27:16];
      ok &= f.clear_x1 == surf_words[s][12][11:0];
      ok &= f.clear_y1 == surf_words[s][12][27:16];
    end
    return ok;
  endfunction

  // ===========================================================================
  // Background traffic
  // ===========================================================================

  int unsigned                         p_fault = 0;
  int unsigned                         p_marker = 0;
  int unsigned                         p_count = 0;
  int unsigned                         p_busy = 0;
  int unsigned                         fault_wait          [Sources];
  longint unsigned                     fault_raised        [Sources];
  int unsigned                         fault_gap           [Sources];
  int unsigned                         p_lost = 0;
  int unsigned                         cache_done_delay;
  int unsigned                         hiz_done_delay;
  int unsigned                         ttab_done_delay;
  bit                                  cache_done_armed;
  bit                                  hiz_done_armed;
  bit                                  ttab_done_armed;
  int unsigned                         mem_busy_left;
  bit                                  hiz_seen;
  bit                                  ttab_seen;
  bit                                  cache_seen;
  int unsigned                         parallel_flushes;
  bit                                  last_mem_idle;
  int unsigned                         hiz_requests;
  int unsigned                         hiz_early_requests;
  bit                                  hiz_early_open;
  bit                                  hiz_table_pending;
  int unsigned                         aborts_done;
  int unsigned                         marks_seen;
  int unsigned                         flush_phase;
  int unsigned                         idle_run;
  int unsigned                         cache_requests;
  int unsigned                         ttab_requests;
  int unsigned                         flushes_done;
  bit                                  hold_expected;
  bit                                  drained_under_hold;
  bit                                  hold_was_expected;
  longint unsigned                     record_time         [      $];

  // Values sampled at the falling edge, in effect at the next rising edge
  bit                                  snap_complete;
  bit                                  snap_write;
  logic            [        11:0]      snap_addr;
  logic            [        31:0]      snap_wdata;
  logic            [         3:0]      snap_strb;
  logic            [        31:0]      snap_rdata;
  bit                                  snap_slverr;
  bit                                  snap_ready;
  logic            [        31:0]      snap_small_rdata;
  bit                                  snap_small_ready;
  bit                                  snap_small_slverr;
  logic            [ Sources-1:0]      snap_fault_take;
  wz_fault_rec_t   [ Sources-1:0]      snap_fault_rec;
  bit                                  snap_marker;
  wz_event_e                           snap_marker_code;
  bit                                  snap_marker_flag;
  logic            [        31:0]      snap_marker_arg;
  bit                                  snap_passed;
  logic            [         6:0]      snap_passed_samples;
  logic            [COUNTERS-1:0][COUNT_INC_W-1:0] snap_inc;
  bit                                  snap_busy;
  bit                                  snap_cache_req;
  bit                                  snap_hiz_req;
  bit                                  snap_ttab_req;
  bit                                  snap_cache_done;
  bit                                  snap_hiz_done;
  bit                                  snap_ttab_done;
  bit                                  snap_mark;
  logic            [         1:0]      snap_lost;
  bit                                  snap_logged;
  bit                                  snap_dropped;
  logic            [         7:0]      snap_idle;

  task automatic sample ();
    @(negedge clk);
    snap_ready          = pready;
    snap_small_rdata    = small_prdata;
    snap_small_ready    = small_pready;
    snap_small_slverr   = small_pslverr;
    snap_complete       = psel && penable && pready;
    snap_write          = pwrite;
    snap_addr           = paddr;
    snap_wdata          = pwdata;
    snap_strb           = pstrb;
    snap_rdata          = prdata;
    snap_slverr         = pslverr;
    snap_fault_take     = fault_valid & fault_ready;
    snap_fault_rec      = fault_rec;
    snap_marker         = marker_valid;
    snap_marker_code    = marker_code;
    snap_marker_flag    = marker_flag;
    snap_marker_arg     = marker_arg;
    snap_passed         = passed_valid;
    snap_passed_samples = passed_samples;
    snap_inc            = count_inc;
    snap_busy           = !(units_all_idle() && !command_busy());
    snap_cache_req      = cache_flush_req;
    snap_hiz_req        = hiz_flush_req;
    snap_ttab_req       = ttab_flush_req;
    snap_cache_done     = cache_flush_done;
    snap_hiz_done       = hiz_flush_done;
    snap_ttab_done      = ttab_flush_done;
    snap_mark           = hiz_abort_mark;
    snap_lost           = fault_lost;
    snap_logged         = u_dut.fault_logged;
    snap_dropped        = u_dut.fault_dropped;
    snap_idle           = unit_idle;
    if (rst_n) begin
      check(irq == |(model_irq_status & model_irq_enable), "interrupt differs from the model");
      check(hold == hold_expected, "rasterizer hold differs from the command state");
      check(abort_discard == (model_abort_busy && model_discard), "discard level differs from the abort");
      check(cache_flush_inval == (model_abort_busy && model_inval), "invalidate level differs from the abort");
      check(staging_matches(), "staging outputs differ from the written words");
      check(watchdog_bound == model_watchdog, "watchdog bound output differs");
      check(!(psel && penable && !snap_ready && snap_complete), "transfer completed without ready");
    end else begin
      check(!pready && fault_ready == '0 && !hold && !irq && !abort_discard && !hiz_flush_req && !hiz_abort_mark,
            "outputs active in reset");
    end
  endtask

  // Model update for the rising edge just taken, in the unit's order
  function automatic void observe();
    logic [IrqBits-1:0] irq_set;
    bit idle_before;
    bit abort_before;
    bit tables_done;
    bit early_req;
    bit apb_write;
    kind_e kind;
    int unsigned taken;
    bit full_before;
    irq_set = 0;
    apb_write = snap_complete && snap_write;
    kind = reg_kind(int'(snap_addr));

    // Counters: a clearing write wins over the increment of its cycle
    for (int c = 0; c < COUNTERS; c++) begin
      logic [COUNT_INC_W-1:0] inc;
      inc = (c == CNT_BUSY_CYCLES) ? COUNT_INC_W'(snap_busy) : snap_inc[c];
      if (apb_write && snap_addr == 12'(REG_CNT_BASE + 4 * c)) model_counter[c] = 0;
      else model_counter[c] += 32'(inc);
    end

    // Staged record enters the queue unless it was full before this edge. A pop takes the
    // record that was at the head before the edge, never one pushed at the same edge.
    full_before = (model_fifo.size() >= FaultDepth);
    if (apb_write && snap_addr == REG_FAULT_POP && model_fifo.size() != 0) begin
      void'(model_fifo.pop_front());
    end
    if (staged_valid) begin
      if (!full_before) begin
        model_fifo.push_back(staged_rec);
        check(snap_logged && snap_dropped == (snap_lost != 0), "fault record not logged when the model logs it");
        check(cyc - record_time[0] <= FaultBound, "fault record logged later than the bound");
      end else begin
        check(snap_dropped && !snap_logged, "fault record not dropped when the queue is full");
        if (!(apb_write && snap_addr == REG_FAULT_OVERFLOW)) model_overflow++;
        irq_set[5] = 1;
      end
      void'(record_time.pop_front());
      irq_set[0] = 1;
      if (staged_rec.cause == FAULT_WATCHDOG) irq_set[4] = 1;
      staged_valid = 0;
    end else begin
      check(!snap_logged && snap_dropped == (snap_lost != 0), "fault record logged with none accepted");
    end

    // Records lost in a source queue count as dropped
    if (snap_lost != 0) begin
      if (!(apb_write && snap_addr == REG_FAULT_OVERFLOW)) model_overflow += 32'(snap_lost);
      irq_set[0] = 1;
      irq_set[5] = 1;
    end
    if (apb_write && snap_addr == REG_FAULT_OVERFLOW) model_overflow = 0;
    taken = 0;
    for (int s = 0; s < Sources; s++) begin
      if (snap_fault_take[s]) begin
        taken++;
        staged_valid = 1;
        staged_rec   = snap_fault_rec[s];
        record_time.push_back(fault_raised[s]);
      end
    end
    check(taken <= 1, "two fault sources accepted in one cycle");

    // Queries take the samples of the cycle before the marker
    for (int q = 0; q < QUERY_SLOTS; q++) begin
      if (snap_passed && model_query_active[q]) model_query[q] += 32'(snap_passed_samples);
    end
    if (snap_marker) begin
      int slot;
      slot = int'(snap_marker_arg[2:0]);
      case (snap_marker_code)
        EVT_QUERY_BEGIN: begin
          model_query[slot] = 0;
          model_query_active[slot] = 1;
          model_query_ready[slot] = 0;
        end
        EVT_QUERY_END: begin
          model_query_active[slot] = 0;
          model_query_ready[slot]  = 1;
        end
        EVT_FENCE: begin
          model_fence = snap_marker_arg;
          if (snap_marker_flag) irq_set[1] = 1;
        end
        default: ;
      endcase
    end

    // A flush completes on the tile table's done pulse, an abort once memory has been idle
    // for two samples after it
    idle_before  = !model_flush_busy && !model_abort_busy;
    abort_before = model_abort_busy;
    tables_done  = (flush_phase == 4) && !hiz_table_pending && (hiz_seen || snap_hiz_done) &&
        (ttab_seen || snap_ttab_done) && cache_seen;
    check(snap_mark == (model_abort_busy && tables_done && (model_discard || model_inval)),
          "HiZ abort mark differs from the abort sequence");
    if (snap_mark) marks_seen++;
    if (flush_phase == 4) begin
      if (!hiz_table_pending) hiz_seen |= snap_hiz_done;
      ttab_seen  |= snap_ttab_done;
      cache_seen |= snap_cache_done;
    end
    if (model_flush_busy && tables_done) begin
      model_flush_busy = 0;
      irq_set[2] = 1;
      flushes_done++;
      flush_phase = 0;
    end else if (model_abort_busy && flush_phase == 7 && last_mem_idle && snap_idle == 8'hFF) begin
      model_abort_busy = 0;
      model_discard = 0;
      model_inval = 0;
      irq_set[3] = 1;
      aborts_done++;
      flush_phase = 0;
    end else if (model_abort_busy && tables_done) begin
      flush_phase = 7;
    end

    // Register writes
    if (apb_write && kind != KIND_NONE && kind != KIND_RO) begin
      if (snap_addr >= 'h400 && snap_addr < 'h800) begin
        int i;
        int w;
        i = (snap_addr - 'h400) / 64;
        w = (snap_addr % 64) / 4;
        draw_words[i][w] = (draw_words[i][w] & ~(strobe_mask(snap_strb) & draw_mask(w))) |
            (snap_wdata & strobe_mask(snap_strb) & draw_mask(w));
      end else if (snap_addr >= 'h800 && snap_addr < 'h900) begin
        int s;
        int w;
        s = (snap_addr - 'h800) / 64;
        w = (snap_addr % 64) / 4;
        surf_words[s][w] = (surf_words[s][w] & ~(strobe_mask(snap_strb) & surf_mask(w))) |
            (snap_wdata & strobe_mask(snap_strb) & surf_mask(w));
      end else begin
        case (snap_addr)
          REG_CTRL: begin
            if (snap_strb[0]) begin
              model_abort_mode = snap_wdata[3:2];
              if (idle_before && (snap_wdata[1] || model_abort_pending)) begin
                start_abort(snap_wdata[3:2]);
              end else if (idle_before && snap_wdata[0]) begin
                model_flush_busy = 1;
                flush_phase = 1;
              end else if (snap_wdata[1] && !abort_before) begin
                model_abort_pending = 1;
              end
            end
          end
          REG_IRQ_STATUS: if (snap_strb[0]) model_irq_status &= ~snap_wdata[IrqBits-1:0];
          REG_IRQ_ENABLE: if (snap_strb[0]) model_irq_enable = snap_wdata[IrqBits-1:0];
          REG_WATCHDOG:
          model_watchdog = (model_watchdog & ~strobe_mask(snap_strb)) | (snap_wdata & strobe_mask(snap_strb));
          default: ;
        endcase
      end
    end
    if (idle_before && model_abort_pending && !model_abort_busy) start_abort(model_abort_mode);
    model_irq_status |= irq_set;
    hold_expected = model_flush_busy || model_abort_busy;

    // Flush protocol seen from the units
    if (snap_cache_req) begin
      cache_requests++;
      check(flush_phase == 1, "cache flush requested out of sequence");
      check(idle_run >= 1 && snap_idle == 8'hFF, "cache flush requested before every unit was idle");
      flush_phase = 2;
      cache_done_armed = 1;
      cache_done_delay = $urandom_range(1, 30);
    end
    // An abort that writes the depth cache back flushes HiZ beside it, and the HiZ table flush
    // waits for that walk's done
    early_req = snap_hiz_req && snap_cache_req && !snap_ttab_req;
    check(early_req == (snap_cache_req && model_abort_busy && !model_inval),
          "early HiZ flush not placed with the depth write-back of an abort");
    if (!model_abort_busy) check(snap_hiz_req == snap_ttab_req, "HiZ and tile table flushes requested apart");
    if (snap_hiz_req && !early_req) begin
      check(!hiz_early_open, "HiZ table flush requested before the early HiZ flush ended");
      check(snap_ttab_req || hiz_table_pending, "HiZ table flush requested without the tile table's");
      hiz_requests++;
      hiz_table_pending = 0;
      hiz_seen = 0;
      hiz_done_armed = 1;
      hiz_done_delay = $urandom_range(0, 30);
    end
    if (snap_ttab_req && !snap_hiz_req) begin
      check(hiz_early_open, "tile table flushed alone with no early HiZ flush running");
      hiz_table_pending = 1;
    end
    if (hiz_early_open && snap_hiz_done) hiz_early_open = 0;
    if (early_req) begin
      hiz_early_open = 1;
      hiz_early_requests++;
      hiz_done_armed = 1;
      hiz_done_delay = $urandom_range(0, 60);
    end

    // An invalidating abort walks the tables beside the cache invalidation
    if (snap_ttab_req) begin
      ttab_requests++;
      if (model_abort_busy && model_inval) begin
        check(flush_phase == 2 || flush_phase == 3,
              "invalidating abort: table flushes requested before the invalidation");
        cache_seen = (flush_phase == 3) || snap_cache_done;
        parallel_flushes++;
      end else begin
        check(flush_phase == 3, "table flushes requested before the cache finished");
        cache_seen = 1;
      end
      flush_phase = 4;
      ttab_seen = 0;
      ttab_done_armed = 1;
      ttab_done_delay = $urandom_range(0, 30);
    end
    if (snap_cache_done && flush_phase == 2) flush_phase = 3;
    idle_run = (snap_idle == 8'hFF) ? idle_run + 1 : 0;
    last_mem_idle = snap_idle[7];
  endfunction

  function automatic void start_abort(input logic [1:0] mode);
    model_abort_busy    = 1;
    model_abort_pending = 0;
    model_discard       = mode[0];
    model_inval         = mode[1];
    flush_phase         = 1;
  endfunction

  function automatic wz_fault_rec_t random_record();
    wz_fault_rec_t rec;
    rec = wz_fault_rec_t'({$urandom(), $urandom(), $urandom()});
    if ($urandom_range(0, 3) == 0) rec.cause = FAULT_WATCHDOG;
    return rec;
  endfunction

  task automatic drive();
    // Fault sources hold a record until it is taken, and raise none in reset
    for (int s = 0; s < Sources; s++) begin
      if (!rst_n) begin
        fault_valid[s] = 1'b0;
        continue;
      end
      if (fault_valid[s] && snap_fault_take[s]) begin
        fault_valid[s] = 1'b0;
        fault_gap[s]   = $urandom_range(0, 3);
      end
      if (!fault_valid[s]) begin
        if (fault_gap[s] != 0) begin
          fault_gap[s]--;
        end else if ($urandom_range(0, 99) < p_fault) begin
          fault_valid[s] = 1'b1;
          fault_rec[s] = random_record();
          fault_raised[s] = cyc;
        end else begin
          fault_rec[s] = random_record();
        end
      end
    end

    // Retired markers and passed samples
    marker_valid = rst_n && ($urandom_range(0, 99) < p_marker);
    marker_code  = wz_event_e'($urandom_range(0, 7));
    if ($urandom_range(0, 1)) marker_code = ($urandom_range(0, 1)) ? EVT_QUERY_BEGIN : EVT_QUERY_END;
    marker_flag = 1'($urandom());
    marker_arg = $urandom();
    passed_valid = rst_n && ($urandom_range(0, 99) < p_count);
    passed_samples = 7'($urandom());

    // Counter increments
    for (int c = 0; c < COUNTERS; c++) begin
      count_inc[c] = ($urandom_range(0, 99) < p_count) ? COUNT_INC_W'($urandom()) : '0;
    end
    fault_lost = (rst_n && $urandom_range(0, 99) < p_lost) ? 2'($urandom_range(1, 2)) : 2'd0;

    // Unit idle flags. Under the hold, units that were all idle at once have no work to start,
    // and a packet taken in the first cycle after the hold reaches their flags a cycle later.
    if (hold_expected && units_all_idle()) drained_under_hold = 1;
    if (!hold_expected && !hold_was_expected) drained_under_hold = 0;
    hold_was_expected = hold_expected;
    for (int u = 0; u < 8; u++) begin
      if (unit_idle[u]) unit_idle[u] = drained_under_hold || !($urandom_range(0, 999) < p_busy);
      else unit_idle[u] = ($urandom_range(0, 9) == 0);
    end

    // Write responses still arriving after the caches report their flush done
    if (mem_busy_left != 0) begin
      unit_idle[7] = 1'b0;
      mem_busy_left--;
    end

    // Flush done pulses
    cache_flush_done = 1'b0;
    hiz_flush_done   = 1'b0;
    ttab_flush_done  = 1'b0;
    if (hiz_done_armed) begin
      if (hiz_done_delay == 0) begin
        hiz_flush_done = 1'b1;
        hiz_done_armed = 0;
      end else begin
        hiz_done_delay--;
      end
    end
    if (cache_done_armed) begin
      if (cache_done_delay == 0) begin
        cache_flush_done = 1'b1;
        cache_done_armed = 0;
      end else begin
        cache_done_delay--;
      end
    end
    if (ttab_done_armed) begin
      if (ttab_done_delay == 0) begin
        ttab_flush_done = 1'b1;
        ttab_done_armed = 0;
      end else begin
        ttab_done_delay--;
      end
    end
  endtask

  // Background models run in their own process, one step per clock. The test thread
  // wakes after them in each cycle, so it sees the model of the edge just taken.
  always begin
    sample ();
    @(posedge clk);
    #1;
    cyc++;
    if (rst_n) observe();
    drive();
    if (cyc > WatchdogCycles) begin
      $display("error: watchdog expired at cycle %0d", cyc);
      $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "wz_control_tb: watchdog");
    end
  end

  task automatic tick();
    @(posedge clk);
    #2;
  endtask

  // ===========================================================================
  // APB bus-functional model
  // ===========================================================================

  task automatic apb_access(input bit write, input int addr, input logic [31:0] data, input logic [3:0] strb,
                            output logic [31:0] rdata, output bit slverr);
    logic [31:0] expected;
    int unsigned waits;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = write ? data : $urandom();
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom());
    // Read data is the register value during the setup phase
    expected = expected_read(addr);
    tick();
    penable = 1'b1;
    waits   = 0;
    tick();
    while (!snap_complete && waits < 4) begin
      waits++;
      tick();
    end
    check(waits == 0, $sformatf("wait state on %s of %h", write ? "write" : "read", addr));
    rdata  = snap_rdata;
    slverr = snap_slverr;
    check(slverr == (reg_kind(addr) == KIND_NONE || (write && reg_kind(addr) == KIND_RO)), $sformatf(
          "PSLVERR %0d on %s of %h", slverr, write ? "write" : "read", addr));
    if (!write) check(rdata == expected, $sformatf("read %h: got %h expected %h", addr, rdata, expected));
    psel = 1'b0;
    penable = 1'b0;
    paddr = 12'($urandom());
    if ($urandom_range(0, 1)) tick();
  endtask

  task automatic apb_write(input int addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    apb_access(1, addr, data, strb, rdata, slverr);
  endtask

  task automatic apb_read(input int addr);
    logic [31:0] rdata;
    bit slverr;
    apb_access(0, addr, 0, 0, rdata, slverr);
  endtask

  function automatic int random_address();
    case ($urandom_range(
        0, 5
    ))
      0: return $urandom_range(0, 'h3F) * 4;
      1: return 'h400 + $urandom_range(0, 255) * 4;
      2: return 'h800 + $urandom_range(0, 63) * 4;
      3: return $urandom_range(0, 'hFFF);
      default: return $urandom_range(0, 'h27) * 4;
    endcase
  endfunction

  // ===========================================================================
  // Test control
  // ===========================================================================

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    model_reset();
    record_time.delete();
    flush_phase = 0;
    cache_seen = 0;
    cache_done_armed = 0;
    hiz_done_armed = 0;
    ttab_done_armed = 0;
    mem_busy_left = 0;
    hold_expected = 0;
    drained_under_hold = 0;
    fault_valid = '0;
    for (int i = 0; i < cycles; i++) tick();
    rst_n = 1'b1;
  endtask

  task automatic finish_test(input string name, input int unsigned start_errors);
    if (errors == start_errors) begin
      tests_passed++;
      $display("PASS: %s", name);
    end else begin
      tests_failed++;
      $display("FAIL: %s", name);
    end
  endtask

  task automatic quiet();
    p_fault = 0;
    p_marker = 0;
    p_count = 0;
    p_busy = 0;
    p_lost = 0;
    unit_idle = 8'hFF;
    while (fault_valid != '0 || staged_valid) tick();
  endtask

  // Reset values, including an access in the first cycle after reset
  task automatic test_reset_values();
    int unsigned start_errors;
    start_errors = errors;
    quiet();
    apply_reset(4);
    apb_read('h000);
    for (int addr = 0; addr < 'h0A0; addr += 4) apb_read(addr);
    for (int addr = 'h400; addr < 'h900; addr += 4) apb_read(addr);
    // Second build reports its own parameters
    small_psel = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    paddr = REG_BUILD;
    pwrite = 1'b0;
    tick();
    penable = 1'b1;
    tick();
    check(snap_small_ready && snap_small_rdata == {12'd0, 4'd10, 8'd16, 4'd7, 4'd1} && !snap_small_slverr,
          $sformatf("second build BUILD reads %h", snap_small_rdata));
    small_psel = 1'b0;
    penable = 1'b0;
    tick();
    finish_test("ctrl_reset_values", start_errors);
  endtask

  // Random register traffic with strobes, bad addresses and read-only writes
  task automatic test_register_access();
    int unsigned start_errors;
    start_errors = errors;
    void'($urandom(21));
    quiet();
    apply_reset(3);
    for (int i = 0; i < 6000; i++) begin
      int addr;
      addr = random_address();
      // Commands are exercised elsewhere
      if (addr == REG_CTRL) continue;
      if ($urandom_range(0, 1)) apb_write(addr, $urandom(), 4'($urandom()));
      else apb_read(addr);
    end
    // Every staging word written and read back
    for (int addr = 'h400; addr < 'h900; addr += 4) apb_write(addr, $urandom(), 4'hF);
    for (int addr = 'h400; addr < 'h900; addr += 4) apb_read(addr);
    finish_test("ctrl_register_access", start_errors);
  endtask

  // Flush sequencing with units going busy and a second FLUSH write
  task automatic test_flush();
    int unsigned start_errors;
    int unsigned spent;
    start_errors = errors;
    void'($urandom(31));
    quiet();
    apply_reset(3);
    apb_write(REG_IRQ_ENABLE, 32'h3F);
    for (int round = 0; round < 20; round++) begin
      int unsigned requests_before;
      requests_before = cache_requests;
      unit_idle = 8'($urandom());
      p_busy = (round % 2) ? 20 : 0;
      apb_write(REG_CTRL, 32'h1, 4'h1);
      apb_read(REG_CTRL);
      apb_read(REG_STATUS);
      apb_write(REG_CTRL, 32'h1, 4'h1);
      for (int i = 0; i < $urandom_range(0, 40); i++) tick();
      p_busy = 0;
      spent  = 0;
      while (model_flush_busy && spent < 2000) begin
        if ($urandom_range(0, 3) == 0) apb_read(REG_CTRL);
        else tick();
        spent++;
      end
      check(!model_flush_busy, "flush did not finish");
      check(cache_requests == requests_before + 1, "flush did not request exactly one cache flush");
      apb_read(REG_IRQ_STATUS);
      apb_write(REG_IRQ_STATUS, 32'h4, 4'h1);
      apb_read(REG_IRQ_STATUS);
      apb_read(REG_STATUS);
    end
    finish_test("ctrl_flush", start_errors);
  endtask

  // Abort in every mode, with units busy, write responses late, a flush before it and
  // commands written while it runs
  task automatic test_abort();
    int unsigned start_errors;
    int unsigned spent;
    start_errors = errors;
    void'($urandom(71));
    quiet();
    apply_reset(3);
    apb_write(REG_IRQ_ENABLE, 32'h0C);
    for (int round = 0; round < 24; round++) begin
      int unsigned aborts_before;
      int unsigned hiz_before;
      int unsigned early_before;
      int unsigned marks_before;
      int unsigned parallel_before;
      logic [1:0] mode;
      aborts_before = aborts_done;
      parallel_before = parallel_flushes;
      hiz_before    = hiz_requests;
      early_before  = hiz_early_requests;
      marks_before  = marks_seen;
      mode          = 2'(round % 4);
      unit_idle     = 8'($urandom());
      p_busy        = (round % 3 == 0) ? 20 : 0;

      // Every third abort is written while a flush runs and waits for it
      if (round % 3 == 1) apb_write(REG_CTRL, 32'h1, 4'h1);
      apb_write(REG_CTRL, {28'd0, mode, 2'b10}, 4'h1);
      apb_read(REG_CTRL);
      apb_read(REG_STATUS);

      // Flush and abort written while the abort runs have no effect
      apb_write(REG_CTRL, 32'h1, 4'h1);
      apb_write(REG_CTRL, {28'd0, mode, 2'b10}, 4'h1);
      for (int i = 0; i < $urandom_range(0, 40); i++) tick();
      p_busy = 0;
      spent  = 0;
      while (command_busy() && spent < 3000) begin
        if (flush_phase == 7 && mem_busy_left == 0 && $urandom_range(0, 1) && !last_mem_idle) tick();
        else if (flush_phase == 4 && ttab_done_armed && ttab_done_delay == 0) mem_busy_left = $urandom_range(0, 12);
        if ($urandom_range(0, 3) == 0) apb_read(REG_CTRL);
        else tick();
        spent++;
      end
      check(!command_busy(), "abort did not finish");
      check(aborts_done == aborts_before + 1, "abort did not complete exactly once");
      check(hiz_requests >= hiz_before + 1, "abort did not flush HiZ");
      check(hiz_early_requests == early_before + (mode[1] ? 0 : 1),
            "early HiZ flushes differ from the abort mode");
      check(marks_seen == marks_before + ((mode != 0) ? 1 : 0), "HiZ abort mark count differs from the mode");
      check(parallel_flushes == parallel_before + (mode[1] ? 1 : 0),
            "table walks beside the invalidation differ from the mode");
      apb_read(REG_IRQ_STATUS);
      apb_write(REG_IRQ_STATUS, 32'hC, 4'h1);
      apb_read(REG_IRQ_STATUS);
      apb_read(REG_STATUS);
    end
    finish_test("ctrl_abort", start_errors);
  endtask

  // Records lost in the tracker's queue, alone and beside records dropped by a full FIFO
  task automatic test_lost_records();
    int unsigned start_errors;
    start_errors = errors;
    void'($urandom(81));
    quiet();
    apply_reset(3);
    apb_write(REG_IRQ_ENABLE, 32'h21);
    for (int round = 0; round < 8; round++) begin
      p_lost  = (round % 2) ? 30 : 5;
      p_fault = (round >= 4) ? 90 : 0;
      for (int i = 0; i < 80; i++) begin
        case ($urandom_range(0, 5))
          0: apb_read(REG_FAULT_OVERFLOW);
          1: apb_read(REG_IRQ_STATUS);
          2: apb_write(REG_IRQ_STATUS, 32'h21, 4'h1);
          3: apb_write(REG_FAULT_POP, 0);
          default: tick();
        endcase
      end
      if (round % 3 == 2) apb_write(REG_FAULT_OVERFLOW, 0);
      quiet();
      apb_read(REG_FAULT_OVERFLOW);
      while (model_fifo.size() != 0) apb_write(REG_FAULT_POP, 0);
    end
    check(model_overflow != 0, "no lost record was counted");
    finish_test("ctrl_lost_records", start_errors);
  endtask

  // Fault bursts past the queue depth, pops, overflow count and clear
  task automatic test_faults();
    int unsigned start_errors;
    start_errors = errors;
    void'($urandom(41));
    quiet();
    apply_reset(3);
    apb_write(REG_IRQ_ENABLE, 32'h31);
    for (int round = 0; round < 12; round++) begin
      p_fault = (round % 3 == 0) ? 90 : 20;
      for (int i = 0; i < 60; i++) begin
        case ($urandom_range(
            0, 9
        ))
          0: apb_write(REG_FAULT_POP, $urandom());
          1: apb_read(REG_FAULT_INFO);
          2: apb_read(REG_FAULT_TILE);
          3: apb_read(REG_FAULT_ADDR_LO);
          4: apb_read(REG_FAULT_ADDR_HI);
          5: apb_read(REG_FAULT_COUNT);
          6: apb_read(REG_STATUS);
          7: apb_read(REG_FAULT_OVERFLOW);
          8: apb_write(REG_IRQ_STATUS, $urandom(), 4'($urandom()));
          default: apb_read(REG_IRQ_STATUS);
        endcase
      end
      if (round % 4 == 3) apb_write(REG_FAULT_OVERFLOW, 0, 4'h0);
      p_fault = 0;
      while (fault_valid != '0 || staged_valid) tick();
      while (model_fifo.size() != 0) begin
        apb_read(REG_FAULT_INFO);
        apb_read(REG_FAULT_ADDR_LO);
        apb_write(REG_FAULT_POP, 0);
      end
      apb_write(REG_FAULT_POP, 0);
      apb_read(REG_FAULT_INFO);
    end
    finish_test("ctrl_faults", start_errors);
  endtask

  // Markers, passed samples and counters, with clears
  task automatic test_queries_counters();
    int unsigned start_errors;
    start_errors = errors;
    void'($urandom(51));
    quiet();
    apply_reset(3);
    apb_write(REG_IRQ_ENABLE, 32'h02);
    p_marker = 10;
    p_count  = 60;
    p_busy   = 5;
    for (int i = 0; i < 3000; i++) begin
      case ($urandom_range(
          0, 5
      ))
        0: apb_read('h40 + 4 * $urandom_range(0, 15));
        1: apb_read('h80 + 4 * $urandom_range(0, 7));
        2: apb_read(REG_QUERY_STATUS);
        3: apb_read(REG_FENCE);
        4: apb_write('h40 + 4 * $urandom_range(0, 15), $urandom(), 4'($urandom()));
        default: apb_write(REG_IRQ_STATUS, 32'h2, 4'h1);
      endcase
    end
    quiet();
    for (int c = 0; c < 16; c++) apb_read('h40 + 4 * c);
    for (int q = 0; q < 8; q++) apb_read('h80 + 4 * q);
    finish_test("ctrl_queries_counters", start_errors);
  endtask

  // Everything at once, with resets in the middle of traffic
  task automatic test_random_mix(input int unsigned seed);
    int unsigned start_errors;
    start_errors = errors;
    void'($urandom(seed));
    quiet();
    apply_reset(3);
    for (int round = 0; round < 6; round++) begin
      p_fault  = 15;
      p_marker = 8;
      p_count  = 40;
      p_busy   = 10;
      for (int i = 0; i < 1500; i++) begin
        int addr;
        addr = random_address();
        if (addr == REG_CTRL && command_busy()) continue;
        if ($urandom_range(0, 1)) apb_write(addr, $urandom(), 4'($urandom()));
        else apb_read(addr);
      end
      // Reset with traffic in flight, then an access right after it
      apply_reset($urandom_range(1, 4));
      apb_read(REG_STATUS);
    end
    quiet();
    while (command_busy()) tick();
    finish_test($sformatf("ctrl_random_mix_seed%0d", seed), start_errors);
  endtask

  initial begin
    psel = 1'b0;
    small_psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cache_flush_done = 1'b0;
    hiz_flush_done = 1'b0;
    ttab_flush_done = 1'b0;
    fault_lost = '0;
    mem_busy_left = 0;
    last_mem_idle = 1'b1;
    hiz_requests = 0;
    hiz_early_requests = 0;
    hiz_early_open = 0;
    hiz_table_pending = 0;
    aborts_done = 0;
    marks_seen = 0;
    parallel_flushes = 0;
    unit_idle = 8'hFF;
    marker_valid = 1'b0;
    marker_code = EVT_NOP;
    marker_flag = 1'b0;
    marker_arg = '0;
    passed_valid = 1'b0;
    passed_samples = '0;
    fault_valid = '0;
    fault_rec = '0;
    count_inc = '0;
    idle_run = 0;
    cache_requests = 0;
    ttab_requests = 0;
    flushes_done = 0;
    for (int s = 0; s < Sources; s++) fault_gap[s] = 0;
    model_reset();

    test_reset_values();
    test_register_access();
    test_flush();
    test_abort();
    test_faults();
    test_lost_records();
    test_queries_counters();
    test_random_mix(61);
    test_random_mix(62);

    $display("info: %0d checks, %0d errors, %0d flushes, %0d aborts", checks, errors, flushes_done, aborts_done);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "wz_control_tb failed");
    $finish;
  end

endmodule
