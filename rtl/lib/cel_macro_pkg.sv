package cel_macro_pkg;

  // single-port RAMs first, then the register files with one read and one write port
  typedef enum logic [3:0] {
    RAM_64X21,
    RAM_64X25,
    RAM_64X28,
    RAM_128X64,
    RAM_256X32,
    RAM_256X34,
    RAM_256X256,
    RAM_2048X39,
    REGFILE_32X46,
    REGFILE_64X64,
    REGFILE_128X64
  } macro_e;

  localparam int unsigned NUM_MACROS = 11;
  localparam int unsigned NUM_RAM_MACROS = 8;

  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      2048,
      32,
      64,
      128
  };
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{
      21,
      25,
      28,
      64,
      32,
      34,
      256,
      39,
      46,
      64,
      64
  };

  // outline plus the 2 um placement halo on each side, in units of 10 nm
  localparam longint unsigned MACRO_X[NUM_MACROS] = '{
      951,
      1711,
      1863,
      2072,
      1236,
      1293,
      3725,
      2433,
      1008,
      1236,
      1236
  };
  localparam longint unsigned MACRO_Y[NUM_MACROS] = '{
      1520,
      1000,
      1000,
      2560,
      4600,
      4600,
      8800,
      17060,
      2080,
      3200,
      3760
  };

  function automatic int unsigned tile_cols(macro_e macro, int unsigned width);
    return (width + MACRO_WIDTH[macro] - 1) / MACRO_WIDTH[macro];
  endfunction

  function automatic int unsigned tile_rows(macro_e macro, int unsigned depth);
    return (depth + MACRO_DEPTH[macro] - 1) / MACRO_DEPTH[macro];
  endfunction

  function automatic longint unsigned tiling_cost(macro_e macro, int unsigned width,
                                                  int unsigned depth);
    return 64'(tile_cols(macro, width)) * 64'(tile_rows(macro, depth)) * MACRO_X[macro]
        * MACRO_Y[macro];
  endfunction

  // smallest area over the macros of one port kind, the first listed on a tie
  function automatic macro_e cheapest_macro(bit two_port, int unsigned width, int unsigned depth);
    int unsigned first;
    int unsigned last;
    macro_e best;
    first = two_port ? NUM_RAM_MACROS : 0;
    last = two_port ? NUM_MACROS : NUM_RAM_MACROS;
    best = macro_e'(first);
    for (int unsigned index = first + 1; index < last; index++) begin
      if (tiling_cost(macro_e'(index), width, depth) < tiling_cost(best, width, depth)) begin
        best = macro_e'(index);
      end
    end
    return best;
  endfunction

endpackage
