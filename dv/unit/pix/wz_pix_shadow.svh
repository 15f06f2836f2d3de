// =============================================================================
// wz_pix_shadow.svh : Expected tile planes of the pixel testbenches
// =============================================================================

  function automatic logic [31:0] shadow_word(input int entry, input int quad, input int pixel, input int sample);
    int offset;
    offset = depth_offset(entry_format[entry], entry_samples[entry], quad, pixel, sample);
    if (entry_format[entry] == FMT_D16) return {16'd0, shadow[entry][offset/64][(offset%64)*8+:16]};
    return shadow[entry][offset/64][(offset%64)*8+:32];
  endfunction

  function automatic logic [7:0] shadow_stencil(input int entry, input int quad, input int pixel, input int sample);
    int offset;
    if (entry_format[entry] == FMT_D24S8) return shadow_word(entry, quad, pixel, sample)[7:0];
    if (entry_format[entry] == FMT_D16) return 8'd0;
    offset = stencil_offset(entry_samples[entry], quad, pixel, sample);
    return shadow[entry][32+offset/64][(offset%64)*8+:8];
  endfunction

  function automatic void shadow_write(input int entry, input int quad, input int pixel, input int sample,
                              input bit depth_write, input logic [31:0] word, input bit stencil_write,
                              input logic [7:0] stencil);
    int offset;
    offset = depth_offset(entry_format[entry], entry_samples[entry], quad, pixel, sample);
    case (entry_format[entry])
      FMT_D16: if (depth_write) shadow[entry][offset/64][(offset%64)*8+:16] = word[15:0];
      FMT_D24S8: begin
        if (depth_write) shadow[entry][offset/64][(offset%64)*8+8+:24] = word[31:8];
        if (stencil_write) shadow[entry][offset/64][(offset%64)*8+:8] = stencil;
      end
      default: begin
        if (depth_write) shadow[entry][offset/64][(offset%64)*8+:32] = word;
        if (stencil_write) begin
          offset = stencil_offset(entry_samples[entry], quad, pixel, sample);
          shadow[entry][32+offset/64][(offset%64)*8+:8] = stencil;
        end
      end
    endcase
  endfunction
