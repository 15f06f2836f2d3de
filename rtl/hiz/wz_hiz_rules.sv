// =============================================================================
// wz_hiz_rules.sv : HiZ tile test and record update rules
// =============================================================================

module wz_hiz_rules
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned SEQ_W = HIZ_SEQ_W
) (
    /* verilator lint_off UNUSEDSIGNAL */  // the rules read only the test fields of the descriptor and draw state
    input  wz_desc_t                        rules_desc,
    input  wz_draw_state_t                  rules_draw,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hiz_entry_t                      rules_entry,
    input  logic                            rules_unreliable,
    input  logic                            rules_abort_discard,
    input  logic           [     SEQ_W-1:0] rules_writer_seq,
    input  hiz_range_t                      rules_viewport,
    input  logic           [HIZ_CODE_W-1:0] rules_viewport_min_ceil,
    input  logic           [HIZ_CODE_W-1:0] rules_viewport_max_floor,
    input  logic           [HIZ_CODE_W-1:0] rules_bounds_min_ceil,
    input  logic           [HIZ_CODE_W-1:0] rules_bounds_max_code,
    input  logic           [HIZ_CODE_W-1:0] rules_bounds_max_floor,
    input  logic                            rules_pend_valid,
    input  hiz_range_t                      rules_pend_range,
    output logic                            rules_culled,
    output logic                            rules_pend_culled,
    output logic                            rules_accepted,
    output logic                            rules_poisoned,
    output logic                            rules_writer,
    output hiz_range_t                      rules_writable,
    output hiz_entry_t                      rules_entry_next,
    output logic                            rules_direct,
    output hiz_range_t                      rules_direct_range
);

  // ===========================================================================
  // Compare function after the reverse-Z exchange
  // ===========================================================================

  wz_cmp_e func;

  always_comb begin
    func = rules_draw.depth_func;
    if (!rules_draw.depth_test_en) begin
      func = CMP_ALWAYS;
    end else if (rules_draw.reverse_z) begin
      case (rules_draw.depth_func)
        CMP_LESS:    func = CMP_GREATER;
        CMP_LEQUAL:  func = CMP_GEQUAL;
        CMP_GREATER: func = CMP_LESS;
        CMP_GEQUAL:  func = CMP_LEQUAL;
        default:     func = rules_draw.depth_func;
      endcase
    end
  end

  // ===========================================================================
  // Classification
  // ===========================================================================

  logic             [HIZ_CODE_W-1:0] lo;
  logic             [HIZ_CODE_W-1:0] hi;
  logic             [HIZ_CODE_W-1:0] tmin;
  logic             [HIZ_CODE_W-1:0] tmax;
  logic                              cmp_cull;
  logic                              cmp_accept;
  logic                              bounds_cull;
  logic                              bounds_inside;
  logic                              stencil_safe;
  /* verilator lint_off UNUSEDSIGNAL */  // only the write mask and the fail operations decide a safe reject
  wz_stencil_face_t                  face;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              usable;

  assign lo   = rules_desc.range_lo;
  assign hi   = rules_desc.range_hi;
  assign tmin = rules_entry.range.lo;
  assign tmax = rules_entry.range.hi;

  always_comb begin
    cmp_cull   = 1'b0;
    cmp_accept = 1'b0;
    case (func)
      CMP_NEVER:    cmp_cull = 1'b1;
      CMP_LESS: begin
        cmp_cull   = lo >= tmax;
        cmp_accept = hi < tmin;
      end
      CMP_LEQUAL: begin
        cmp_cull   = lo > tmax;
        cmp_accept = hi <= tmin;
      end
      CMP_GREATER: begin
        cmp_cull   = hi <= tmin;
        cmp_accept = lo > tmax;
      end
      CMP_GEQUAL: begin
        cmp_cull   = hi < tmin;
        cmp_accept = lo >= tmax;
      end
      CMP_EQUAL:    cmp_cull = (hi < tmin) || (lo > tmax);
      CMP_NOTEQUAL: cmp_accept = (hi < tmin) || (lo > tmax);
      default:      cmp_accept = 1'b1;
    endcase
  end

  // Same compare against the provisional range, in parallel with the record's
  logic [HIZ_CODE_W-1:0] pmin;
  logic [HIZ_CODE_W-1:0] pmax;
  logic                  pend_cmp_cull;
  logic                  pend_bounds_cull;
  logic                  pend_fails;

  assign pmin = rules_pend_range.lo;
  assign pmax = rules_pend_range.hi;

  always_comb begin
    pend_cmp_cull = 1'b0;
    case (func)
      CMP_NEVER:   pend_cmp_cull = 1'b1;
      CMP_LESS:    pend_cmp_cull = lo >= pmax;
      CMP_LEQUAL:  pend_cmp_cull = lo > pmax;
      CMP_GREATER: pend_cmp_cull = hi <= pmin;
      CMP_GEQUAL:  pend_cmp_cull = hi < pmin;
      CMP_EQUAL:   pend_cmp_cull = (hi < pmin) || (lo > pmax);
      default:     pend_cmp_cull = 1'b0;
    endcase
  end

  assign pend_bounds_cull = rules_draw.bounds_en &&
      ((pmax < rules_bounds_min_ceil) || (pmin > rules_bounds_max_code));

  assign bounds_cull   = rules_draw.bounds_en && ((tmax < rules_bounds_min_ceil) || (tmin > rules_bounds_max_code));
  assign bounds_inside = !rules_draw.bounds_en ||
      ((tmin >= rules_bounds_min_ceil) && (tmax <= rules_bounds_max_floor));

  assign face = rules_desc.back_facing ? rules_draw.back : rules_draw.front;
  assign stencil_safe = !rules_desc.stencil_test || (face.write_mask == '0) ||
      ((face.fail_op == SOP_KEEP) && (face.depth_fail_op == SOP_KEEP));

  assign rules_poisoned = is_poison(rules_entry.range) || rules_desc.poisoned;
  assign usable = !rules_poisoned && !rules_unreliable;

  assign rules_culled = usable && stencil_safe && (cmp_cull || bounds_cull) &&
      ((rules_desc.test_mode == MODE_EARLY) || (rules_desc.test_mode == MODE_EARLY_REJECT));
  // Kept apart from the record cull, so that acceptance and the writer rule see both in parallel
  assign pend_fails = usable && rules_pend_valid && stencil_safe && (pend_cmp_cull || pend_bounds_cull) &&
      ((rules_desc.test_mode == MODE_EARLY) || (rules_desc.test_mode == MODE_EARLY_REJECT));
  assign rules_pend_culled = pend_fails && !rules_culled;
  assign rules_accepted = usable && !rules_culled && cmp_accept && bounds_inside &&
      (rules_desc.test_mode == MODE_EARLY) && !pend_fails;

  // ===========================================================================
  // Update
  // ===========================================================================

  hiz_range_t writable;
  hiz_range_t packet;
  hiz_range_t widened;
  logic       full_update;

  assign packet.lo = lo;
  assign packet.hi = hi;

  // Shader depth may land anywhere in the viewport, conservative depth only on its own side.
  // A depth clamped to the near limit is stored as that limit, so the narrowed end reaches
  // the ceiling code of the lower limit or the floor code of the upper one.
  always_comb begin
    writable = packet;
    if (rules_draw.shader_writes_depth) begin
      writable = rules_viewport;
      if (rules_draw.cons_depth == CONS_GREATER_EQUAL) begin
        writable.lo = (lo < rules_viewport_max_floor) ? lo : rules_viewport_max_floor;
      end else if (rules_draw.cons_depth == CONS_LESS_EQUAL) begin
        writable.hi = (hi > rules_viewport_min_ceil) ? hi : rules_viewport_min_ceil;
      end
    end
  end

  assign rules_writer = rules_desc.writes_depth && !rules_culled && !rules_abort_discard && !rules_poisoned &&
      !pend_fails;
  assign rules_writable = writable;
  assign widened = range_union(rules_entry.range, writable);

  // A packet range with its ends crossed would write the poison code, so it only widens
  assign full_update = rules_writer && rules_desc.full_cover && !rules_unreliable &&
      (rules_desc.test_mode == MODE_EARLY) && !rules_draw.shader_writes_depth && !rules_desc.stencil_test &&
      !rules_draw.shader_discards && !rules_draw.bounds_en && (lo <= hi);

  always_comb begin
    rules_entry_next = rules_entry;
    if (rules_writer) begin
      rules_entry_next.range     = widened;
      rules_entry_next.seq_valid = 1'b1;
      rules_entry_next.seq       = HIZ_SEQ_W'(rules_writer_seq);
    end
  end

  // Direct range, sent back by the depth cache once the tile is resident and unpoisoned
  assign rules_direct = full_update && (rules_accepted || func == CMP_LESS || func == CMP_LEQUAL ||
                                        func == CMP_GREATER || func == CMP_GEQUAL);

  always_comb begin
    rules_direct_range = packet;
    if (!rules_accepted && (func == CMP_LESS || func == CMP_LEQUAL)) begin
      rules_direct_range.lo = (tmin < lo) ? tmin : lo;
      rules_direct_range.hi = (tmax < hi) ? tmax : hi;
    end else if (!rules_accepted && (func == CMP_GREATER || func == CMP_GEQUAL)) begin
      rules_direct_range.lo = (tmin > lo) ? tmin : lo;
      rules_direct_range.hi = (tmax > hi) ? tmax : hi;
    end
  end

endmodule
