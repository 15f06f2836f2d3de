// =============================================================================
// wz_pix_model_pkg.sv : Per-sample depth and stencil reference model
// =============================================================================

package wz_pix_model_pkg;
  import wz_pkg::*;

  localparam int unsigned TileDepthBytes = 2048;
  localparam int unsigned TileStencilBytes = 512;

  // Standard positions in 1/16 pixel, one row per sample count
  function automatic void sample_position(input int samples, input int sample, output int sx, output int sy);
    int xs1[1] = '{8};
    int ys1[1] = '{8};
    int xs2[2] = '{12, 4};
    int ys2[2] = '{12, 4};
    int xs4[4] = '{6, 14, 2, 10};
    int ys4[4] = '{2, 6, 10, 14};
    int xs8[8] = '{9, 7, 13, 5, 3, 1, 11, 15};
    int ys8[8] = '{5, 11, 9, 3, 13, 7, 15, 1};
    case (samples)
      1: begin
        sx = xs1[sample];
        sy = ys1[sample];
      end
      2: begin
        sx = xs2[sample];
        sy = ys2[sample];
      end
      4: begin
        sx = xs4[sample];
        sy = ys4[sample];
      end
      default: begin
        sx = xs8[sample];
        sy = ys8[sample];
      end
    endcase
  endfunction

  // Pixel of a quad in the tile, from the Morton index
  function automatic void pixel_xy(input int quad, input int pixel, output int px, output int py);
    int morton;
    morton = quad * 4 + pixel;
    px = (morton & 1) | ((morton >> 1) & 2) | ((morton >> 2) & 4);
    py = ((morton >> 1) & 1) | ((morton >> 2) & 2) | ((morton >> 3) & 4);
  endfunction

  function automatic longint plane_zfix(input longint a, input longint b, input longint c, input int quad,
                                        input int pixel, input int sample, input int samples);
    int px, py, sx, sy;
    longint z;
    pixel_xy(quad, pixel, px, py);
    sample_position(samples, sample, sx, sy);
    z = a + b * (16 * px + sx) + c * (16 * py + sy);
    if (z < 0) z = 0;
    if (z > 64'sh1_0000_0000) z = 64'sh1_0000_0000;
    return z;
  endfunction

  // Round half up of v * (2^n - 1) / 2^32
  function automatic logic [31:0] unorm(input longint v, input int bits);
    logic [127:0] wide;
    wide = 128'(v) * ((128'd1 << bits) - 1) + (128'd1 << 31);
    return 32'(wide >> 32);
  endfunction

  // float32 of v / 2^32, round to nearest even, by exact integer comparison
  function automatic logic [31:0] to_float(input longint v);
    int     lead;
    longint mant;
    longint rest;
    longint half;
    int     exponent;
    if (v == 0) return 32'h0;
    lead = 63;
    while (((v >> lead) & 1) == 0) lead--;
    if (lead <= 23) begin
      mant = v << (23 - lead);
    end else begin
      mant = v >> (lead - 23);
      rest = v - (mant << (lead - 23));
      half = longint'(1) << (lead - 24);
      if (rest > half || (rest == half && (mant & 1) == 1)) mant++;
      if (mant == (longint'(1) << 24)) begin
        mant = mant >> 1;
        lead++;
      end
    end
    exponent = lead - 32 + 127;
    return {1'b0, 8'(exponent), 23'(mant)};
  endfunction

  function automatic logic [31:0] format_word(input longint v, input wz_format_e format);
    case (format)
      FMT_D16:   return unorm(v, 16);
      FMT_D24S8: return unorm(v, 24) << 8;
      default:   return to_float(v);
    endcase
  endfunction

  function automatic logic [31:0] depth_value(input logic [31:0] word, input wz_format_e format);
    case (format)
      FMT_D16:   return {16'd0, word[15:0]};
      FMT_D24S8: return {8'd0, word[31:8]};
      default:   return word;
    endcase
  endfunction

  function automatic bit compare(input wz_cmp_e func, input longint a, input longint b);
    case (func)
      CMP_NEVER:    return 0;
      CMP_LESS:     return a < b;
      CMP_EQUAL:    return a == b;
      CMP_LEQUAL:   return a <= b;
      CMP_GREATER:  return a > b;
      CMP_NOTEQUAL: return a != b;
      CMP_GEQUAL:   return a >= b;
      default:      return 1;
    endcase
  endfunction

  function automatic wz_cmp_e effective_func(input wz_cmp_e func, input bit reverse_z);
    if (!reverse_z) return func;
    case (func)
      CMP_LESS:    return CMP_GREATER;
      CMP_GREATER: return CMP_LESS;
      CMP_LEQUAL:  return CMP_GEQUAL;
      CMP_GEQUAL:  return CMP_LEQUAL;
      default:     return func;
    endcase
  endfunction

  function automatic logic [7:0] stencil_op(input wz_stencil_op_e op, input logic [7:0] stored,
                                            input logic [7:0] ref_value);
    case (op)
      SOP_KEEP:      return stored;
      SOP_ZERO:      return 0;
      SOP_REPLACE:   return ref_value;
      SOP_INCR_SAT:  return (stored == 255) ? 8'd255 : stored + 1;
      SOP_DECR_SAT:  return (stored == 0) ? 8'd0 : stored - 1;
      SOP_INVERT:    return ~stored;
      SOP_INCR_WRAP: return stored + 1;
      default:       return stored - 1;
    endcase
  endfunction

  function automatic int bytes_per_sample(input wz_format_e format);
    return (format == FMT_D16) ? 2 : 4;
  endfunction

  // Byte of a sample in its tile plane
  function automatic int depth_offset(input wz_format_e format, input int samples, input int quad,
                                      input int pixel, input int sample);
    return ((quad * 4 + pixel) * samples + sample) * bytes_per_sample(format);
  endfunction

  function automatic int stencil_offset(input int samples, input int quad, input int pixel, input int sample);
    return (quad * 4 + pixel) * samples + sample;
  endfunction

  // Outcome of one sample: pass, and the new stored word and stencil
  typedef struct {
    bit         pass;
    bit         depth_write;
    bit         stencil_write;
    logic [7:0] new_stencil;
  } sample_result_t;

  // kind: 0 test and update, 1 safe reject without update, 2 no test
  function automatic sample_result_t test_sample(
      input wz_draw_state_t state, input wz_format_e format, input bit back_facing, input int kind,
      input bit covered, input logic [31:0] incoming_word, input logic [31:0] stored_word,
      input logic [7:0] stored_stencil);
    sample_result_t   result;
    wz_stencil_face_t face;
    bit stencil_on, bounds_ok, stencil_ok, depth_ok, tested, safe;
    longint incoming, stored;
    logic [7:0] op_value;
    face = back_facing ? state.back : state.front;
    stencil_on = state.stencil_en && format != FMT_D16;
    incoming = depth_value(incoming_word, format);
    stored = depth_value(stored_word, format);
    bounds_ok = !state.bounds_en || (stored >= state.bounds_min && stored <= state.bounds_max);
    stencil_ok = !stencil_on ||
        compare(face.func, face.ref_value & face.read_mask, stored_stencil & face.read_mask);
    depth_ok = !state.depth_test_en ||
        compare(effective_func(state.depth_func, state.reverse_z), incoming, stored);
    tested = covered && bounds_ok;
    safe       = !stencil_on || face.write_mask == 0 || (face.fail_op == SOP_KEEP && face.depth_fail_op == SOP_KEEP);
    result.depth_write = 0;
    result.stencil_write = 0;
    result.new_stencil = stored_stencil;
    case (kind)
      0: begin
        result.pass = tested && stencil_ok && depth_ok;
        if (tested && stencil_on) begin
          if (!stencil_ok) op_value = stencil_op(face.fail_op, stored_stencil, face.ref_value);
          else if (!depth_ok) op_value = stencil_op(face.depth_fail_op, stored_stencil, face.ref_value);
          else op_value = stencil_op(face.pass_op, stored_stencil, face.ref_value);
          result.stencil_write = 1;
          result.new_stencil   = (stored_stencil & ~face.write_mask) | (op_value & face.write_mask);
        end
        result.depth_write = result.pass && state.depth_test_en && state.depth_write_en;
      end
      1: result.pass = tested && (!safe || (stencil_ok && depth_ok));
      default: result.pass = covered;
    endcase
    return result;
  endfunction

endpackage
