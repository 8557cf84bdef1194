// dnb_tech_pkg: the ASAP7 RAM macros the RAM technology wrappers map onto, the choice of macro
// for an array (words x bits) and the choice between macros and flops. Constant functions
// only, evaluated at elaboration; no logic, no latency.
package dnb_tech_pkg;

  // Largest array kept as flops in synthesis; the physical flow refuses larger plain memories.
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;

  // Fewest macros per array that the choice may always use; above it, at most twice the
  // fewest that any macro size needs. The bound keeps the address and enable fanout of one
  // array small and its macros placeable side by side.
  localparam int unsigned MACROS_PER_ARRAY_MIN_BOUND = 8;

  // Area of one bit of a flop array, in 0.001 um2: the flop (about 0.29 um2 at ASAP7) and its
  // share of the write enable and the read select. Measured in a run of the physical flow at
  // RF-control: an 8 x 289 flop array took 1,890 um2, 0.82 um2 per bit.
  localparam int unsigned FLOP_BIT_AREA = 800;

  // Smallest array put in macros by choice (below FLOP_ARRAY_MAX_BITS): a macro is placed with
  // a halo and routed around, which a few hundred flops are not worth.
  localparam int unsigned MACRO_MIN_BITS = 1024;
  localparam int unsigned MACRO_MIN_DEPTH = 8;

  // Narrowest register that dnb_tech_reg_en builds on a gated clock in synthesis: one clock
  // gate (an ICG cell and its enable path) is worth about eight enable multiplexers.
  localparam int unsigned CLOCK_GATE_MIN_BITS = 8;

  // Read-data hold register in the RAM wrappers (dnb_tech_ram_hold), for a macro library whose
  // read ports do not hold their data between reads (common cells section, RAM read data).
  // Off by default: the ASAP7 macros are required to hold it. DNB_RAM_READ_HOLD turns it on.
`ifdef DNB_RAM_READ_HOLD
  localparam bit RAM_READ_HOLD = 1'b1;
`else
  localparam bit RAM_READ_HOLD = 1'b0;
`endif

  // Placement halo around each macro (the flow's MACRO_PLACE_HALO), in 0.001 um.
  localparam int unsigned MACRO_HALO = 2000;

  // Macro tables: one-port fakeram7_<words>x<bits> (index 0 .. 8) and two-port
  // fakeregfile_<words>x<bits> (index 0 .. 2), with the width and height of each from its LEF,
  // in 0.001 um.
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

  function automatic int unsigned macro_width(bit two_port, int unsigned idx);
    if (two_port) begin
      case (idx)
        0: return 6080;  // fakeregfile_32x46
        default: return 8360;  // fakeregfile_64x64, fakeregfile_128x64
      endcase
    end
    case (idx)
      0: return 33250;  // fakeram7_64x256
      1: return 33250;  // fakeram7_256x256
      2: return 16720;  // fakeram7_128x64
      3: return 8360;  // fakeram7_256x32
      4: return 8930;  // fakeram7_256x34
      5: return 20330;  // fakeram7_2048x39
      6: return 5510;  // fakeram7_64x21
      7: return 13110;  // fakeram7_64x25
      default: return 14630;  // fakeram7_64x28
    endcase
  endfunction

  function automatic int unsigned macro_height(bit two_port, int unsigned idx);
    if (two_port) begin
      case (idx)
        0: return 16800;  // fakeregfile_32x46
        1: return 28000;  // fakeregfile_64x64
        default: return 33600;  // fakeregfile_128x64
      endcase
    end
    case (idx)
      0: return 46800;  // fakeram7_64x256
      1: return 84000;  // fakeram7_256x256
      2: return 21600;  // fakeram7_128x64
      3: return 42000;  // fakeram7_256x32
      4: return 42000;  // fakeram7_256x34
      5: return 166600;  // fakeram7_2048x39
      6: return 11200;  // fakeram7_64x21
      default: return 6000;  // fakeram7_64x25, fakeram7_64x28
    endcase
  endfunction

  // Footprint of one macro with its halo on each side, in 0.001 um2.
  function automatic int unsigned macro_area(bit two_port, int unsigned idx);
    int unsigned w;
    int unsigned h;
    w = macro_width(two_port, idx) + 2 * MACRO_HALO;
    h = macro_height(two_port, idx) + 2 * MACRO_HALO;
    // The largest footprint, 24.33 x 170.60 um, stays within 32 bits in 0.001 um2 after each
    // factor is taken to 0.1 um.
    return ((w / 100) * (h / 100)) * 10;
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

  // Area of the grid of macro idx, in 0.001 um2.
  function automatic int unsigned grid_area(bit two_port, int unsigned idx, int unsigned width,
                                            int unsigned depth);
    return macro_count(two_port, idx, width, depth) * macro_area(two_port, idx);
  endfunction

  // Bound on the macros of one array: MACROS_PER_ARRAY_MIN_BOUND, or twice the fewest macros
  // any size needs if that is more.
  function automatic int unsigned macro_bound(bit two_port, int unsigned width, int unsigned depth);
    int unsigned fewest;
    fewest = macro_count(two_port, 0, width, depth);
    for (int unsigned idx = 1; idx < num_macros(two_port); idx++) begin
      if (macro_count(two_port, idx, width, depth) < fewest) begin
        fewest = macro_count(two_port, idx, width, depth);
      end
    end
    return (2 * fewest > MACROS_PER_ARRAY_MIN_BOUND) ? 2 * fewest : MACROS_PER_ARRAY_MIN_BOUND;
  endfunction

  // The macro size for an array: among the sizes whose grid stays within macro_bound, the one
  // of least area; on a tie, the one that needs fewer macros.
  function automatic int unsigned best_macro(bit two_port, int unsigned width, int unsigned depth);
    int unsigned best;
    int unsigned bound;
    bit          found;
    bound = macro_bound(two_port, width, depth);
    best  = 0;
    found = 1'b0;
    for (int unsigned idx = 0; idx < num_macros(two_port); idx++) begin
      if (macro_count(two_port, idx, width, depth) <= bound) begin
        if (!found || (grid_area(
                two_port, idx, width, depth
            ) < grid_area(
                two_port, best, width, depth
            )) || ((grid_area(
                two_port, idx, width, depth
            ) == grid_area(
                two_port, best, width, depth
            )) && (macro_count(
                two_port, idx, width, depth
            ) < macro_count(
                two_port, best, width, depth
            )))) begin
          best  = idx;
          found = 1'b1;
        end
      end
    end
    return best;
  endfunction

  // Macros or flops for an array in synthesis: macros above FLOP_ARRAY_MAX_BITS (the flow's
  // limit); below it, macros for an array of at least MACRO_MIN_BITS and MACRO_MIN_DEPTH
  // whose grid, halos included, takes less area than the flops would.
  function automatic bit use_macros(bit two_port, int unsigned width, int unsigned depth);
    int unsigned idx;
    if (width * depth > FLOP_ARRAY_MAX_BITS) begin
      return 1'b1;
    end
    if ((width * depth < MACRO_MIN_BITS) || (depth < MACRO_MIN_DEPTH)) begin
      return 1'b0;
    end
    idx = best_macro(two_port, width, depth);
    return grid_area(two_port, idx, width, depth) < width * depth * FLOP_BIT_AREA;
  endfunction

endpackage
