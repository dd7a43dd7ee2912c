// Two-port RAM wrapper (one read, one write port), one-cycle read latency.
module km_ram_1r1w #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,  // resets the macro path's read select, not the contents
    input  logic             wen,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic [WIDTH-1:0] wmask,  // bit write mask: only bits set here are written
    input  logic             ren,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata   // valid the cycle after ren; same-address write gives old data
);

`ifdef KM_ASAP7_MACROS
  // Flops or macros by the area rule; the asap7 wrapper builds the same tiling.
  localparam km_ram_map_pkg::km_ram_tiling_t TILING = km_ram_map_pkg::km_ram_tiling(
      1'b0, DEPTH, WIDTH
  );
  localparam bit USE_MACRO = TILING.use_macro;
`ifdef KM_RAM_MAP_REPORT
  // One line per instance for syn/ram_map.py: kind, words, bits, macro or flops, fold, rows,
  // columns, area with halo and area in flops (um^2).
  $info("km_ram_map %m 1r1w %0d %0d %s %0d %0d %0d %0d %0d", DEPTH, WIDTH,
        USE_MACRO ? km_ram_map_pkg::MACRO_NAME[TILING.macro] : "flops", TILING.fold, TILING.rows,
        TILING.cols, TILING.area_nm2 / 1_000_000, TILING.flop_nm2 / 1_000_000);
`endif
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef KM_ASAP7_MACROS
    km_ram_1r1w_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_asap7 (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata),
        .wmask(wmask),
        .ren  (ren),
        .raddr(raddr),
        .rdata(rdata)
    );
`endif
  end else begin : g_flop
    // Contents are not reset or initialized: users never read a word they did not write.
    // rdata_q is read data that no user looks at before its first read, so it is not reset.
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rst_n;
    assign unused_rst_n = rst_n;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (wen) begin
        for (int b = 0; b < WIDTH; b++) begin
          if (wmask[b]) mem_q[waddr][b] <= wdata[b];
        end
      end
    end

    // Nonblocking write above, so a read of the address being written returns the old word.
    always_ff @(posedge clk) begin
      if (ren) begin
        rdata_q <= mem_q[raddr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
