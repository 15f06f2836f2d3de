// =============================================================================
// wz_ds_test.sv : Bounds, stencil and depth test of one quad
// =============================================================================

module wz_ds_test
  import wz_pkg::*;
(
    input  wz_draw_state_t                                     ds_state,
    input  wz_format_e                                         ds_format,
    input  logic                                               ds_back_facing,
    input  logic                                               ds_update,
    input  logic                                               ds_safe_reject,
    input  logic           [QUAD_COV_W-1:0]                    ds_coverage,
    input  logic           [QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] ds_incoming,
    input  logic           [QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] ds_stored_depth,
    input  logic           [QUAD_COV_W-1:0][    STENCIL_W-1:0] ds_stored_stencil,
    output logic           [QUAD_COV_W-1:0]                    ds_pass,
    output logic           [QUAD_COV_W-1:0]                    ds_depth_write,
    output logic           [QUAD_COV_W-1:0]                    ds_stencil_write,
    output logic           [QUAD_COV_W-1:0][    STENCIL_W-1:0] ds_new_stencil
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic compare(input wz_cmp_e func, input logic less, input logic equal);
    unique case (func)
      CMP_NEVER:    return 1'b0;
      CMP_LESS:     return less;
      CMP_EQUAL:    return equal;
      CMP_LEQUAL:   return less || equal;
      CMP_GREATER:  return !less && !equal;
      CMP_NOTEQUAL: return !equal;
      CMP_GEQUAL:   return !less;
      default:      return 1'b1;
    endcase
  endfunction

  function automatic logic [STENCIL_W-1:0] stencil_op(
      input wz_stencil_op_e op, input logic [STENCIL_W-1:0] stored, input logic [STENCIL_W-1:0] ref_value);
    unique case (op)
      SOP_KEEP:      return stored;
      SOP_ZERO:      return '0;
      SOP_REPLACE:   return ref_value;
      SOP_INCR_SAT:  return (stored == '1) ? stored : stored + 1'b1;
      SOP_DECR_SAT:  return (stored == '0) ? stored : stored - 1'b1;
      SOP_INVERT:    return ~stored;
      SOP_INCR_WRAP: return stored + 1'b1;
      default:       return stored - 1'b1;
    endcase
  endfunction

  function automatic logic [SAMPLE_WORD_W-1:0] depth_value(input wz_format_e format,
                                                           input logic [SAMPLE_WORD_W-1:0] word);
    unique case (format)
      FMT_D16:   return {16'd0, word[15:0]};
      FMT_D24S8: return {8'd0, word[31:8]};
      default:   return word;
    endcase
  endfunction

  // ===========================================================================
  // Per-quad state
  // ===========================================================================

  wz_stencil_face_t face;
  wz_cmp_e          depth_func;
  logic             stencil_on;
  logic             stencil_safe;
  logic             depth_writes;

  assign face       = ds_back_facing ? ds_state.back : ds_state.front;
  assign stencil_on = ds_state.stencil_en && (ds_format != FMT_D16);

  always_comb begin
    depth_func = ds_state.depth_func;
    if (ds_state.reverse_z) begin
      unique case (ds_state.depth_func)
        CMP_LESS:    depth_func = CMP_GREATER;
        CMP_LEQUAL:  depth_func = CMP_GEQUAL;
        CMP_GREATER: depth_func = CMP_LESS;
        CMP_GEQUAL:  depth_func = CMP_LEQUAL;
        default:     depth_func = ds_state.depth_func;
      endcase
    end
  end

  // A failing sample needs no stencil update
  assign stencil_safe = !stencil_on || (face.write_mask == '0)
                     || (face.fail_op == SOP_KEEP && face.depth_fail_op == SOP_KEEP);
  assign depth_writes = ds_state.depth_test_en && ds_state.depth_write_en;

  // ===========================================================================
  // Per-sample tests
  // ===========================================================================

  always_comb begin
    for (int sample = 0; sample < QUAD_COV_W; sample ++) begin
      logic [SAMPLE_WORD_W-1:0] incoming;
      logic [SAMPLE_WORD_W-1:0] stored;
      logic [    STENCIL_W-1:0] stencil_ref;
      logic [    STENCIL_W-1:0] stencil_stored;
      logic [    STENCIL_W-1:0] stencil_result;
      logic                     bounds_ok;
      logic                     stencil_ok;
      logic                     depth_ok;
      logic                     tested;

      incoming = depth_value(ds_format, ds_incoming[sample]);
      stored = depth_value(ds_format, ds_stored_depth[sample]);
      stencil_ref = face.ref_value & face.read_mask;
      stencil_stored = ds_stored_stencil[sample] & face.read_mask;

      bounds_ok = !ds_state.bounds_en || (stored >= ds_state.bounds_min && stored <= ds_state.bounds_max);
      stencil_ok = !stencil_on ||
          compare(face.func, stencil_ref < stencil_stored, stencil_ref == stencil_stored);
      depth_ok = !ds_state.depth_test_en || compare(depth_func, incoming < stored, incoming == stored);
      tested = ds_coverage[sample] && bounds_ok;

      if (!stencil_ok) begin
        stencil_result = stencil_op(face.fail_op, ds_stored_stencil[sample], face.ref_value);
      end else if (!depth_ok) begin
        stencil_result = stencil_op(face.depth_fail_op, ds_stored_stencil[sample], face.ref_value);
      end else begin
        stencil_result = stencil_op(face.pass_op, ds_stored_stencil[sample], face.ref_value);
      end

      ds_new_stencil[sample] = (ds_stored_stencil[sample] & ~face.write_mask) | (stencil_result & face.write_mask);

      if (ds_update) begin
        ds_pass[sample]          = tested && stencil_ok && depth_ok;
        ds_depth_write[sample]   = tested && stencil_ok && depth_ok && depth_writes;
        ds_stencil_write[sample] = tested && stencil_on;
      end else if (ds_safe_reject) begin
        ds_pass[sample]          = tested && (!stencil_safe || (stencil_ok && depth_ok));
        ds_depth_write[sample]   = 1'b0;
        ds_stencil_write[sample] = 1'b0;
      end else begin
        ds_pass[sample]          = ds_coverage[sample];
        ds_depth_write[sample]   = 1'b0;
        ds_stencil_write[sample] = 1'b0;
      end
    end
  end

  // Only the test fields of the draw state are used here
  logic unused_state;
  assign unused_state = ^{ds_state.surface, ds_state.cons_depth, ds_state.shader_writes_depth,
                          ds_state.shader_discards, ds_state.shader_writes_storage, ds_state.early_override,
                          ds_state.viewport_min, ds_state.viewport_max};

endmodule
