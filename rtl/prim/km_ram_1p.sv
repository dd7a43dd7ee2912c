// Single-port RAM wrapper, one-cycle read latency, no write mask.
module km_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,  // resets the macro path's read select, not the contents
    input  logic             en,     // one access per cycle
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata   // valid the cycle after a read, held until the next read
);

`ifdef KM_ASAP7_MACROS
  // Flops or macros by the area rule; the asap7 wrapper builds the same tiling.
  localparam km_ram_map_pkg::km_ram_tiling_t TILING = km_ram_map_pkg::km_ram_tiling(
      1'b1, DEPTH, WIDTH
  );
  localparam bit USE_MACRO = TILING.use_macro;
`ifdef KM_RAM_MAP_REPORT
  // One line per instance for syn/ram_map.py: kind, words, bits, macro or flops, fold, rows,
  // columns, area with halo and area in flops (um^2).
  $info("km_ram_map %m 1p %0d %0d %s %0d %0d %0d %0d %0d", DEPTH, WIDTH,
        USE_MACRO ? km_ram_map_pkg::MACRO_NAME[TILING.macro] : "flops", TILING.fold, TILING.rows,
        TILING.cols, TILING.area_nm2 / 1_000_000, TILING.flop_nm2 / 1_000_000);
`endif
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef KM_ASAP7_MACROS
    km_ram_1p_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_asap7 (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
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
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
