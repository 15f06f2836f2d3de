// =============================================================================
// wz_hiz_pend_chk.sv : HiZ provisional range table assertions
// =============================================================================

module wz_hiz_pend_chk
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned SEQ_W = HIZ_SEQ_W
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              pend_lookup_valid_s2,
    input logic       [      SURF_IDX_W-1:0] surface_s3_q,
    input logic       [    LINE_INDEX_W-1:0] line_index_s3_q,
    input logic       [      HIZ_PEND_W-1:0] index_s3,
    input logic       [HIZ_PEND_ENTRIES-1:0] valid_q,
    input hiz_pend_t  [HIZ_PEND_ENTRIES-1:0] entry_q,
    input logic                              hit_s3,
    input hiz_pend_t                         view_s3,
    input logic                              write_s3,
    input logic                              write_valid_s3,
    input hiz_pend_t                         write_entry_s3,
    input logic                              pend_hit_s3,
    input logic                              pend_set_s3,
    input hiz_range_t                        pend_set_range_s3,
    input logic       [           SEQ_W-1:0] pend_set_seq_s3,
    input logic                              pend_widen_s3,
    input hiz_range_t                        pend_widen_range_s3,
    input logic                              pend_drop_s3
);

  localparam int unsigned Entries = HIZ_PEND_ENTRIES;
  localparam int unsigned LineBits = HIZ_PEND_W - HIZ_SLOT_W;

  logic valid_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= pend_lookup_valid_s2;
    end
  end

  // ===========================================================================
  // Forwarded view equals the table after the last edge
  // ===========================================================================

  logic live_hit;

  assign live_hit = valid_q[index_s3] && (entry_q[index_s3].surface == surface_s3_q) &&
      (entry_q[index_s3].line_index == line_index_s3_q);

  a_view_live :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3_q |->
      (hit_s3 == live_hit) && (!live_hit || (view_s3 == entry_q[index_s3])))
  else $error("%m: S3 view of slot %0d (hit %0d) differs from the table (hit %0d)", index_s3, hit_s3, live_hit);

  // ===========================================================================
  // Table contents
  // ===========================================================================

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    a_entry_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[e] |-> entry_q[e].line_index[LineBits-1:0] == LineBits'(e / HIZ_LINE_TILES))
    else $error("%m: entry %0d holds line index %0h of another slot", e, entry_q[e].line_index);

    a_entry_ordered :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[e] |-> !is_poison(entry_q[e].range))
    else $error("%m: entry %0d holds a crossed range", e);
  end

  // ===========================================================================
  // Updates
  // ===========================================================================

  // A set takes the writer's direct range and number, and a widening contains both ranges
  a_set :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3_q && pend_set_s3 && write_valid_s3 |->
      write_s3 && (write_entry_s3.range == pend_set_range_s3) &&
      (SEQ_W'(write_entry_s3.seq) == pend_set_seq_s3) &&
      (write_entry_s3.surface == surface_s3_q) && (write_entry_s3.line_index == line_index_s3_q))
  else $error("%m: set of slot %0d did not take the direct range", index_s3);

  a_widen :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s3_q && pend_widen_s3 && !pend_set_s3 && !pend_drop_s3 && pend_hit_s3 && write_valid_s3 |->
      write_s3 && (write_entry_s3.range.lo <= pend_widen_range_s3.lo) &&
      (write_entry_s3.range.hi >= pend_widen_range_s3.hi) && (write_entry_s3.range.lo <= view_s3.range.lo) &&
      (write_entry_s3.range.hi >= view_s3.range.hi))
  else $error("%m: widening of slot %0d lost part of the writer's range", index_s3);

  // A writer that passes a tile with a provisional range never leaves it standing unwidened
  a_writer_widens :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3_q && pend_widen_s3 && pend_hit_s3 |-> write_s3)
  else $error("%m: writer passed slot %0d without widening it", index_s3);

endmodule

bind wz_hiz_pend wz_hiz_pend_chk #(
    .SEQ_W(SEQ_W)
) u_hiz_pend_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pend_lookup_valid_s2(pend_lookup_valid_s2),
    .surface_s3_q        (surface_s3_q),
    .line_index_s3_q     (line_index_s3_q),
    .index_s3            (index_s3),
    .valid_q             (valid_q),
    .entry_q             (entry_q),
    .hit_s3              (hit_s3),
    .view_s3             (view_s3),
    .write_s3            (write_s3),
    .write_valid_s3      (write_valid_s3),
    .write_entry_s3      (write_entry_s3),
    .pend_hit_s3         (pend_hit_s3),
    .pend_set_s3         (pend_set_s3),
    .pend_set_range_s3   (pend_set_range_s3),
    .pend_set_seq_s3     (pend_set_seq_s3),
    .pend_widen_s3       (pend_widen_s3),
    .pend_widen_range_s3 (pend_widen_range_s3),
    .pend_drop_s3        (pend_drop_s3)
);
