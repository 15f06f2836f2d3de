// =============================================================================
// wz_ram_pkg.sv : ASAP7 RAM macro shapes and selection
// =============================================================================

package wz_ram_pkg;

  typedef enum int unsigned {
    RamSinglePort,
    RamOneReadOneWrite
  } ram_family_e;

  typedef enum int unsigned {
    Macro256x256,
    Macro64x256,
    Macro256x32,
    Macro2048x39,
    Macro128x64,
    Macro256x34,
    Macro64x21,
    Macro64x25,
    Macro64x28,
    Regfile128x64,
    Regfile64x64,
    Regfile32x46,
    MacroKinds
  } ram_macro_e;

  localparam int unsigned RAM_MAX_MACROS = 64;

  // ===========================================================================
  // Shapes
  // ===========================================================================

  function automatic ram_family_e ram_macro_family(input ram_macro_e kind);
    return (kind >= Regfile128x64) ? RamOneReadOneWrite : RamSinglePort;
  endfunction

  function automatic int unsigned ram_macro_depth(input ram_macro_e kind);
    case (kind)
      Macro256x256:  return 256;
      Macro64x256:   return 64;
      Macro256x32:   return 256;
      Macro2048x39:  return 2048;
      Macro128x64:   return 128;
      Macro256x34:   return 256;
      Macro64x21:    return 64;
      Macro64x25:    return 64;
      Macro64x28:    return 64;
      Regfile128x64: return 128;
      Regfile64x64:  return 64;
      default:       return 32;
    endcase
  endfunction

  function automatic int unsigned ram_macro_width(input ram_macro_e kind);
    case (kind)
      Macro256x256:  return 256;
      Macro64x256:   return 256;
      Macro256x32:   return 32;
      Macro2048x39:  return 39;
      Macro128x64:   return 64;
      Macro256x34:   return 34;
      Macro64x21:    return 21;
      Macro64x25:    return 25;
      Macro64x28:    return 28;
      Regfile128x64: return 64;
      Regfile64x64:  return 64;
      default:       return 46;
    endcase
  endfunction

  // Footprint in 10 nm units with a 5 um margin on every side, which favors fewer macros
  function automatic longint unsigned ram_macro_area(input ram_macro_e kind);
    case (kind)
      Macro256x256:  return longint'(3325 + 1000) * longint'(8400 + 1000);
      Macro64x256:   return longint'(3325 + 1000) * longint'(4680 + 1000);
      Macro256x32:   return longint'(836 + 1000) * longint'(4200 + 1000);
      Macro2048x39:  return longint'(2033 + 1000) * longint'(16660 + 1000);
      Macro128x64:   return longint'(1672 + 1000) * longint'(2160 + 1000);
      Macro256x34:   return longint'(893 + 1000) * longint'(4200 + 1000);
      Macro64x21:    return longint'(551 + 1000) * longint'(1120 + 1000);
      Macro64x25:    return longint'(1311 + 1000) * longint'(600 + 1000);
      Macro64x28:    return longint'(1463 + 1000) * longint'(600 + 1000);
      Regfile128x64: return longint'(836 + 1000) * longint'(3360 + 1000);
      Regfile64x64:  return longint'(836 + 1000) * longint'(2800 + 1000);
      default:       return longint'(608 + 1000) * longint'(1680 + 1000);
    endcase
  endfunction

  function automatic int unsigned ram_macro_count(input ram_macro_e kind, input int unsigned depth,
                                                  input int unsigned width);
    return ((depth + ram_macro_depth(kind) - 1) / ram_macro_depth(kind)) *
        ((width + ram_macro_width(kind) - 1) / ram_macro_width(kind));
  endfunction

  // ===========================================================================
  // Selection
  // ===========================================================================

  // Smallest total footprint of one family within the macro count limit. With no
  // shape inside the limit the first shape of the family is returned, and the
  // wrapper stops elaboration on its count.
  function automatic ram_macro_e ram_macro_pick(input ram_family_e family, input int unsigned depth,
                                                input int unsigned width);
    ram_macro_e      best;
    longint unsigned best_area;
    best      = (family == RamSinglePort) ? Macro256x256 : Regfile128x64;
    best_area = '1;
    for (int unsigned kind = 0; kind < MacroKinds; kind++) begin
      longint unsigned area;
      area = longint'(ram_macro_count(ram_macro_e'(kind), depth, width)) *
          ram_macro_area(ram_macro_e'(kind));
      if (ram_macro_family(
              ram_macro_e'(kind)
          ) == family && ram_macro_count(
              ram_macro_e'(kind), depth, width
          ) <= RAM_MAX_MACROS && area < best_area) begin
        best      = ram_macro_e'(kind);
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
