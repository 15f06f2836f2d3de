// =============================================================================
// wz_fault_fifo.sv : Fault record arbitration, queue and overflow count
// =============================================================================

module wz_fault_fifo
  import wz_pkg::*;
#(
    parameter int unsigned FAULT_SOURCES = 4,
    parameter int unsigned FAULT_DEPTH   = 16
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic          [        FAULT_SOURCES-1:0] src_ctrl_fault_valid,
    output logic          [        FAULT_SOURCES-1:0] ctrl_src_fault_ready,
    input  wz_fault_rec_t [        FAULT_SOURCES-1:0] src_ctrl_fault,
    input  logic          [                      1:0] src_ctrl_fault_lost,
    input  logic                                      fault_pop,
    input  logic                                      fault_overflow_clear,
    output logic                                      fault_head_valid,
    output wz_fault_rec_t                             fault_head,
    output logic          [$clog2(FAULT_DEPTH+1)-1:0] fault_count,
    output logic          [           APB_DATA_W-1:0] fault_overflow,
    output logic                                      fault_logged,
    output logic                                      fault_dropped,
    output logic                                      fault_watchdog
);

  localparam int unsigned SourceW = (FAULT_SOURCES > 1) ? $clog2(FAULT_SOURCES) : 1;

  // A record waits at most FAULT_SOURCES - 1 cycles for its grant and two more to be queued
  if (FAULT_SOURCES + 2 > 8) begin : g_bad_sources
    $error("wz_fault_fifo: %0d sources cannot meet the 8-cycle logging bound", FAULT_SOURCES);
  end

  // ===========================================================================
  // Round-robin grant
  // ===========================================================================

  logic [      SourceW-1:0] last_grant_q;
  logic [      SourceW-1:0] grant_idx;
  logic                     grant_any;
  logic [FAULT_SOURCES-1:0] grant;

  always_comb begin
    grant_idx = last_grant_q;
    grant_any = 1'b0;
    for (int offset = FAULT_SOURCES; offset >= 1; offset--) begin
      logic [SourceW:0] candidate;
      candidate = (SourceW + 1)'(last_grant_q) + (SourceW + 1)'(offset);
      if (candidate >= (SourceW + 1)'(FAULT_SOURCES)) begin
        candidate = candidate - (SourceW + 1)'(FAULT_SOURCES);
      end
      if (src_ctrl_fault_valid[candidate[SourceW-1:0]]) begin
        grant_idx = candidate[SourceW-1:0];
        grant_any = 1'b1;
      end
    end
  end

  always_comb begin
    grant = '0;
    if (grant_any) begin
      grant[grant_idx] = 1'b1;
    end
  end

  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign ctrl_src_fault_ready = live_q ? grant : '0;

  // ===========================================================================
  // Capture, then queue or drop
  // ===========================================================================

  logic          record_valid_q;
  wz_fault_rec_t record_q;
  logic          queue_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q   <= '0;
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= grant_any && live_q;
      if (grant_any && live_q) begin
        last_grant_q <= grant_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      record_q <= src_ctrl_fault[grant_idx];
    end
  end

  wz_fifo_ram #(
      .WIDTH($bits(wz_fault_rec_t)),
      .DEPTH(FAULT_DEPTH)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (record_valid_q),
      .fifo_in_ready (queue_in_ready),
      .fifo_in_data  (record_q),
      .fifo_out_valid(fault_head_valid),
      .fifo_out_ready(fault_pop),
      .fifo_out_data (fault_head),
      .fifo_count    (fault_count)
  );

  logic [1:0] dropped_count;

  // Records lost in a source queue count like records dropped here
  assign dropped_count  = 2'(record_valid_q && !queue_in_ready) + src_ctrl_fault_lost;
  assign fault_logged   = record_valid_q && queue_in_ready;
  assign fault_dropped  = dropped_count != '0;
  assign fault_watchdog = record_valid_q && (record_q.cause == FAULT_WATCHDOG);

  // ===========================================================================
  // Overflow count
  // ===========================================================================

  logic [APB_DATA_W-1:0] overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (fault_overflow_clear) begin
      overflow_q <= '0;
    end else if (fault_dropped) begin
      overflow_q <= overflow_q + APB_DATA_W'(dropped_count);
    end
  end

  assign fault_overflow = overflow_q;

endmodule
