// Assertions for km_ram_1p (simulation and lint only), bound into every instance.
module km_ram_1p_chk #(
    parameter int DEPTH = 256,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic          clk,
    input logic          en,
    input logic [AW-1:0] addr
);

  // From random initial state the users' control flops, and their synchronized reset, are
  // arbitrary until the first clock edges have applied it, so checking starts after that.
  logic [1:0] warm_q;
  initial warm_q = 2'd0;  // checker only, never synthesized
  always @(posedge clk) if (warm_q != 2'd3) warm_q <= warm_q + 2'd1;

  // Only matters for a depth that is not a power of two: the top words do not exist.
  a_addr_range :
  assert property (@(posedge clk) disable iff (warm_q != 2'd3) en |-> int'(addr) < DEPTH);

endmodule

bind km_ram_1p km_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
