// =============================================================================
// wz_dc_report_chk.sv : Range report queue checks
// =============================================================================

module wz_dc_report_chk
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic exact_capture,
    input logic exact_room,
    input logic [$clog2(dc_units(DCACHE_KB)+REPORT_BACKLOG+1)-1:0] exact_count,
    input logic cache_hiz_report_valid,
    input logic tags_report_touch_valid,
    input logic tags_report_touch_alloc,
    input logic [CACHE_ENTRY_W-1:0] tags_report_touch_entry,
    input logic [HIZ_SEQ_W-1:0] tags_report_touch_seq,
    input logic tags_report_touch_direct,
    input logic [dc_units(DCACHE_KB)-1:0] tags_all_installed,
    input logic [dc_units(DCACHE_KB)-1:0] tags_all_poisoned,
    input logic direct_take,
    input logic [$clog2(dc_units(DCACHE_KB))-1:0] direct_pick_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only the number and the exact flag are checked
    input wz_hiz_report_t cache_hiz_report
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Entries = dc_units(DCACHE_KB);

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

  // ===========================================================================
  // Direct reports
  // ===========================================================================

  // Shadow of each entry's last direct writer: armed by its touch, spoiled by any poisoning
  // of the entry or by a touch with another number, and spent by its report
  logic [  Entries-1:0]                shadow_armed_q;
  logic [  Entries-1:0]                shadow_spoiled_q;
  logic [  Entries-1:0][HIZ_SEQ_W-1:0] shadow_seq_q;
  logic [HIZ_SEQ_W-1:0]                taken_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_armed_q   <= '0;
      shadow_spoiled_q <= '0;
      shadow_seq_q     <= '0;
      taken_seq_q      <= '0;
    end else begin
      taken_seq_q <= shadow_seq_q[direct_pick_q];
      for (int unsigned e = 0; e < Entries; e++) begin
        if (tags_all_poisoned[e]) begin
          shadow_spoiled_q[e] <= 1'b1;
        end
        if (direct_take && direct_pick_q == $clog2(Entries)'(e)) begin
          shadow_armed_q[e] <= 1'b0;
        end
        if (tags_report_touch_valid && tags_report_touch_entry == CACHE_ENTRY_W'(e)) begin
          if (tags_report_touch_direct) begin
            shadow_armed_q[e]   <= 1'b1;
            shadow_spoiled_q[e] <= 1'b0;
            shadow_seq_q[e]     <= tags_report_touch_seq;
          end else if (tags_report_touch_alloc || tags_report_touch_seq != shadow_seq_q[e]) begin
            shadow_armed_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // A direct report leaves only from an installed, unpoisoned entry, once per direct writer,
  // and never after the entry has been poisoned since that writer's touch
  a_direct_unpoisoned :
  assert property (direct_take |-> tags_all_installed[direct_pick_q] && !tags_all_poisoned[direct_pick_q])
  else
    $error(
        "direct range report taken from entry %0d while not installed or poisoned", direct_pick_q
    );

  a_direct_armed :
  assert property (direct_take |-> shadow_armed_q[direct_pick_q] && !shadow_spoiled_q[direct_pick_q])
  else $error("direct range report from entry %0d without a live direct writer", direct_pick_q);

  a_direct_number :
  assert property (direct_take |=> cache_hiz_report_valid && !cache_hiz_report.exact &&
                                   cache_hiz_report.seq == taken_seq_q)
  else $error("direct range report does not carry its writer's number");

endmodule

bind wz_dc_report wz_dc_report_chk #(.DCACHE_KB(DCACHE_KB)) u_dc_report_chk (.*);
