// =============================================================================
// wz_test_mode.sv : Test mode and update flags from the draw state
// =============================================================================

module wz_test_mode
  import wz_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // bounds and viewport fields are not needed here
    input  wz_draw_state_t mode_draw_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           mode_back_facing,
    output wz_test_mode_e  mode_test_mode,
    output logic           mode_writes_depth,
    output logic           mode_writes_stencil,
    output logic           mode_stencil_test,
    output logic           mode_needs_tile
);

  wz_cmp_e          depth_func;
  logic             less_side;
  logic             greater_side;
  logic             cons_keeps_culling;
  logic             shader_depth_late;
  logic             shader_depth_reject;
  /* verilator lint_off UNUSEDSIGNAL */  // only the ops and write mask matter
  wz_stencil_face_t face;
  /* verilator lint_on UNUSEDSIGNAL */

  // Disabled test and reverse-Z swap
  always_comb begin
    depth_func = mode_draw_state.depth_func;
    if (!mode_draw_state.depth_test_en) begin
      depth_func = CMP_ALWAYS;
    end else if (mode_draw_state.reverse_z) begin
      unique case (mode_draw_state.depth_func)
        CMP_LESS:    depth_func = CMP_GREATER;
        CMP_LEQUAL:  depth_func = CMP_GEQUAL;
        CMP_GREATER: depth_func = CMP_LESS;
        CMP_GEQUAL:  depth_func = CMP_LEQUAL;
        default:     depth_func = mode_draw_state.depth_func;
      endcase
    end
  end

  // Conservative depth direction
  assign less_side = (depth_func == CMP_LESS) || (depth_func == CMP_LEQUAL);
  assign greater_side = (depth_func == CMP_GREATER) || (depth_func == CMP_GEQUAL);

  assign cons_keeps_culling = (less_side && mode_draw_state.cons_depth == CONS_GREATER_EQUAL) ||
      (greater_side && mode_draw_state.cons_depth == CONS_LESS_EQUAL);

  assign shader_depth_late = mode_draw_state.shader_writes_depth && !cons_keeps_culling;
  assign shader_depth_reject = mode_draw_state.shader_writes_depth && cons_keeps_culling;

  // Mode
  always_comb begin
    if (shader_depth_late || (mode_draw_state.shader_writes_storage && !mode_draw_state.early_override)) begin
      mode_test_mode = MODE_LATE;
    end else if (shader_depth_reject || mode_draw_state.shader_discards) begin
      mode_test_mode = MODE_EARLY_REJECT;
    end else begin
      mode_test_mode = MODE_EARLY;
    end
  end

  // Update flags
  assign face = mode_back_facing ? mode_draw_state.back : mode_draw_state.front;

  assign mode_writes_depth = mode_draw_state.depth_test_en && mode_draw_state.depth_write_en;
  assign mode_writes_stencil = mode_draw_state.stencil_en && (face.write_mask != '0) &&
      ((face.fail_op != SOP_KEEP) || (face.depth_fail_op != SOP_KEEP) || (face.pass_op != SOP_KEEP));
  assign mode_stencil_test = mode_draw_state.stencil_en;
  assign mode_needs_tile = mode_draw_state.depth_test_en || mode_draw_state.stencil_en ||
      mode_draw_state.bounds_en;

endmodule
