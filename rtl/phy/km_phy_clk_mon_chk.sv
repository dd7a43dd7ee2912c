// Assertions for km_phy_clk_mon: dead exactly while no toggle edge for the threshold.
module km_phy_clk_mon_chk
  import km_phy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tgl_edge,
    input logic dead_o
);

  localparam int SINCE_W = $clog2(CLK_DEAD_CYCLES + 2);
  localparam int SINCE_MAX = CLK_DEAD_CYCLES + 1;

  // cycles since the last edge, counted here independently of the design's counter
  logic [SINCE_W-1:0] since_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '0;
    end else if (tgl_edge) begin
      since_q <= '0;
    end else if (int'(since_q) < SINCE_MAX) begin
      since_q <= since_q + 1'b1;
    end
  end

  // disable iff samples the reset as a level; it is no synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_dead_only_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    dead_o |-> int'(since_q) >= CLK_DEAD_CYCLES);

  a_dead_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(since_q) >= CLK_DEAD_CYCLES |-> dead_o);

  a_edge_clears_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
    tgl_edge |=> !dead_o);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind km_phy_clk_mon km_phy_clk_mon_chk u_km_phy_clk_mon_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .tgl_edge(tgl_edge),
    .dead_o  (dead_o)
);
