// ASAP7 mapping of km_ram_1r1w: a depth-by-width tiling of one fakeregfile macro (1R1W), the
// macro picked at elaboration for least placed area. Compiled only with KM_ASAP7_MACROS.
`ifdef KM_ASAP7_MACROS
module km_ram_1r1w_asap7 #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wen,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic [WIDTH-1:0] wmask,
    input  logic             ren,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  localparam int MACRO_IDX_W = 2;

  typedef enum logic [MACRO_IDX_W-1:0] {
    FAKEREGFILE_32X46,
    FAKEREGFILE_64X64,
    FAKEREGFILE_128X64,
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
      '{32, 46, 6080, 16800},  // fakeregfile_32x46
      '{64, 64, 8360, 28000},  // fakeregfile_64x64
      '{128, 64, 8360, 33600}  // fakeregfile_128x64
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

  logic [M_AW-1:0] macro_waddr;
  logic [M_AW-1:0] macro_raddr;
  logic [ROW_W-1:0] wrow;
  logic [ROW_W-1:0] rrow;
  logic [PAD_W-1:0] wdata_pad;
  /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last column are never read
  logic [PAD_W-1:0] row_rdata[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_q;
  logic [ROW_W-1:0] read_row_q;
  logic [WIDTH-1:0] rdata_hold_q;

  if (ROWS > 1) begin : g_rows
    assign macro_waddr = waddr[M_AW-1:0];
    assign macro_raddr = raddr[M_AW-1:0];
    assign wrow = waddr[AW-1:M_AW];
    assign rrow = raddr[AW-1:M_AW];
  end else begin : g_one_row
    assign macro_waddr = M_AW'(waddr);
    assign macro_raddr = M_AW'(raddr);
    assign wrow = '0;
    assign rrow = '0;
  end

  logic [PAD_W-1:0] wmask_pad;
  assign wdata_pad = PAD_W'(wdata);
  assign wmask_pad = PAD_W'(wmask);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic tile_wen;
    logic tile_ren;
    assign tile_wen = wen && (wrow == ROW_W'(r));
    assign tile_ren = ren && (rrow == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [M_WIDTH-1:0] tile_wdata;
      logic [M_WIDTH-1:0] tile_wmask;
      logic [M_WIDTH-1:0] tile_rdata;

      assign tile_wdata = wdata_pad[c*M_WIDTH+:M_WIDTH];
      assign tile_wmask = wmask_pad[c*M_WIDTH+:M_WIDTH];
      assign row_rdata[r][c*M_WIDTH+:M_WIDTH] = tile_rdata;

      // Both ports on the one core clock; the user's bit mask goes to the macro's.
      case (MACRO)
        FAKEREGFILE_32X46: begin : g_m
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wen),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata)
          );
        end
        FAKEREGFILE_64X64: begin : g_m
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wen),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata)
          );
        end
        FAKEREGFILE_128X64: begin : g_m
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wen),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata)
          );
        end
        default:
        ;
      endcase
    end
  end

  // Keep the last read word in the wrapper: the macro output is not defined on idle cycles.
  // The read select is reset so that rdata comes from the hold register, never from an
  // undefined macro row, until a read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ren;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q <= '0;
    end else if (ren) begin
      read_row_q <= rrow;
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
