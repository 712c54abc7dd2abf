// ASAP7 memory macros and the rule that tiles a RAM wrapper onto them.
package bt_macro_pkg;

  // Arrays of at most this many bits stay in flip-flops.
  localparam int FLOP_MAX_BITS = 4096;

  // Single-port arrays take macros from a smaller size. A 193 x 21 array in flip-flops costs
  // about 21,000 cells with its read multiplexer, against four 64 x 21 macros. Register files
  // keep the larger limit, because their macros leave a same-row read and write undefined.
  localparam int SP_FLOP_MAX_BITS = 2048;

  // Placement halo on every side of a macro, in nanometres.
  localparam int HALO_NM = 2000;

  // SINGLE-PORT MACROS
  // Sizes and LEF footprints of the platform's fakeram macros.
  localparam int SP_MACROS = 15;
  localparam int SpDepth[SP_MACROS] = '{
      64,
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      2048,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int SpWidth[SP_MACROS] = '{
      21,
      25,
      28,
      256,
      64,
      32,
      34,
      256,
      39,
      128,
      64,
      46,
      8,
      20,
      22
  };
  localparam int SpSizeX[SP_MACROS] = '{
      5510,
      13110,
      14630,
      33250,
      16720,
      8360,
      8930,
      33250,
      20330,
      16720,
      16720,
      6080,
      4180,
      5320,
      5890
  };
  localparam int SpSizeY[SP_MACROS] = '{
      11200,
      6000,
      6000,
      46800,
      21600,
      42000,
      42000,
      84000,
      166600,
      84000,
      42000,
      11200,
      42000,
      11200,
      11200
  };

  // TWO-PORT MACROS
  // Register files with one read and one write port.
  localparam int RF_MACROS = 3;
  localparam int RfDepth[RF_MACROS] = '{32, 64, 128};
  localparam int RfWidth[RF_MACROS] = '{46, 64, 64};
  localparam int RfSizeX[RF_MACROS] = '{6080, 8360, 8360};
  localparam int RfSizeY[RF_MACROS] = '{16800, 28000, 33600};

  // TILING RULE
  function automatic int tiles(input int depth, input int width, input int macro_depth,
                               input int macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  function automatic longint footprint(input int count, input int size_x, input int size_y);
    return longint'(count) * longint'(size_x + 2 * HALO_NM) * longint'(size_y + 2 * HALO_NM);
  endfunction

  // The macro whose tiles take the least area with their halos, and the fewest tiles on a tie.
  function automatic int pick_sp(input int depth, input int width);
    int best;
    int count;
    int best_count;
    longint cost;
    longint best_cost;
    best = 0;
    best_count = tiles(depth, width, SpDepth[0], SpWidth[0]);
    best_cost = footprint(best_count, SpSizeX[0], SpSizeY[0]);
    for (int m = 1; m < SP_MACROS; m++) begin
      count = tiles(depth, width, SpDepth[m], SpWidth[m]);
      cost  = footprint(count, SpSizeX[m], SpSizeY[m]);
      if (cost < best_cost || (cost == best_cost && count < best_count)) begin
        best = m;
        best_count = count;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int pick_rf(input int depth, input int width);
    int best;
    int count;
    int best_count;
    longint cost;
    longint best_cost;
    best = 0;
    best_count = tiles(depth, width, RfDepth[0], RfWidth[0]);
    best_cost = footprint(best_count, RfSizeX[0], RfSizeY[0]);
    for (int m = 1; m < RF_MACROS; m++) begin
      count = tiles(depth, width, RfDepth[m], RfWidth[m]);
      cost  = footprint(count, RfSizeX[m], RfSizeY[m]);
      if (cost < best_cost || (cost == best_cost && count < best_count)) begin
        best = m;
        best_count = count;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
