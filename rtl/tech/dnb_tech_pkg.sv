// dnb_tech_pkg: the ASAP7 RAM macros the RAM technology wrappers map onto, and the choice of
// macro for an array (words x bits). Constant functions only, evaluated at elaboration; no
// logic, no latency.
package dnb_tech_pkg;

  // Largest array kept as flops in synthesis; the physical flow refuses larger plain memories.
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;

  // Macro tables: one-port fakeram7_<words>x<bits> (index 0 .. 8) and two-port
  // fakeregfile_<words>x<bits> (index 0 .. 2).
  function automatic int unsigned num_macros(bit two_port);
    return two_port ? 3 : 9;
  endfunction

  function automatic int unsigned macro_words(bit two_port, int unsigned idx);
    if (two_port) begin
      case (idx)
        0: return 32;
        1: return 64;
        default: return 128;
      endcase
    end
    case (idx)
      0: return 64;
      1: return 256;
      2: return 128;
      3: return 256;
      4: return 256;
      5: return 2048;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_bits(bit two_port, int unsigned idx);
    if (two_port) begin
      case (idx)
        0: return 46;
        default: return 64;
      endcase
    end
    case (idx)
      0: return 256;
      1: return 256;
      2: return 64;
      3: return 32;
      4: return 34;
      5: return 39;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  // Macros in the grid for an array of width x depth with macro idx: columns times rows.
  function automatic int unsigned macro_count(bit two_port, int unsigned idx, int unsigned width,
                                              int unsigned depth);
    int unsigned cols;
    int unsigned rows;
    cols = (width + macro_bits(two_port, idx) - 1) / macro_bits(two_port, idx);
    rows = (depth + macro_words(two_port, idx) - 1) / macro_words(two_port, idx);
    return cols * rows;
  endfunction

  // Bits instantiated with macro idx (the array's own bits plus the waste).
  function automatic int unsigned macro_total_bits(bit two_port, int unsigned idx,
                                                   int unsigned width, int unsigned depth);
    return macro_count(two_port, idx, width, depth) * macro_words(two_port, idx) *
        macro_bits(two_port, idx);
  endfunction

  // The macro that wastes the fewest bits; on a tie, the one that needs fewer macros.
  function automatic int unsigned best_macro(bit two_port, int unsigned width, int unsigned depth);
    int unsigned best;
    int unsigned best_bits;
    int unsigned bits;
    best = 0;
    best_bits = macro_total_bits(two_port, 0, width, depth);
    for (int unsigned idx = 1; idx < num_macros(two_port); idx++) begin
      bits = macro_total_bits(two_port, idx, width, depth);
      if ((bits < best_bits) || ((bits == best_bits) && (macro_count(
              two_port, idx, width, depth
          ) < macro_count(
              two_port, best, width, depth
          )))) begin
        best = idx;
        best_bits = bits;
      end
    end
    return best;
  endfunction

endpackage
