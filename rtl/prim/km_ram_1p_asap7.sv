// ASAP7 mapping of km_ram_1p: the tiling km_ram_map_pkg picks, on fakeregfiles through
// km_ram_1r1w_asap7 (ren = en & ~we, wen = en & we) or on one fakeram type (one port, no mask,
// no fold). Compiled only with KM_ASAP7_MACROS.
`ifdef KM_ASAP7_MACROS
module km_ram_1p_asap7
  import km_ram_map_pkg::*;
#(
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

  localparam km_ram_tiling_t TILING = km_ram_tiling(1'b1, DEPTH, WIDTH);
  localparam km_macro_e MACRO = TILING.macro;
  localparam int M_DEPTH = MACRO_GEOM[MACRO].depth;
  localparam int M_WIDTH = MACRO_GEOM[MACRO].width;
  localparam int M_AW = $clog2(M_DEPTH);
  localparam int ROWS = TILING.rows;  // depth tiles
  localparam int COLS = TILING.cols;  // width tiles
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * M_WIDTH;

  // Read select of the fakeram path, for the checker; the regfile path has its own.
  logic read_q;
  logic [ROW_W-1:0] read_row_q;

  if (is_regfile(MACRO)) begin : g_regfile
    logic regfile_wen;
    logic regfile_ren;
    assign regfile_wen = en && we;
    assign regfile_ren = en && !we;
    assign read_q = 1'b0;
    assign read_row_q = '0;

    km_ram_1r1w_asap7 #(
        .DEPTH   (DEPTH),
        .WIDTH   (WIDTH),
        .ONE_PORT(1'b1)
    ) u_regfile (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (regfile_wen),
        .waddr(addr),
        .wdata(wdata),
        .wmask({WIDTH{1'b1}}),
        .ren  (regfile_ren),
        .raddr(addr),
        .rdata(rdata)
    );
  end else begin : g_ram
    logic [M_AW-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [PAD_W-1:0] wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last column are never read
    logic [PAD_W-1:0] row_rdata[ROWS];
    /* verilator lint_on UNUSEDSIGNAL */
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
  end

endmodule
`endif
