// =============================================================================
// wz_dc_report_chk.sv : Range report queue checks
// =============================================================================

module wz_dc_report_chk
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    exact_capture,
    input logic                                                    exact_room,
    input logic [$clog2(dc_units(DCACHE_KB)+REPORT_BACKLOG+1)-1:0] exact_count,
    input logic                                                    cache_hiz_report_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Exact reports
  // ===========================================================================

  // Every sendable exact report is queued, never dropped
  a_exact_queued :
  assert property (exact_capture |-> exact_room)
  else $error("an exact range report found its queue full and was dropped");

  // The queue depth holds only while a queued report keeps HiZ from taking descriptors
  a_exact_offered :
  assert property ((exact_count != '0) && $past(exact_count != '0) |-> cache_hiz_report_valid)
  else $error("exact reports are queued and none is offered to HiZ");

endmodule

bind wz_dc_report wz_dc_report_chk #(.DCACHE_KB(DCACHE_KB)) u_dc_report_chk (.*);
