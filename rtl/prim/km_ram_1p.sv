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
  localparam int FLOP_MAX_BITS = 4096;  // at or below this an array stays in flops
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;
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
