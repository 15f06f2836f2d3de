// =============================================================================
// wz_control.sv : Registers, flush, interrupts, queries and counters
// =============================================================================

module wz_control
  import wz_pkg::*;
#(
    parameter int unsigned MSAA_MAX        = MSAA_MAX_DEFAULT,
    parameter int unsigned QUADS_IN_FLIGHT = QUADS_IN_FLIGHT_DEFAULT,
    parameter int unsigned DCACHE_KB       = DCACHE_KB_DEFAULT,
    parameter int unsigned HIZ_ENTRIES     = HIZ_ENTRIES_DEFAULT,
    parameter int unsigned FAULT_SOURCES   = 4
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                reset_ctrl_out_of_reset,
    input  logic                                                apb_psel,
    input  logic                                                apb_penable,
    input  logic                                                apb_pwrite,
    input  logic           [   APB_ADDR_W-1:0]                  apb_paddr,
    input  logic           [   APB_DATA_W-1:0]                  apb_pwdata,
    input  logic           [ APB_DATA_W/8-1:0]                  apb_pstrb,
    input  logic           [              2:0]                  apb_pprot,
    output logic           [   APB_DATA_W-1:0]                  apb_prdata,
    output logic                                                apb_pready,
    output logic                                                apb_pslverr,
    output logic                                                irq,
    output wz_draw_state_t [  DRAW_STATES-1:0]                  ctrl_front_draw_staging,
    output wz_surface_t    [     SURFACES-1:0]                  ctrl_front_surf_staging,
    output logic           [             31:0]                  ctrl_all_watchdog_bound,
    output logic                                                ctrl_front_hold,
    output logic                                                ctrl_cache_flush_req,
    input  logic                                                cache_ctrl_flush_done,
    output logic                                                ctrl_ttab_flush_req,
    input  logic                                                ttab_ctrl_flush_done,
    output logic                                                ctrl_hiz_flush_req,
    input  logic                                                hiz_ctrl_flush_done,
    output logic                                                ctrl_cache_flush_inval,
    output logic                                                ctrl_all_abort_discard,
    output logic                                                ctrl_hiz_abort_mark,
    input  logic                                                front_ctrl_idle,
    input  logic                                                cache_ctrl_idle,
    input  logic                                                split_ctrl_idle,
    input  logic                                                early_ctrl_idle,
    input  logic                                                late_ctrl_idle,
    input  logic                                                order_ctrl_idle,
    input  logic                                                ttab_ctrl_idle,
    input  logic                                                mem_ctrl_idle,
    input  logic                                                order_ctrl_marker_valid,
    input  wz_event_e                                           order_ctrl_marker_code,
    input  logic                                                order_ctrl_marker_flag,
    input  logic           [             31:0]                  order_ctrl_marker_arg,
    input  logic                                                order_ctrl_passed_valid,
    input  logic           [              6:0]                  order_ctrl_passed_samples,
    input  logic           [FAULT_SOURCES-1:0]                  src_ctrl_fault_valid,
    output logic           [FAULT_SOURCES-1:0]                  ctrl_src_fault_ready,
    input  wz_fault_rec_t  [FAULT_SOURCES-1:0]                  src_ctrl_fault,
    input  logic           [              1:0]                  order_ctrl_fault_lost,
    input  logic           [     COUNTERS-1:0][COUNT_INC_W-1:0] unit_ctrl_count_inc
);

  localparam int unsigned FaultDepth = 16;
  localparam int unsigned FaultCountW = $clog2(FaultDepth + 1);
  localparam int unsigned IdleSettle = 4;
  localparam int unsigned SettleW = $clog2(IdleSettle + 1);
  localparam int unsigned IrqFault = 0;
  localparam int unsigned IrqFence = 1;
  localparam int unsigned IrqFlushDone = 2;
  localparam int unsigned IrqAbortDone = 3;
  localparam int unsigned IrqWatchdog = 4;
  localparam int unsigned IrqOverflow = 5;
  localparam int unsigned IrqBits = 6;

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_DRAIN,
    CMD_CACHE_REQ,
    CMD_CACHE_WAIT,
    CMD_TABLE_REQ,
    CMD_TABLE_WAIT,
    CMD_MEM_WAIT
  } cmd_state_e;

  // ===========================================================================
  // Register block
  // ===========================================================================

  logic [ APB_DATA_W-1:0]                 build_word;
  logic [ APB_DATA_W-1:0]                 status_word;
  logic [ APB_DATA_W-1:0]                 irq_status_word;
  logic [ APB_DATA_W-1:0]                 fence_q;
  logic [ APB_DATA_W-1:0]                 fault_count_word;
  logic [ APB_DATA_W-1:0]                 fault_info_word;
  logic [ APB_DATA_W-1:0]                 fault_tile_word;
  logic [ APB_DATA_W-1:0]                 fault_addr_lo_word;
  logic [ APB_DATA_W-1:0]                 fault_addr_hi_word;
  logic [ APB_DATA_W-1:0]                 fault_overflow;
  logic [ APB_DATA_W-1:0]                 query_status_word;
  logic [   COUNTERS-1:0][APB_DATA_W-1:0] counter_q;
  logic [QUERY_SLOTS-1:0][APB_DATA_W-1:0] query_result_q;
  logic                                   flush_busy;
  logic                                   abort_busy;
  logic [            1:0]                 abort_mode;
  logic [    IrqBits-1:0]                 irq_enable;
  logic                                   flush_start;
  logic                                   abort_start;
  logic [    IrqBits-1:0]                 irq_clear;
  logic [   COUNTERS-1:0]                 counter_clear;
  logic                                   fault_pop;
  logic                                   overflow_clear;

  wz_apb_regs #(
      .IRQ_BITS(IrqBits)
  ) u_apb_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_out_of_reset  (reset_ctrl_out_of_reset),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .regs_build         (build_word),
      .regs_status        (status_word),
      .regs_irq_status    (irq_status_word),
      .regs_fence         (fence_q),
      .regs_fault_count   (fault_count_word),
      .regs_fault_info    (fault_info_word),
      .regs_fault_tile    (fault_tile_word),
      .regs_fault_addr_lo (fault_addr_lo_word),
      .regs_fault_addr_hi (fault_addr_hi_word),
      .regs_fault_overflow(fault_overflow),
      .regs_query_status  (query_status_word),
      .regs_counter       (counter_q),
      .regs_query_result  (query_result_q),
      .regs_flush_busy    (flush_busy),
      .regs_abort_busy    (abort_busy),
      .regs_draw_staging  (ctrl_front_draw_staging),
      .regs_surf_staging  (ctrl_front_surf_staging),
      .regs_abort_mode    (abort_mode),
      .regs_irq_enable    (irq_enable),
      .regs_watchdog      (ctrl_all_watchdog_bound),
      .regs_flush_start   (flush_start),
      .regs_abort_start   (abort_start),
      .regs_irq_clear     (irq_clear),
      .regs_counter_clear (counter_clear),
      .regs_fault_pop     (fault_pop),
      .regs_overflow_clear(overflow_clear)
  );

  // Build identification
  assign build_word = {
    12'd0, 4'($clog2(HIZ_ENTRIES)), 8'(DCACHE_KB), 4'($clog2(QUADS_IN_FLIGHT)), 4'($clog2(MSAA_MAX))
  };

  // ===========================================================================
  // Fault records
  // ===========================================================================

  logic                            fault_head_valid;
  wz_fault_rec_t                   fault_head;
  logic          [FaultCountW-1:0] fault_count;
  logic                            fault_logged;
  logic                            fault_dropped;
  logic                            fault_watchdog;

  wz_fault_fifo #(
      .FAULT_SOURCES(FAULT_SOURCES),
      .FAULT_DEPTH  (FaultDepth)
  ) u_fault_fifo (
      .clk                 (clk),
      .rst_n               (rst_n),
      .src_ctrl_fault_valid(src_ctrl_fault_valid),
      .ctrl_src_fault_ready(ctrl_src_fault_ready),
      .src_ctrl_fault      (src_ctrl_fault),
      .src_ctrl_fault_lost (order_ctrl_fault_lost),
      .fault_pop           (fault_pop),
      .fault_overflow_clear(overflow_clear),
      .fault_head_valid    (fault_head_valid),
      .fault_head          (fault_head),
      .fault_count         (fault_count),
      .fault_overflow      (fault_overflow),
      .fault_logged        (fault_logged),
      .fault_dropped       (fault_dropped),
      .fault_watchdog      (fault_watchdog)
  );

  assign fault_count_word = APB_DATA_W'(fault_count);

  always_comb begin
    fault_info_word    = '0;
    fault_tile_word    = '0;
    fault_addr_lo_word = '0;
    fault_addr_hi_word = '0;
    if (fault_head_valid) begin
      fault_info_word[31]    = 1'b1;
      fault_info_word[3:0]   = fault_head.cause;
      fault_info_word[5:4]   = fault_head.surface;
      fault_info_word[9:6]   = fault_head.draw_idx;
      fault_tile_word[11:0]  = fault_head.tile_x;
      fault_tile_word[27:16] = fault_head.tile_y;
      fault_addr_lo_word     = fault_head.addr[31:0];
      fault_addr_hi_word     = APB_DATA_W'(fault_head.addr[ADDR_W-1:32]);
    end
  end

  // ===========================================================================
  // Flush and abort sequence
  // ===========================================================================

  cmd_state_e               cmd_state_q;
  logic                     cmd_abort_q;
  logic                     abort_pending_q;
  logic                     abort_discard_q;
  logic                     abort_inval_q;
  logic                     units_idle;
  logic       [SettleW-1:0] idle_run_q;
  logic                     idle_settled;
  logic                     mem_idle_q;
  logic                     hold_q;
  logic                     hiz_done_q;
  logic                     ttab_done_q;
  logic                     hiz_early_req;
  logic                     hiz_early_open_q;
  logic                     hiz_table_due_q;
  logic                     hiz_table_due;
  logic                     hiz_table_req;
  logic                     tables_req;
  logic                     tables_done;
  logic                     cmd_start;
  logic                     cmd_done;
  logic                     flush_done;
  logic                     abort_done;

  assign units_idle = front_ctrl_idle && cache_ctrl_idle && split_ctrl_idle && early_ctrl_idle &&
      late_ctrl_idle && order_ctrl_idle && ttab_ctrl_idle && mem_ctrl_idle;

  // Idle flags are registered in each unit, so a packet moving between two units can
  // leave both flags set for a cycle. Idle must hold for several cycles in a row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run_q <= '0;
    end else if (!units_idle) begin
      idle_run_q <= '0;
    end else if (idle_run_q != SettleW'(IdleSettle)) begin
      idle_run_q <= idle_run_q + 1'b1;
    end
  end

  assign idle_settled = (idle_run_q == SettleW'(IdleSettle));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_idle_q <= 1'b0;
    end else begin
      mem_idle_q <= mem_ctrl_idle;
    end
  end

  // An abort written while a flush runs waits for the flush, and a flush written while an
  // abort runs or waits is ignored because the abort writes the caches back as well
  assign cmd_start = (cmd_state_q == CMD_IDLE) && (abort_start || abort_pending_q || flush_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending_q <= 1'b0;
    end else if (cmd_start) begin
      abort_pending_q <= 1'b0;
    end else if (abort_start && !cmd_abort_q) begin
      abort_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_abort_q     <= 1'b0;
      abort_discard_q <= 1'b0;
      abort_inval_q   <= 1'b0;
    end else if (cmd_start) begin
      cmd_abort_q     <= abort_start || abort_pending_q;
      abort_discard_q <= (abort_start || abort_pending_q) && abort_mode[0];
      abort_inval_q   <= (abort_start || abort_pending_q) && abort_mode[1];
    end else if (cmd_done) begin
      cmd_abort_q     <= 1'b0;
      abort_discard_q <= 1'b0;
      abort_inval_q   <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q <= CMD_IDLE;
      hold_q      <= 1'b0;
    end else begin
      unique case (cmd_state_q)
        CMD_IDLE: begin
          if (cmd_start) begin
            cmd_state_q <= CMD_DRAIN;
            hold_q      <= 1'b1;
          end
        end
        CMD_DRAIN: begin
          if (idle_settled) begin
            cmd_state_q <= CMD_CACHE_REQ;
          end
        end
        CMD_CACHE_REQ: begin
          cmd_state_q <= CMD_CACHE_WAIT;
        end
        CMD_CACHE_WAIT: begin
          if (cache_ctrl_flush_done && abort_inval_q) begin
            cmd_state_q <= CMD_TABLE_WAIT;
          end else if (cache_ctrl_flush_done) begin
            cmd_state_q <= CMD_TABLE_REQ;
          end
        end
        CMD_TABLE_REQ: begin
          cmd_state_q <= CMD_TABLE_WAIT;
        end
        CMD_TABLE_WAIT: begin
          if (tables_done && cmd_abort_q) begin
            cmd_state_q <= CMD_MEM_WAIT;
          end else if (tables_done) begin
            cmd_state_q <= CMD_IDLE;
            hold_q      <= 1'b0;
          end
        end
        CMD_MEM_WAIT: begin
          if (mem_idle_q && units_idle) begin
            cmd_state_q <= CMD_IDLE;
            hold_q      <= 1'b0;
          end
        end
        default: begin
          cmd_state_q <= CMD_IDLE;
          hold_q      <= 1'b0;
        end
      endcase
    end
  end

  // Early HiZ pass
  // HiZ line write-backs are bound by their 12 write IDs, so an abort that writes the depth
  // cache back starts a HiZ flush walk together with it and lets the two run side by side.
  // The walk after the depth tiles then finds only the lines that their range reports dirtied.
  assign hiz_early_req = (cmd_state_q == CMD_CACHE_REQ) && cmd_abort_q && !abort_inval_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hiz_early_open_q <= 1'b0;
    end else if (hiz_early_req) begin
      hiz_early_open_q <= 1'b1;
    end else if (hiz_ctrl_flush_done) begin
      hiz_early_open_q <= 1'b0;
    end
  end

  // HiZ records and tile states do not depend on each other, so both are written back at once
  // after the depth tiles, whose write-back sends the last range reports and state updates.
  // An invalidating abort drops the depth tiles without a report or a state update, so its
  // table walks start together with the invalidation and run beside it. The HiZ request waits
  // for the early HiZ pass to report done, so that each done answers its own request.
  assign tables_req = (cmd_state_q == CMD_TABLE_REQ) || ((cmd_state_q == CMD_CACHE_REQ) && abort_inval_q);
  assign hiz_table_due = tables_req || hiz_table_due_q;
  assign hiz_table_req = hiz_table_due && !hiz_early_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hiz_table_due_q <= 1'b0;
    end else begin
      hiz_table_due_q <= hiz_table_due && !hiz_table_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hiz_done_q <= 1'b0;
    end else if (hiz_table_req) begin
      hiz_done_q <= 1'b0;
    end else begin
      hiz_done_q <= hiz_done_q || (hiz_ctrl_flush_done && !hiz_early_open_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ttab_done_q <= 1'b0;
    end else if (tables_req) begin
      ttab_done_q <= 1'b0;
    end else begin
      ttab_done_q <= ttab_done_q || ttab_ctrl_flush_done;
    end
  end

  assign tables_done = (cmd_state_q == CMD_TABLE_WAIT) && !hiz_table_due_q &&
      (hiz_done_q || hiz_ctrl_flush_done) && (ttab_done_q || ttab_ctrl_flush_done);

  // An abort ends with every unit idle, so STATUS.IDLE reads 1 once ABORT_DONE is set
  assign cmd_done   = (tables_done && !cmd_abort_q) || ((cmd_state_q == CMD_MEM_WAIT) && mem_idle_q && units_idle);
  assign flush_done = cmd_done && !cmd_abort_q;
  assign abort_done = cmd_done && cmd_abort_q;
  assign flush_busy = (cmd_state_q != CMD_IDLE) && !cmd_abort_q;
  assign abort_busy = ((cmd_state_q != CMD_IDLE) && cmd_abort_q) || abort_pending_q;

  assign ctrl_front_hold = hold_q;
  assign ctrl_cache_flush_req = (cmd_state_q == CMD_CACHE_REQ);
  assign ctrl_hiz_flush_req = hiz_table_req || hiz_early_req;
  assign ctrl_ttab_flush_req = tables_req;
  assign ctrl_cache_flush_inval = abort_inval_q;
  assign ctrl_all_abort_discard = abort_discard_q;

  // Depth writes were dropped by a discard or an invalidating abort, so HiZ can no longer
  // trust its records of any surface
  assign ctrl_hiz_abort_mark = tables_done && cmd_abort_q && (abort_discard_q || abort_inval_q);

  // ===========================================================================
  // Status and interrupt
  // ===========================================================================

  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_set;
  logic               block_idle;
  logic               fence_retire;

  assign block_idle   = units_idle && !flush_busy && !abort_busy;

  assign status_word  = {16'd0, 8'(fault_count), 4'd0, fault_head_valid, abort_busy, flush_busy, block_idle};

  assign fence_retire = order_ctrl_marker_valid && order_ctrl_marker_code == EVT_FENCE;

  always_comb begin
    irq_set               = '0;
    irq_set[IrqFault]     = fault_logged || fault_dropped;
    irq_set[IrqFence]     = fence_retire && order_ctrl_marker_flag;
    irq_set[IrqFlushDone] = flush_done;
    irq_set[IrqAbortDone] = abort_done;
    irq_set[IrqWatchdog]  = fault_watchdog;
    irq_set[IrqOverflow]  = fault_dropped;
  end

  // An event in the cycle of a clearing write stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_status_word = APB_DATA_W'(irq_status_q);
  // The flag falls with the reset input itself, so irq stays low in reset also under random
  // initial state, where a reset that starts low reaches these flops only at the first edge
  assign irq             = reset_ctrl_out_of_reset && |(irq_status_q & irq_enable);

  // ===========================================================================
  // Fence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= '0;
    end else if (fence_retire) begin
      fence_q <= order_ctrl_marker_arg;
    end
  end

  // ===========================================================================
  // Occlusion queries
  // ===========================================================================

  // Samples reported in the cycle of a marker count as older than the marker.
  logic [QUERY_SLOTS-1:0] query_active_q;
  logic [QUERY_SLOTS-1:0] query_ready_q;
  logic                   query_begin;
  logic                   query_end;
  logic [QUERY_IDX_W-1:0] query_slot;

  assign query_begin = order_ctrl_marker_valid && order_ctrl_marker_code == EVT_QUERY_BEGIN;
  assign query_end   = order_ctrl_marker_valid && order_ctrl_marker_code == EVT_QUERY_END;
  assign query_slot  = order_ctrl_marker_arg[QUERY_IDX_W-1:0];

  for (genvar slot = 0; slot < QUERY_SLOTS; slot++) begin : g_query
    logic slot_begin;
    logic slot_end;
    logic slot_add;

    assign slot_begin = query_begin && query_slot == QUERY_IDX_W'(slot);
    assign slot_end   = query_end && query_slot == QUERY_IDX_W'(slot);
    assign slot_add   = order_ctrl_passed_valid && query_active_q[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        query_active_q[slot] <= 1'b0;
        query_ready_q[slot]  <= 1'b0;
        query_result_q[slot] <= '0;
      end else begin
        if (slot_begin) begin
          query_active_q[slot] <= 1'b1;
          query_ready_q[slot]  <= 1'b0;
          query_result_q[slot] <= '0;
        end else begin
          if (slot_end) begin
            query_active_q[slot] <= 1'b0;
            query_ready_q[slot]  <= 1'b1;
          end
          if (slot_add) begin
            query_result_q[slot] <= query_result_q[slot] + APB_DATA_W'(order_ctrl_passed_samples);
          end
        end
      end
    end
  end

  assign query_status_word = {16'd0, query_ready_q, query_active_q};

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Busy cycles are counted here, so that counter's increment input is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNTERS-1:0][COUNT_INC_W-1:0] count_inc;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    count_inc                  = unit_ctrl_count_inc;
    count_inc[CNT_BUSY_CYCLES] = COUNT_INC_W'(!block_idle);
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[counter] <= '0;
      end else if (counter_clear[counter]) begin
        counter_q[counter] <= '0;
      end else if (count_inc[counter] != '0) begin
        counter_q[counter] <= counter_q[counter] + APB_DATA_W'(count_inc[counter]);
      end
    end
  end

endmodule
