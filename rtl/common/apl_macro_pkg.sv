// RAM macro selection

package apl_macro_pkg;

  // Arrays up to this many bits stay in flops
  localparam int FlopLimit = 4096;

  localparam longint HaloNm = 2000;

  typedef enum logic {
    MacroSinglePort,
    MacroRegisterFile
  } apl_macro_kind_e;

  function automatic int macro_count(apl_macro_kind_e kind);
    return (kind == MacroSinglePort) ? 9 : 3;
  endfunction

  // Look up macro shape and LEF outline (nm)
  function automatic int macro_depth(apl_macro_kind_e kind, int macro);
    if (kind == MacroRegisterFile) begin
      case (macro)
        0: return 128;
        1: return 64;
        default: return 32;
      endcase
    end
    case (macro)
      0: return 2048;
      1, 3, 4: return 256;
      5: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int macro_width(apl_macro_kind_e kind, int macro);
    if (kind == MacroRegisterFile) begin
      case (macro)
        0, 1: return 64;
        default: return 46;
      endcase
    end
    case (macro)
      0: return 39;
      1, 2: return 256;
      3: return 32;
      4: return 34;
      5: return 64;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  function automatic longint macro_outline(apl_macro_kind_e kind, int macro);
    if (kind == MacroRegisterFile) begin
      case (macro)
        0: return (8360 + 2 * HaloNm) * (33600 + 2 * HaloNm);
        1: return (8360 + 2 * HaloNm) * (28000 + 2 * HaloNm);
        default: return (6080 + 2 * HaloNm) * (16800 + 2 * HaloNm);
      endcase
    end
    case (macro)
      0: return (20330 + 2 * HaloNm) * (166600 + 2 * HaloNm);
      1: return (33250 + 2 * HaloNm) * (84000 + 2 * HaloNm);
      2: return (33250 + 2 * HaloNm) * (46800 + 2 * HaloNm);
      3: return (8360 + 2 * HaloNm) * (42000 + 2 * HaloNm);
      4: return (8930 + 2 * HaloNm) * (42000 + 2 * HaloNm);
      5: return (16720 + 2 * HaloNm) * (21600 + 2 * HaloNm);
      6: return (5510 + 2 * HaloNm) * (11200 + 2 * HaloNm);
      7: return (13110 + 2 * HaloNm) * (6000 + 2 * HaloNm);
      default: return (14630 + 2 * HaloNm) * (6000 + 2 * HaloNm);
    endcase
  endfunction

  function automatic int macro_tiles(apl_macro_kind_e kind, int macro, int depth, int width);
    return ((depth + macro_depth(kind, macro) - 1) / macro_depth(kind, macro)) *
        ((width + macro_width(kind, macro) - 1) / macro_width(kind, macro));
  endfunction

  function automatic longint grid_area(apl_macro_kind_e kind, int macro, int depth, int width);
    return macro_tiles(kind, macro, depth, width) * macro_outline(kind, macro);
  endfunction

  // Pick the macro whose grid takes the least area with the placement halo, then the fewest
  // macros. Every register file shape tiles, so a two-port array past the flop limit never falls
  // back to flops.
  function automatic int pick_macro(apl_macro_kind_e kind, int depth, int width);
    int best;
    longint best_area;
    longint area;
    bit fewer;
    best = 0;
    best_area = grid_area(kind, 0, depth, width);
    for (int macro = 1; macro < macro_count(kind); macro++) begin
      area  = grid_area(kind, macro, depth, width);
      fewer = macro_tiles(kind, macro, depth, width) < macro_tiles(kind, best, depth, width);
      if (area < best_area || (area == best_area && fewer)) begin
        best = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
