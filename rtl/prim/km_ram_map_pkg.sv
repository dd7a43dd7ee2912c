// ASAP7 RAM mapping rule (doc/units/ram.rst, Macros and the area rule): the macro table and the
// one elaboration-time function that picks flops or a macro tiling for a wrapper instance.
package km_ram_map_pkg;

  localparam int MACRO_IDX_W = 5;

  typedef enum logic [MACRO_IDX_W-1:0] {
    FAKEREGFILE_32X46,
    FAKEREGFILE_64X64,
    FAKEREGFILE_128X64,
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X28,
    FAKERAM7_64X256,
    FAKERAM7_128X64,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_256X256,
    FAKERAM7_2048X39,
    FAKERAM_32X46,
    FAKERAM_64X20,
    FAKERAM_64X22,
    FAKERAM_256X64,
    FAKERAM_256X128,
    FAKERAM_512X8,
    NUM_MACRO
  } km_macro_e;

  localparam km_macro_e NUM_REGFILE = FAKERAM7_64X21;  // regfiles come first in km_macro_e

  typedef struct packed {
    int depth;
    int width;
    int x_nm;
    int y_nm;
  } km_macro_geom_t;

  // Words, bits and footprint (nm, the platform LEF SIZE), in km_macro_e order.
  localparam km_macro_geom_t MACRO_GEOM[NUM_MACRO] = '{
      '{32, 46, 6080, 16800},  // fakeregfile_32x46
      '{64, 64, 8360, 28000},  // fakeregfile_64x64
      '{128, 64, 8360, 33600},  // fakeregfile_128x64
      '{64, 21, 5510, 11200},  // fakeram7_64x21
      '{64, 25, 13110, 6000},  // fakeram7_64x25
      '{64, 28, 14630, 6000},  // fakeram7_64x28
      '{64, 256, 33250, 46800},  // fakeram7_64x256
      '{128, 64, 16720, 21600},  // fakeram7_128x64
      '{256, 32, 8360, 42000},  // fakeram7_256x32
      '{256, 34, 8930, 42000},  // fakeram7_256x34
      '{256, 256, 33250, 84000},  // fakeram7_256x256
      '{2048, 39, 20330, 166600},  // fakeram7_2048x39
      '{32, 46, 6080, 11200},  // fakeram_32x46
      '{64, 20, 5320, 11200},  // fakeram_64x20
      '{64, 22, 5890, 11200},  // fakeram_64x22
      '{256, 64, 16720, 42000},  // fakeram_256x64
      '{256, 128, 16720, 84000},  // fakeram_256x128
      '{512, 8, 4180, 42000}  // fakeram_512x8
  };

  // Cell names, for the mapping report (KM_RAM_MAP_REPORT).
  /* verilator lint_off UNUSEDPARAM */
  localparam string MACRO_NAME[NUM_MACRO] = '{
      "fakeregfile_32x46",
      "fakeregfile_64x64",
      "fakeregfile_128x64",
      "fakeram7_64x21",
      "fakeram7_64x25",
      "fakeram7_64x28",
      "fakeram7_64x256",
      "fakeram7_128x64",
      "fakeram7_256x32",
      "fakeram7_256x34",
      "fakeram7_256x256",
      "fakeram7_2048x39",
      "fakeram_32x46",
      "fakeram_64x20",
      "fakeram_64x22",
      "fakeram_256x64",
      "fakeram_256x128",
      "fakeram_512x8"
  };
  /* verilator lint_on UNUSEDPARAM */

  localparam int HALO_NM = 2000;  // placement halo per side, as the flow's MACRO_PLACE_HALO
  localparam longint FLOP_BIT_NM2 = 625_000;  // 0.625 um^2 per bit in flops
  localparam int MAX_FOLD = 8;
  localparam int NEAR_PCT = 105;  // within 5 % of the least area, fewer macros win

  typedef struct packed {
    logic      use_macro;
    km_macro_e macro;
    int        fold;       // words per macro row (1, 2, 4, 8)
    int        rows;       // depth tiles
    int        cols;       // width tiles (1 when folded)
    longint    area_nm2;   // macros with halo
    longint    flop_nm2;   // the same bits in flops
  } km_ram_tiling_t;

  function automatic longint macro_nm2(km_macro_e m);
    return (longint'(MACRO_GEOM[m].x_nm) + 2 * HALO_NM) * (longint'(MACRO_GEOM[m].y_nm) + 2 * HALO_NM);
  endfunction

  // Tiling of macro m at fold f; count 0 when f does not fit. Fakerams have no mask: no fold.
  function automatic km_ram_tiling_t tile(km_macro_e m, int f, int depth, int width);
    km_ram_tiling_t t;
    int row_words;
    t = '0;
    t.macro = m;
    t.fold = f;
    if (f > 1 && (m >= NUM_REGFILE || f * width > MACRO_GEOM[m].width || f > depth)) begin
      return t;
    end
    row_words = (depth + f - 1) / f;
    t.rows = (row_words + MACRO_GEOM[m].depth - 1) / MACRO_GEOM[m].depth;
    t.cols = (width + MACRO_GEOM[m].width - 1) / MACRO_GEOM[m].width;
    t.area_nm2 = longint'(t.rows * t.cols) * macro_nm2(m);
    t.flop_nm2 = longint'(depth) * longint'(width) * FLOP_BIT_NM2;
    return t;
  endfunction

  // Least area with halo; among tilings within 5 % of it the fewest macros (then the least area,
  // then the lower macro index and fold). A macro only if it beats the flops. one_port: a
  // km_ram_1p instance, which may also use the fakerams; km_ram_1r1w uses the regfiles only.
  function automatic km_ram_tiling_t km_ram_tiling(bit one_port, int depth, int width);
    km_ram_tiling_t t;
    km_ram_tiling_t best;
    longint least;
    int last;
    last  = one_port ? int'(NUM_MACRO) : int'(NUM_REGFILE);
    least = 0;
    for (int i = 0; i < last; i++) begin
      for (int f = 1; f <= MAX_FOLD; f *= 2) begin
        t = tile(km_macro_e'(i), f, depth, width);
        if (t.rows != 0 && (least == 0 || t.area_nm2 < least)) least = t.area_nm2;
      end
    end
    best = '0;
    for (int i = 0; i < last; i++) begin
      for (int f = 1; f <= MAX_FOLD; f *= 2) begin
        t = tile(km_macro_e'(i), f, depth, width);
        if (t.rows != 0 && t.area_nm2 * 100 <= least * NEAR_PCT &&
            (best.rows == 0 || t.rows * t.cols < best.rows * best.cols ||
             (t.rows * t.cols == best.rows * best.cols && t.area_nm2 < best.area_nm2))) begin
          best = t;
        end
      end
    end
    best.flop_nm2  = longint'(depth) * longint'(width) * FLOP_BIT_NM2;
    best.use_macro = best.rows != 0 && best.area_nm2 < best.flop_nm2;
    return best;
  endfunction

  function automatic bit is_regfile(km_macro_e m);
    return m < NUM_REGFILE;
  endfunction

endpackage
