// Assertions for km_ram_1r1w (simulation and lint only), bound into every instance.
module km_ram_1r1w_chk #(
    parameter int DEPTH = 256,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic          clk,
    input logic          wen,
    input logic [AW-1:0] waddr,
    input logic          ren,
    input logic [AW-1:0] raddr
);

  // From random initial state the users' control flops, and their synchronized reset, are
  // arbitrary until the first clock edges have applied it, so checking starts after that.
  logic [1:0] warm_q;
  initial warm_q = 2'd0;  // checker only, never synthesized
  always @(posedge clk) if (warm_q != 2'd3) warm_q <= warm_q + 2'd1;

  // Only matters for a depth that is not a power of two: the top words do not exist.
  a_waddr_range :
  assert property (@(posedge clk) disable iff (warm_q != 2'd3) wen |-> int'(waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) disable iff (warm_q != 2'd3) ren |-> int'(raddr) < DEPTH);

endmodule

bind km_ram_1r1w km_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk  (clk),
    .wen  (wen),
    .waddr(waddr),
    .ren  (ren),
    .raddr(raddr)
);
