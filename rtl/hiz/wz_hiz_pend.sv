// =============================================================================
// wz_hiz_pend.sv : HiZ provisional ranges of unconfirmed direct writers
// =============================================================================

module wz_hiz_pend
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned SEQ_W = HIZ_SEQ_W
) (
    input logic clk,
    input logic rst_n,

    // Lookup of the operation at S2
    input logic                    pend_lookup_valid_s2,
    input logic [  SURF_IDX_W-1:0] pend_lookup_surface_s2,
    input logic [LINE_INDEX_W-1:0] pend_lookup_line_index_s2,
    input logic [  HIZ_SLOT_W-1:0] pend_lookup_slot_s2,

    // Provisional range seen by the operation at S3
    output logic                   pend_hit_s3,
    output hiz_range_t             pend_range_s3,
    output logic       [SEQ_W-1:0] pend_seq_s3,

    // Update by the operation at S3
    input logic                   pend_set_s3,
    input hiz_range_t             pend_set_range_s3,
    input logic       [SEQ_W-1:0] pend_set_seq_s3,
    input logic                   pend_widen_s3,
    input hiz_range_t             pend_widen_range_s3,
    input logic                   pend_drop_s3,

    // Records rewritten by the operation at S4
    input logic                      pend_drop_valid_s4,
    input logic [    SURF_IDX_W-1:0] pend_drop_surface_s4,
    input logic [  LINE_INDEX_W-1:0] pend_drop_line_index_s4,
    input logic [HIZ_LINE_TILES-1:0] pend_drop_mask_s4,

    // Surfaces whose ranges are all given up
    input logic [SURFACES-1:0] pend_drop_surfaces
);

  localparam int unsigned Entries = HIZ_PEND_ENTRIES;
  localparam int unsigned IndexW = HIZ_PEND_W;

  // ===========================================================================
  // Table
  // ===========================================================================

  logic      [     Entries-1:0] valid_q;
  hiz_pend_t [     Entries-1:0] entry_q;

  // ===========================================================================
  // S2: read of the tile's slot
  // ===========================================================================

  logic      [      IndexW-1:0] index_s2;
  hiz_pend_t                    read_s2;
  logic                         hit_s2;

  logic      [  SURF_IDX_W-1:0] surface_s3_q;
  logic      [LINE_INDEX_W-1:0] line_index_s3_q;
  logic      [  HIZ_SLOT_W-1:0] slot_s3_q;
  logic      [      IndexW-1:0] index_s3;
  logic                         hit_s3_q;
  hiz_pend_t                    read_s3_q;
  logic                         same_index_s3_q;
  logic                         same_tile_s3_q;

  assign index_s2 = pend_slot_of(pend_lookup_line_index_s2, pend_lookup_slot_s2);
  assign index_s3 = pend_slot_of(line_index_s3_q, slot_s3_q);
  assign read_s2 = entry_q[index_s2];
  assign hit_s2   = valid_q[index_s2] && (read_s2.surface == pend_lookup_surface_s2) &&
      (read_s2.line_index == pend_lookup_line_index_s2);

  // The operation ahead at S3 writes its slot at this edge, so the compare with it is kept
  always_ff @(posedge clk) begin
    if (pend_lookup_valid_s2) begin
      surface_s3_q <= pend_lookup_surface_s2;
      line_index_s3_q <= pend_lookup_line_index_s2;
      slot_s3_q <= pend_lookup_slot_s2;
      hit_s3_q <= hit_s2;
      read_s3_q <= read_s2;
      same_index_s3_q <= index_s2 == index_s3;
      same_tile_s3_q  <= (index_s2 == index_s3) && (pend_lookup_surface_s2 == surface_s3_q) &&
          (pend_lookup_line_index_s2 == line_index_s3_q);
    end
  end

  // ===========================================================================
  // S3: forwarding and update
  // ===========================================================================

  logic      written_s4_q;
  logic      written_valid_s4_q;
  hiz_pend_t written_entry_s4_q;
  logic      drop_pending;
  logic      hit_s3;
  hiz_pend_t view_s3;

  // A give-up by the operation at S4 lands at the same edge as this update, and is older
  assign drop_pending = pend_drop_surfaces[surface_s3_q] ||
      (pend_drop_valid_s4 && (pend_drop_surface_s4 == surface_s3_q) &&
       (pend_drop_line_index_s4 == line_index_s3_q) && pend_drop_mask_s4[slot_s3_q]);

  always_comb begin
    if (written_s4_q && same_index_s3_q) begin
      hit_s3  = written_valid_s4_q && same_tile_s3_q;
      view_s3 = written_entry_s4_q;
    end else begin
      hit_s3  = hit_s3_q && valid_q[index_s3];
      view_s3 = read_s3_q;
    end
  end

  assign pend_hit_s3   = hit_s3 && !drop_pending;
  assign pend_range_s3 = view_s3.range;
  assign pend_seq_s3   = SEQ_W'(view_s3.seq);

  logic      write_s3;
  logic      write_valid_s3;
  hiz_pend_t write_entry_s3;

  always_comb begin
    write_entry_s3            = view_s3;
    write_entry_s3.surface    = surface_s3_q;
    write_entry_s3.line_index = line_index_s3_q;
    write_valid_s3            = pend_hit_s3;
    if (pend_set_s3) begin
      write_entry_s3.range = pend_set_range_s3;
      write_entry_s3.seq   = HIZ_SEQ_W'(pend_set_seq_s3);
      write_valid_s3       = 1'b1;
    end else if (pend_drop_s3) begin
      write_valid_s3 = 1'b0;
    end else if (pend_widen_s3) begin
      write_entry_s3.range = range_union(view_s3.range, pend_widen_range_s3);
    end
    // A surface give-up follows every operation in the pipeline, so it wins
    write_valid_s3 = write_valid_s3 && !pend_drop_surfaces[surface_s3_q];
  end

  assign write_s3 = pend_set_s3 || (pend_hit_s3 && (pend_drop_s3 || pend_widen_s3));

  // ===========================================================================
  // Table update
  // ===========================================================================

  logic [Entries-1:0] drop_vector;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      drop_vector[e] = pend_drop_surfaces[entry_q[e].surface] ||
          (pend_drop_valid_s4 && (entry_q[e].surface == pend_drop_surface_s4) &&
           (entry_q[e].line_index == pend_drop_line_index_s4) && pend_drop_mask_s4[e%HIZ_LINE_TILES]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      written_s4_q <= 1'b0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (write_s3 && (index_s3 == IndexW'(e))) begin
          valid_q[e] <= write_valid_s3;
        end else if (drop_vector[e]) begin
          valid_q[e] <= 1'b0;
        end
      end
      written_s4_q <= write_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (write_s3) begin
      entry_q[index_s3]  <= write_entry_s3;
      written_valid_s4_q <= write_valid_s3;
      written_entry_s4_q <= write_entry_s3;
    end
  end

endmodule
