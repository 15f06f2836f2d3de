// =============================================================================
// wz_control_chk.sv : Control unit bus, flush and fault assertions
// =============================================================================

module wz_control_chk
  import wz_pkg::*;
#(
    parameter int unsigned FAULT_SOURCES = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     apb_psel,
    input logic                     apb_penable,
    input logic                     apb_pready,
    input logic                     apb_pslverr,
    input logic [   APB_DATA_W-1:0] apb_prdata,
    input logic                     irq,
    input logic [              5:0] irq_status_q,
    input logic [              5:0] irq_enable,
    input logic                     ctrl_front_hold,
    input logic                     flush_busy,
    input logic                     ctrl_cache_flush_req,
    input logic                     ctrl_ttab_flush_req,
    input logic                     ctrl_hiz_flush_req,
    input logic                     abort_busy,
    input logic                     abort_pending_q,
    input logic                     ctrl_all_abort_discard,
    input logic                     ctrl_cache_flush_inval,
    input logic                     ctrl_hiz_abort_mark,
    input logic                     abort_done,
    input logic                     block_idle,
    input logic                     mem_ctrl_idle,
    input logic [FAULT_SOURCES-1:0] src_ctrl_fault_valid,
    input logic [FAULT_SOURCES-1:0] ctrl_src_fault_ready,
    input logic [              4:0] fault_count
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !apb_pready && ctrl_src_fault_ready == '0 &&
                   !ctrl_cache_flush_req && !ctrl_ttab_flush_req && !ctrl_hiz_flush_req && !ctrl_front_hold &&
                   !ctrl_all_abort_discard && !ctrl_hiz_abort_mark && !irq)
  else $error("%m: output active in reset");

  // ===========================================================================
  // APB
  // ===========================================================================

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("%m: PSLVERR outside the last access cycle");

  a_rdata_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_prdata != '0 |-> apb_psel && apb_penable && apb_pready)
  else $error("%m: read data driven outside an access");

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_pready)
  else $error("%m: wait state after a setup phase");

  // ===========================================================================
  // Interrupt and flush
  // ===========================================================================

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable))
  else $error("%m: interrupt does not follow status and enable");

  a_hold_during_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_busy |-> ctrl_front_hold)
  else $error("%m: rasterizer not held during a flush");

  a_cache_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_cache_flush_req |=> !ctrl_cache_flush_req)
  else $error("%m: cache flush request longer than one cycle");

  a_ttab_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_ttab_flush_req |=> !ctrl_ttab_flush_req)
  else $error("%m: tile table flush request longer than one cycle");

  a_tables_together :
  assert property (@(posedge clk) disable iff (!rst_n) flush_busy |-> ctrl_hiz_flush_req == ctrl_ttab_flush_req)
  else $error("%m: HiZ and tile table flushes requested apart in a flush");

  a_hiz_alone_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_hiz_flush_req != ctrl_ttab_flush_req |->
                   abort_busy && !abort_pending_q)
  else $error("%m: HiZ and tile table flushes requested apart outside an abort");

  a_tables_with_inval :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_ttab_flush_req |->
                   (!ctrl_cache_flush_req || ctrl_cache_flush_inval))
  else $error("%m: table flush not placed as the abort mode requires");

  // ===========================================================================
  // Abort
  // ===========================================================================

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(flush_busy && abort_busy && !abort_pending_q))
  else $error("%m: flush and abort run at once");

  a_hold_during_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_busy && !abort_pending_q |-> ctrl_front_hold)
  else $error("%m: rasterizer not held during an abort");

  a_discard_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) (ctrl_all_abort_discard || ctrl_cache_flush_inval) |->
                   abort_busy && !abort_pending_q)
  else $error("%m: abort mode driven outside an abort");

  a_discard_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_abort_discard && !$past(
      ctrl_all_abort_discard
  ) |-> $past(
      !abort_busy || abort_pending_q
  ))
  else $error("%m: discard raised after the abort started");

  a_mark_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_hiz_abort_mark |->
                   abort_busy && !abort_pending_q ##1 !ctrl_hiz_abort_mark)
  else $error("%m: HiZ abort mark outside an abort or longer than one cycle");

  a_abort_done_mem_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |-> mem_ctrl_idle)
  else $error("%m: abort done with memory transactions outstanding");

  a_abort_done_status_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |=> block_idle)
  else $error("%m: STATUS.IDLE not set when ABORT_DONE is set");

  // ===========================================================================
  // Fault sources
  // ===========================================================================

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctrl_src_fault_ready))
  else $error("%m: more than one fault source granted");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (ctrl_src_fault_ready & ~src_ctrl_fault_valid) == '0)
  else $error("%m: fault grant without a request");

  a_fault_count :
  assert property (@(posedge clk) disable iff (!rst_n) fault_count <= 5'd16)
  else $error("%m: fault queue above its depth");

  // Round robin: a waiting source is granted within FAULT_SOURCES cycles
  for (genvar source = 0; source < FAULT_SOURCES; source++) begin : g_source
    int unsigned wait_cycles;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_cycles <= 0;
      end else if (src_ctrl_fault_valid[source] && !ctrl_src_fault_ready[source]) begin
        wait_cycles <= wait_cycles + 1;
      end else begin
        wait_cycles <= 0;
      end
    end

    a_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < FAULT_SOURCES)
    else $error("%m: fault source %0d waited %0d cycles", source, wait_cycles);
  end

endmodule

bind wz_control wz_control_chk #(
    .FAULT_SOURCES(FAULT_SOURCES)
) u_control_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_pready            (apb_pready),
    .apb_pslverr           (apb_pslverr),
    .apb_prdata            (apb_prdata),
    .irq                   (irq),
    .irq_status_q          (irq_status_q),
    .irq_enable            (irq_enable),
    .ctrl_front_hold       (ctrl_front_hold),
    .flush_busy            (flush_busy),
    .ctrl_cache_flush_req  (ctrl_cache_flush_req),
    .ctrl_ttab_flush_req   (ctrl_ttab_flush_req),
    .ctrl_hiz_flush_req    (ctrl_hiz_flush_req),
    .abort_busy            (abort_busy),
    .abort_pending_q       (abort_pending_q),
    .ctrl_all_abort_discard(ctrl_all_abort_discard),
    .ctrl_cache_flush_inval(ctrl_cache_flush_inval),
    .ctrl_hiz_abort_mark   (ctrl_hiz_abort_mark),
    .abort_done            (abort_done),
    .block_idle            (block_idle),
    .mem_ctrl_idle         (mem_ctrl_idle),
    .src_ctrl_fault_valid  (src_ctrl_fault_valid),
    .ctrl_src_fault_ready  (ctrl_src_fault_ready),
    .fault_count           (fault_count)
);
