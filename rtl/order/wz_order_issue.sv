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
    input logic clk,
    input logic rst_n,
    input logic active,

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
    input  logic [     31:0]            ctrl_all_watchdog_bound,
    output logic [LANES-1:0][RingW-1:0] watch_tag,
    input  logic [LANES-1:0]            watch_outstanding,
    output logic                        watch_fault_valid,
    output logic [RingW-1:0]            watch_fault_tag,
    input  logic                        watch_fault_ready,
    output logic                        issue_idle
);

  typedef struct packed {
    logic [LANES-1:0]             lane_valid;
    wz_shader_issue_t [LANES-1:0] quad;
  } issue_entry_t;

  typedef struct packed {
    logic [LANES-1:0]            lane_valid;
    logic [LANES-1:0][RingW-1:0] tag;
    logic [31:0]                 time_stamp;
  } log_entry_t;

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
    quad.tag      = result.tag;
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

  assign issue_push = result_write != '0;

  wz_fifo #(
      .WIDTH($bits(issue_entry_t)),
      .DEPTH(4)
  ) u_issue_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (issue_push),
      .fifo_in_ready (issue_in_ready),
      .fifo_in_data  (issue_in),
      .fifo_out_valid(issue_out_valid),
      .fifo_out_ready(issue_pop),
      .fifo_out_data (issue_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .fifo_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign shd_issue_valid      = issue_out_valid && log_ready;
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

  logic       [     31:0] now_q;
  logic       [   LogW:0] log_count_q;
  logic       [ LogW-1:0] log_wptr_q;
  logic       [ LogW-1:0] log_rptr_q;
  log_entry_t             log_in;
  log_entry_t             log_out;
  logic                   log_read;
  logic                   log_drop;
  logic                   read_pending_q;
  logic                   entry_valid_q;
  log_entry_t             entry_q;
  logic       [LANES-1:0] reported_q;
  logic                   age_valid_q;
  logic       [     31:0] age_q;
  logic                   watch_fault_lane;

  assign log_ready = (log_count_q < (LogW + 1)'(LogDepth));

  assign log_in.lane_valid = issue_out.lane_valid;
  assign log_in.time_stamp = now_q;
  for (genvar l = 0; l < LANES; l++) begin : g_log_tag
    assign log_in.tag[l] = issue_out.quad[l].tag[RingW-1:0];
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

  // A read is started once the previous entry is dropped; the written word is
  // readable the cycle after its write
  assign log_read = !read_pending_q && !entry_valid_q && (log_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q          <= '0;
      log_count_q    <= '0;
      log_wptr_q     <= '0;
      log_rptr_q     <= '0;
      read_pending_q <= 1'b0;
      entry_valid_q  <= 1'b0;
      reported_q     <= '0;
      age_valid_q    <= 1'b0;
    end else begin
      now_q          <= now_q + 32'd1;
      log_count_q    <= log_count_q + (LogW + 1)'(issue_pop) - (LogW + 1)'(log_read);
      read_pending_q <= log_read;
      if (issue_pop) begin
        log_wptr_q <= log_wptr_q + 1'b1;
      end
      if (log_read) begin
        log_rptr_q <= log_rptr_q + 1'b1;
      end
      if (read_pending_q) begin
        entry_valid_q <= 1'b1;
        reported_q    <= '0;
        age_valid_q   <= 1'b0;
      end else if (log_drop) begin
        entry_valid_q <= 1'b0;
        age_valid_q   <= 1'b0;
      end else if (entry_valid_q) begin
        age_valid_q <= 1'b1;
        if (watch_fault_valid && watch_fault_ready) begin
          reported_q[watch_fault_lane] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      entry_q <= log_out;
    end
    age_q <= now_q - entry_q.time_stamp;
  end

  // ===========================================================================
  // Overdue check on the oldest transfer
  // ===========================================================================

  logic [LANES-1:0] live;
  logic             overdue;

  for (genvar l = 0; l < LANES; l++) begin : g_watch
    assign watch_tag[l] = entry_q.tag[l];
    assign live[l]      = entry_q.lane_valid[l] && !reported_q[l] && watch_outstanding[l];
  end

  assign overdue = age_valid_q && (age_q > ctrl_all_watchdog_bound);
  assign log_drop = entry_valid_q && ((live == '0) || (ctrl_all_watchdog_bound == '0));

  assign watch_fault_lane = !live[0];
  assign watch_fault_valid = entry_valid_q && !log_drop && overdue;
  assign watch_fault_tag = entry_q.tag[watch_fault_lane];

  assign issue_idle = (hold_valid_q == '0) && !issue_out_valid;

endmodule
