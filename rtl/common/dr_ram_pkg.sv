// ASAP7 memory macros and the rule that picks one
package dr_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned DR_RAM_FLOP_MAX_BITS = 4096;

  typedef enum int unsigned {
    DR_MACRO_NONE,
    DR_MACRO_RAM_2048X39,
    DR_MACRO_RAM_256X32,
    DR_MACRO_RAM_256X34,
    DR_MACRO_RAM_128X64,
    DR_MACRO_RAM_64X256,
    DR_MACRO_RAM_256X256,
    DR_MACRO_RF_128X64,
    DR_MACRO_RF_64X64,
    DR_MACRO_RF_32X46
  } dr_macro_e;

  localparam int unsigned DR_MACROS_1RW = 6;
  localparam int unsigned DR_MACROS_1R1W = 3;

  localparam dr_macro_e DR_MACRO_LIST_1RW[DR_MACROS_1RW] = '{
      DR_MACRO_RAM_2048X39,
      DR_MACRO_RAM_256X32,
      DR_MACRO_RAM_256X34,
      DR_MACRO_RAM_128X64,
      DR_MACRO_RAM_64X256,
      DR_MACRO_RAM_256X256
  };

  localparam dr_macro_e DR_MACRO_LIST_1R1W[DR_MACROS_1R1W] = '{
      DR_MACRO_RF_128X64,
      DR_MACRO_RF_64X64,
      DR_MACRO_RF_32X46
  };

  function automatic int unsigned macro_depth(dr_macro_e macro);
    case (macro)
      DR_MACRO_RAM_2048X39: return 2048;
      DR_MACRO_RAM_256X32:  return 256;
      DR_MACRO_RAM_256X34:  return 256;
      DR_MACRO_RAM_128X64:  return 128;
      DR_MACRO_RAM_64X256:  return 64;
      DR_MACRO_RAM_256X256: return 256;
      DR_MACRO_RF_128X64:   return 128;
      DR_MACRO_RF_64X64:    return 64;
      DR_MACRO_RF_32X46:    return 32;
      default:              return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(dr_macro_e macro);
    case (macro)
      DR_MACRO_RAM_2048X39: return 39;
      DR_MACRO_RAM_256X32:  return 32;
      DR_MACRO_RAM_256X34:  return 34;
      DR_MACRO_RAM_128X64:  return 64;
      DR_MACRO_RAM_64X256:  return 256;
      DR_MACRO_RAM_256X256: return 256;
      DR_MACRO_RF_128X64:   return 64;
      DR_MACRO_RF_64X64:    return 64;
      DR_MACRO_RF_32X46:    return 46;
      default:              return 1;
    endcase
  endfunction

  // LEF footprint plus the 2 um placement halo on every side, in units of
  // 0.01 square microns. The halo keeps many small macros from looking cheaper
  // than a few large ones.
  function automatic longint unsigned macro_area(dr_macro_e macro);
    case (macro)
      DR_MACRO_RAM_2048X39: return 415070;
      DR_MACRO_RAM_256X32:  return 56856;
      DR_MACRO_RAM_256X34:  return 59478;
      DR_MACRO_RAM_128X64:  return 53043;
      DR_MACRO_RAM_64X256:  return 189230;
      DR_MACRO_RAM_256X256: return 327800;
      DR_MACRO_RF_128X64:   return 46474;
      DR_MACRO_RF_64X64:    return 39552;
      DR_MACRO_RF_32X46:    return 20966;
      default:              return 0;
    endcase
  endfunction

  function automatic bit macro_two_port(dr_macro_e macro);
    return macro inside {DR_MACRO_RF_128X64, DR_MACRO_RF_64X64, DR_MACRO_RF_32X46};
  endfunction

  function automatic int unsigned tiles_deep(dr_macro_e macro, int unsigned depth);
    return (depth + macro_depth(macro) - 1) / macro_depth(macro);
  endfunction

  function automatic int unsigned tiles_wide(dr_macro_e macro, int unsigned width);
    return (width + macro_width(macro) - 1) / macro_width(macro);
  endfunction

  // Smallest total macro area wins, the earlier entry on a tie
  function automatic dr_macro_e pick_macro(bit two_port, int unsigned depth, int unsigned width,
                                           bit prefer_macro = 1'b0);
    dr_macro_e       best;
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     count;
    best      = DR_MACRO_NONE;
    best_area = 0;
    count     = 0;
    if (depth * width > DR_RAM_FLOP_MAX_BITS || prefer_macro) begin
      count = two_port ? DR_MACROS_1R1W : DR_MACROS_1RW;
    end
    for (int i = 0; i < count; i++) begin
      dr_macro_e candidate;
      candidate = two_port ? DR_MACRO_LIST_1R1W[i] : DR_MACRO_LIST_1RW[i];
      area = macro_area(candidate) * tiles_deep(candidate, depth) * tiles_wide(candidate, width);
      if (best == DR_MACRO_NONE || area < best_area) begin
        best      = candidate;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
