// ASAP7 fakeregfile macros behind the 1R1W RAM and the clock-crossing FIFO
package ngp_regfile_pkg;

  // Macro table
  typedef enum int {
    FAKEREGFILE_128X64,
    FAKEREGFILE_64X64,
    FAKEREGFILE_32X46,
    REGFILE_COUNT
  } regfile_e;

  localparam int REGFILE_DEPTH[REGFILE_COUNT] = '{128, 64, 32};
  localparam int REGFILE_WIDTH[REGFILE_COUNT] = '{64, 64, 46};

  // Outline areas from the LEF sizes, in units of 0.001 um2
  localparam longint REGFILE_AREA[REGFILE_COUNT] = '{280896, 234080, 102144};

  // Macro whose tiling of a depth by width array takes the least area
  function automatic regfile_e regfile_tiling(input int depth, input int width);
    regfile_e best = FAKEREGFILE_128X64;
    longint   best_area = 0;
    for (int macro = 0; macro < REGFILE_COUNT; macro++) begin
      int rows = (depth + REGFILE_DEPTH[macro] - 1) / REGFILE_DEPTH[macro];
      int cols = (width + REGFILE_WIDTH[macro] - 1) / REGFILE_WIDTH[macro];
      longint area = longint'(rows) * longint'(cols) * REGFILE_AREA[macro];
      if (macro == 0 || area < best_area) begin
        best = regfile_e'(macro);
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
