// a build uses only the table rows of the macros it selects
// verilator lint_off UNUSEDPARAM
package sea_ram_macro_pkg;

  // arrays up to this size stay in flops
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // one-port macros
  localparam int unsigned FAKERAM7_2048X39 = 0;
  localparam int unsigned FAKERAM7_256X256 = 1;
  localparam int unsigned FAKERAM7_256X32 = 2;
  localparam int unsigned FAKERAM7_256X34 = 3;
  localparam int unsigned FAKERAM7_128X64 = 4;
  localparam int unsigned FAKERAM7_64X256 = 5;
  localparam int unsigned FAKERAM7_64X21 = 6;
  localparam int unsigned FAKERAM7_64X25 = 7;
  localparam int unsigned FAKERAM7_64X28 = 8;
  localparam int unsigned FAKERAM_256X128 = 9;
  localparam int unsigned FAKERAM_256X64 = 10;
  localparam int unsigned FAKERAM_32X46 = 11;
  localparam int unsigned FAKERAM_512X8 = 12;
  localparam int unsigned FAKERAM_64X20 = 13;
  localparam int unsigned FAKERAM_64X22 = 14;
  localparam int unsigned RAM_1P_COUNT = 15;

  localparam int unsigned RAM_1P_DEPTH[RAM_1P_COUNT] = '{
      2048,
      256,
      256,
      256,
      128,
      64,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int unsigned RAM_1P_WIDTH[RAM_1P_COUNT] = '{
      39,
      256,
      32,
      34,
      64,
      256,
      21,
      25,
      28,
      128,
      64,
      46,
      8,
      20,
      22
  };

  // square microns, the LEF outline with its 2 um halo plus 500 for routing and
  // pin access, to favour a few large macros over many small ones
  localparam int unsigned RAM_1P_COST[RAM_1P_COUNT] = '{
      4651,
      3778,
      1069,
      1095,
      1030,
      2392,
      645,
      671,
      686,
      2323,
      1453,
      653,
      876,
      642,
      650
  };

  // register files, one read and one write port
  localparam int unsigned FAKEREGFILE_32X46 = 0;
  localparam int unsigned FAKEREGFILE_64X64 = 1;
  localparam int unsigned FAKEREGFILE_128X64 = 2;
  localparam int unsigned RAM_1R1W_COUNT = 3;

  localparam int unsigned RAM_1R1W_DEPTH[RAM_1R1W_COUNT] = '{32, 64, 128};
  localparam int unsigned RAM_1R1W_WIDTH[RAM_1R1W_COUNT] = '{46, 64, 64};
  localparam int unsigned RAM_1R1W_COST[RAM_1R1W_COUNT] = '{710, 896, 965};

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int unsigned tiles(int unsigned depth, int unsigned width,
                                        int unsigned macro_depth, int unsigned macro_width);
    return ceil_div(depth, macro_depth) * ceil_div(width, macro_width);
  endfunction

  // cheapest tiling, fewer macros on a tie
  // 39-bit words always take the 2048x39 macro
  function automatic int unsigned ram_1p_select(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    int unsigned best_tiles;
    int unsigned count;
    int unsigned cost;
    best = FAKERAM7_2048X39;
    best_tiles = tiles(depth, width, RAM_1P_DEPTH[best], RAM_1P_WIDTH[best]);
    best_cost = best_tiles * RAM_1P_COST[best];
    if (width != 39) begin
      for (int unsigned m = 1; m < RAM_1P_COUNT; m++) begin
        count = tiles(depth, width, RAM_1P_DEPTH[m], RAM_1P_WIDTH[m]);
        cost  = count * RAM_1P_COST[m];
        if (cost < best_cost || (cost == best_cost && count < best_tiles)) begin
          best = m;
          best_cost = cost;
          best_tiles = count;
        end
      end
    end
    return best;
  endfunction

  function automatic int unsigned ram_1r1w_select(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    int unsigned best_tiles;
    int unsigned count;
    int unsigned cost;
    best = FAKEREGFILE_32X46;
    best_tiles = tiles(depth, width, RAM_1R1W_DEPTH[best], RAM_1R1W_WIDTH[best]);
    best_cost = best_tiles * RAM_1R1W_COST[best];
    for (int unsigned m = 1; m < RAM_1R1W_COUNT; m++) begin
      count = tiles(depth, width, RAM_1R1W_DEPTH[m], RAM_1R1W_WIDTH[m]);
      cost  = count * RAM_1R1W_COST[m];
      if (cost < best_cost || (cost == best_cost && count < best_tiles)) begin
        best = m;
        best_cost = cost;
        best_tiles = count;
      end
    end
    return best;
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
