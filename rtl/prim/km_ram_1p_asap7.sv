// ASAP7 mapping of km_ram_1p: a depth-by-width tiling of one fakeram macro (one port, no write
// mask), the macro picked at elaboration for least placed area. Compiled only with KM_ASAP7_MACROS.
`ifdef KM_ASAP7_MACROS
module km_ram_1p_asap7 #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int MACRO_IDX_W = 4;

  typedef enum logic [MACRO_IDX_W-1:0] {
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
  } macro_e;

  typedef struct packed {
    int depth;
    int width;
    int x_nm;
    int y_nm;
  } macro_geom_t;

  // Words, bits and footprint (nm, from the platform LEF files), in macro_e order.
  localparam macro_geom_t MACRO_GEOM[NUM_MACRO] = '{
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
  localparam int HALO_NM = 2000;  // placement halo per side, as the flow's MACRO_PLACE_HALO

  function automatic int macro_tiles(macro_e m);
    return ((DEPTH + MACRO_GEOM[m].depth - 1) / MACRO_GEOM[m].depth) *
        ((WIDTH + MACRO_GEOM[m].width - 1) / MACRO_GEOM[m].width);
  endfunction

  function automatic longint macro_area(macro_e m);
    return longint'(macro_tiles(m)) * (longint'(MACRO_GEOM[m].x_nm) + 2 * HALO_NM) *
        (longint'(MACRO_GEOM[m].y_nm) + 2 * HALO_NM);
  endfunction

  // Least total area with halos (which also favours fewer, larger macros); on a tie the fewer.
  function automatic macro_e pick_macro();
    macro_e best = macro_e'(0);
    for (int i = 1; i < NUM_MACRO; i++) begin
      macro_e m = macro_e'(i);
      longint area = macro_area(m);
      longint best_area = macro_area(best);
      if (area < best_area || (area == best_area && macro_tiles(m) < macro_tiles(best))) begin
        best = m;
      end
    end
    return best;
  endfunction

  localparam macro_e MACRO = pick_macro();
  localparam int M_DEPTH = MACRO_GEOM[MACRO].depth;
  localparam int M_WIDTH = MACRO_GEOM[MACRO].width;
  localparam int M_AW = $clog2(M_DEPTH);
  localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;  // depth tiles
  localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;  // width tiles
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * M_WIDTH;

  logic [M_AW-1:0] macro_addr;
  logic [ROW_W-1:0] row;
  logic [PAD_W-1:0] wdata_pad;
  /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last column are never read
  logic [PAD_W-1:0] row_rdata[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_q;
  logic [ROW_W-1:0] read_row_q;
  logic [WIDTH-1:0] rdata_hold_q;

  if (ROWS > 1) begin : g_rows
    assign macro_addr = addr[M_AW-1:0];
    assign row = addr[AW-1:M_AW];
  end else begin : g_one_row
    assign macro_addr = M_AW'(addr);
    assign row = '0;
  end

  assign wdata_pad = PAD_W'(wdata);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic ce;
    assign ce = en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [M_WIDTH-1:0] tile_wdata;
      logic [M_WIDTH-1:0] tile_rdata;

      assign tile_wdata = wdata_pad[c*M_WIDTH+:M_WIDTH];
      assign row_rdata[r][c*M_WIDTH+:M_WIDTH] = tile_rdata;

      case (MACRO)
        FAKERAM7_64X21: begin : g_m
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_64X25: begin : g_m
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_64X28: begin : g_m
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_64X256: begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_128X64: begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_256X32: begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_256X34: begin : g_m
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_256X256: begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_2048X39: begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_32X46: begin : g_m
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_64X20: begin : g_m
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_64X22: begin : g_m
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_256X64: begin : g_m
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_256X128: begin : g_m
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_512X8: begin : g_m
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        default:
        ;
      endcase
    end
  end

  // The macro output is not defined after a write or an idle cycle, so the wrapper keeps the
  // last read word itself to honour "held until the next read". The read select is reset so
  // that rdata comes from the hold register, never from an undefined macro row, until a read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= en && !we;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q <= '0;
    end else if (en && !we) begin
      read_row_q <= row;
    end
  end

  // Data only, not reset: before the first read rdata is undefined, as in the flop model, and
  // no user looks at it then.
  always_ff @(posedge clk) begin
    if (read_q) begin
      rdata_hold_q <= rdata;
    end
  end

  assign rdata = read_q ? row_rdata[read_row_q][WIDTH-1:0] : rdata_hold_q;

endmodule
`endif
