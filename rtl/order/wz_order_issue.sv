// =============================================================================
// wz_order_issue.sv : Early result intake, shader issue and watchdog
// =============================================================================

module wz_order_issue
  import wz_pkg::*;
#(
    parameter  int unsigned QUADS_IN_FLIGHT = 512,
    localparam int unsigned RingEntries     = order_ring_entries(QUADS_IN_FLIGHT),
    localparam int unsigned RingW           = $clog2(RingEntries),
    localparam int unsigned SlotW           = $clog2(QUADS_IN_FLIGHT),
    localparam int unsigned LogDepth        = QUADS_IN_FLIGHT,
    localparam int unsigned LogW            = $clog2(LogDepth)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   active,
    input logic [TAG_EPOCH_W-1:0] tag_epoch,

    // Early test results
    input  logic             [LANES-1:0] early_order_result_valid,
    output logic                         order_early_result_ready,
    input  wz_early_result_t [LANES-1:0] early_order_result,

    // Result taken: ring flags and slot storage
    output logic             [LANES-1:0]            result_valid,
    output logic             [LANES-1:0][SlotW-1:0] result_slot,
    output logic             [LANES-1:0]            result_killed,
    output wz_early_result_t [LANES-1:0]            result_data,
    output logic             [LANES-1:0]            result_write,

    // Shader issue
    output logic                                    shd_issue_valid,
    input  logic                                    shd_issue_ready,
    output logic             [LANES-1:0]            shd_issue_lane_valid,
    output wz_shader_issue_t [LANES-1:0]            shd_issue_quad,
    output logic             [LANES-1:0]            issue_valid,
    output logic             [LANES-1:0][SlotW-1:0] issue_slot,
    output logic             [      7:0]            order_ctrl_quads_issued,

    // Watchdog
    input  logic          [     31:0]            ctrl_all_watchdog_bound,
    output logic          [LANES-1:0][RingW-1:0] watch_tag,
    input  logic          [LANES-1:0]            watch_outstanding,
    output logic                                 watch_fault_valid,
    output wz_fault_rec_t                        watch_fault,
    input  logic                                 watch_fault_ready,
    output logic                                 issue_idle
);

  typedef struct packed {
    logic [LANES-1:0]             lane_valid;
    wz_shader_issue_t [LANES-1:0] quad;
  } issue_entry_t;

  // Tile and draw index travel with the tag so that an overdue record names the quad
  typedef struct packed {
    logic [RingW-1:0]        tag;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [DRAW_IDX_W-1:0]   draw_idx;
  } watch_quad_t;

  typedef struct packed {
    logic [LANES-1:0]        lane_valid;
    watch_quad_t [LANES-1:0] quad;
    logic [31:0]             time_stamp;
  } log_entry_t;

  typedef struct packed {
    logic [LANES-1:0]        lane_valid;
    watch_quad_t [LANES-1:0] quad;
  } report_entry_t;

  // ===========================================================================
  // Result intake
  // ===========================================================================

  logic             [LANES-1:0] hold_valid_q;
  wz_early_result_t [LANES-1:0] hold_q;
  logic             [LANES-1:0] take;
  logic                         bank_conflict;
  logic                         issue_in_ready;
  logic                         need_issue;
  logic                         drain_all;
  logic                         in_fire;

  // Two surviving results of one bank are written in two cycles
  assign bank_conflict = hold_valid_q[0] && hold_valid_q[1] && !hold_q[0].killed && !hold_q[1].killed &&
      (hold_q[0].tag[0] == hold_q[1].tag[0]);
  assign take[0] = hold_valid_q[0] && (issue_in_ready || hold_q[0].killed);
  assign take[1]       = hold_valid_q[1] && !bank_conflict && (issue_in_ready || hold_q[1].killed) &&
      (take[0] || !hold_valid_q[0]);
  assign need_issue = (hold_valid_q[0] && !hold_q[0].killed) || (hold_valid_q[1] && !hold_q[1].killed);
  assign drain_all = !bank_conflict && (issue_in_ready || !need_issue);

  assign order_early_result_ready = active && drain_all;
  assign in_fire = order_early_result_ready && (early_order_result_valid != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else if (in_fire) begin
      hold_valid_q <= early_order_result_valid;
    end else begin
      hold_valid_q <= hold_valid_q & ~take;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      hold_q <= early_order_result;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_take
    assign result_valid[l]  = take[l];
    assign result_slot[l]   = hold_q[l].tag[SlotW-1:0];
    assign result_killed[l] = hold_q[l].killed;
    assign result_data[l]   = hold_q[l];
    assign result_write[l]  = take[l] && !hold_q[l].killed;
  end

  // ===========================================================================
  // Issue queue
  // ===========================================================================

  issue_entry_t issue_in;
  issue_entry_t issue_out;
  logic         issue_push;
  logic         issue_out_valid;
  logic         issue_pop;
  logic         log_ready;

  /* verilator lint_off UNUSEDSIGNAL */  // the shader sees only part of the result
  function automatic wz_shader_issue_t issue_of(input wz_early_result_t result);
    wz_shader_issue_t quad;
    quad.tag      = {tag_epoch, result.tag};
    quad.tile_x   = result.tile_x;
    quad.tile_y   = result.tile_y;
    quad.quad_idx = result.quad_idx;
    quad.draw_idx = result.draw_idx;
    quad.coverage = result.coverage;
    return quad;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Survivors packed from lane 0
  always_comb begin
    issue_in = '0;
    if (result_write[0]) begin
      issue_in.lane_valid[0] = 1'b1;
      issue_in.quad[0]       = issue_of(hold_q[0]);
      if (result_write[1]) begin
        issue_in.lane_valid[1] = 1'b1;
        issue_in.quad[1]       = issue_of(hold_q[1]);
      end
    end else if (result_write[1]) begin
      issue_in.lane_valid[0] = 1'b1;
      issue_in.quad[0]       = issue_of(hold_q[1]);
    end
  end

  // An empty queue passes the survivors straight to the port, and they enter the
  // queue only when the shader does not take them in that cycle
  logic         queue_valid;
  issue_entry_t queue_out;
  logic         queue_pop;
  logic         issue_bypass;

  assign issue_bypass    = !queue_valid && (result_write != '0);
  assign issue_out_valid = queue_valid || issue_bypass;
  assign issue_out       = queue_valid ? queue_out : issue_in;
  assign queue_pop       = queue_valid && issue_pop;
  assign issue_push      = (result_write != '0) && !(issue_bypass && issue_pop);

  wz_fifo #(
      .WIDTH($bits(issue_entry_t)),
      .DEPTH(4)
  ) u_issue_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (issue_push),
      .fifo_in_ready (issue_in_ready),
      .fifo_in_data  (issue_in),
      .fifo_out_valid(queue_valid),
      .fifo_out_ready(queue_pop),
      .fifo_out_data (queue_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .fifo_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign shd_issue_valid      = active && issue_out_valid && log_ready;
  assign shd_issue_lane_valid = shd_issue_valid ? issue_out.lane_valid : '0;
  assign shd_issue_quad       = issue_out.quad;
  assign issue_pop            = shd_issue_valid && shd_issue_ready;

  for (genvar l = 0; l < LANES; l++) begin : g_issue
    assign issue_valid[l] = issue_pop && issue_out.lane_valid[l];
    assign issue_slot[l]  = issue_out.quad[l].tag[SlotW-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_ctrl_quads_issued <= '0;
    end else begin
      order_ctrl_quads_issued <= 8'(issue_valid[0]) + 8'(issue_valid[1]);
    end
  end

  // ===========================================================================
  // Issue log
  // ===========================================================================

  // The watchdog keeps the issue time of every shader transfer in issue order and
  // checks only the oldest transfer, so an overdue quad is found without a search.
  // The scanner takes one transfer per cycle and queues the overdue tags at their
  // deadline, because a quad that returns while its report waits is still reported.

  logic       [    31:0] now_q;
  logic       [  LogW:0] log_count_q;
  logic       [LogW-1:0] log_wptr_q;
  logic       [LogW-1:0] log_rptr_q;
  log_entry_t            log_in;
  log_entry_t            log_out;
  logic                  log_read;
  logic                  read_pending_q;
  logic                  head_valid_q;
  log_entry_t            head_q;
  logic                  next_valid_q;
  log_entry_t            next_q;
  logic                  head_valid_next;
  log_entry_t            head_next;
  logic                  next_valid_next;
  log_entry_t            next_next;
  logic       [    31:0] age_q;
  logic                  head_pop;

  assign log_ready = (log_count_q < (LogW + 1)'(LogDepth));

  assign log_in.lane_valid = issue_out.lane_valid;
  assign log_in.time_stamp = now_q;
  for (genvar l = 0; l < LANES; l++) begin : g_log_quad
    assign log_in.quad[l].tag      = issue_out.quad[l].tag[RingW-1:0];
    assign log_in.quad[l].tile_x   = issue_out.quad[l].tile_x;
    assign log_in.quad[l].tile_y   = issue_out.quad[l].tile_y;
    assign log_in.quad[l].draw_idx = issue_out.quad[l].draw_idx;
  end

  wz_ram_1r1w #(
      .DEPTH(LogDepth),
      .WIDTH($bits(log_entry_t))
  ) u_log_ram (
      .clk      (clk),
      .ram_write(issue_pop),
      .ram_waddr(log_wptr_q),
      .ram_wdata(log_in),
      .ram_read (log_read),
      .ram_raddr(log_rptr_q),
      .ram_rdata(log_out)
  );

  // Head and next transfer, refilled from the log the cycle after the read
  always_comb begin
    head_valid_next = head_valid_q;
    head_next       = head_q;
    next_valid_next = next_valid_q;
    next_next       = next_q;
    if (head_pop) begin
      head_valid_next = next_valid_q;
      head_next       = next_q;
      next_valid_next = 1'b0;
    end
    if (read_pending_q) begin
      if (!head_valid_next) begin
        head_valid_next = 1'b1;
        head_next       = log_out;
      end else begin
        next_valid_next = 1'b1;
        next_next       = log_out;
      end
    end
  end

  // The written word is readable the cycle after its write
  assign log_read = !next_valid_next && (log_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q          <= '0;
      log_count_q    <= '0;
      log_wptr_q     <= '0;
      log_rptr_q     <= '0;
      read_pending_q <= 1'b0;
      head_valid_q   <= 1'b0;
      next_valid_q   <= 1'b0;
    end else begin
      now_q          <= now_q + 32'd1;
      log_count_q    <= log_count_q + (LogW + 1)'(issue_pop) - (LogW + 1)'(log_read);
      read_pending_q <= log_read;
      head_valid_q   <= head_valid_next;
      next_valid_q   <= next_valid_next;
      if (issue_pop) begin
        log_wptr_q <= log_wptr_q + 1'b1;
      end
      if (log_read) begin
        log_rptr_q <= log_rptr_q + 1'b1;
      end
    end
  end

  // Age lags one cycle: age_q is the head's age less one
  always_ff @(posedge clk) begin
    head_q <= head_next;
    next_q <= next_next;
    age_q  <= now_q - head_next.time_stamp;
  end

  // ===========================================================================
  // Overdue check on the oldest transfer
  // ===========================================================================

  logic          [LANES-1:0] live;
  logic                      overdue;
  report_entry_t             report_in;
  report_entry_t             report_out;
  logic                      report_in_ready;
  logic                      report_push;
  logic                      report_valid;
  logic                      report_pop;
  logic                      report_lane_q;
  logic                      watch_fault_lane;

  for (genvar l = 0; l < LANES; l++) begin : g_watch
    assign watch_tag[l] = head_q.quad[l].tag;
    assign live[l]      = head_q.lane_valid[l] && watch_outstanding[l];
  end

  assign overdue = age_q > ctrl_all_watchdog_bound;
  assign report_push = head_valid_q && (ctrl_all_watchdog_bound != '0) && (live != '0) && overdue &&
      report_in_ready;
  assign head_pop = head_valid_q && ((ctrl_all_watchdog_bound == '0) || (live == '0) || report_push);

  always_comb begin
    report_in.lane_valid = live;
    report_in.quad       = head_q.quad;
  end

  wz_fifo #(
      .WIDTH($bits(report_entry_t)),
      .DEPTH(8)
  ) u_report_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (report_push),
      .fifo_in_ready (report_in_ready),
      .fifo_in_data  (report_in),
      .fifo_out_valid(report_valid),
      .fifo_out_ready(report_pop),
      .fifo_out_data (report_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .fifo_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Lane 0 of the oldest report goes first unless it is empty or already sent
  assign watch_fault_lane  = report_lane_q || !report_out.lane_valid[0];
  assign watch_fault_valid = report_valid;
  // The tag goes in the address field, where it helps to find the shader wave
  always_comb begin
    watch_fault          = '0;
    watch_fault.cause    = FAULT_WATCHDOG;
    watch_fault.addr     = ADDR_W'({tag_epoch, TAG_W'(report_out.quad[watch_fault_lane].tag)});
    watch_fault.tile_x   = report_out.quad[watch_fault_lane].tile_x;
    watch_fault.tile_y   = report_out.quad[watch_fault_lane].tile_y;
    watch_fault.draw_idx = report_out.quad[watch_fault_lane].draw_idx;
  end
  assign report_pop = watch_fault_valid && watch_fault_ready &&
      (watch_fault_lane || !report_out.lane_valid[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_lane_q <= 1'b0;
    end else if (report_pop) begin
      report_lane_q <= 1'b0;
    end else if (watch_fault_valid && watch_fault_ready) begin
      report_lane_q <= 1'b1;
    end
  end

  assign issue_idle = (hold_valid_q == '0) && !issue_out_valid && !report_valid;

endmodule
