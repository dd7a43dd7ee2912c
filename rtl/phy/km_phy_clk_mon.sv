// Stopped-clock monitor: a toggle in the PHY clock, watched from clk_core; dead after
// CLK_DEAD_CYCLES core cycles without a toggle edge.
module km_phy_clk_mon
  import km_phy_pkg::*;
(
    input  logic phy_clk,
    input  logic phy_rst_n,
    input  logic clk,
    input  logic rst_n,
    output logic dead_o
);

  localparam int QUIET_W = $clog2(CLK_DEAD_CYCLES + 1);
  localparam logic [QUIET_W-1:0] QUIET_MAX = QUIET_W'(CLK_DEAD_CYCLES);

  logic               phy_tgl_q;
  logic               tgl_sync;
  logic               tgl_prev_q;
  logic               tgl_edge;
  logic [QUIET_W-1:0] quiet_q;

  // flips on every PHY edge: one change per PHY cycle, slower than clk_core
  always_ff @(posedge phy_clk or negedge phy_rst_n) begin
    if (!phy_rst_n) begin
      phy_tgl_q <= 1'b0;
    end else begin
      phy_tgl_q <= ~phy_tgl_q;
    end
  end

  km_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (phy_tgl_q),
      .q    (tgl_sync)
  );

  assign tgl_edge = tgl_sync ^ tgl_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgl_prev_q <= 1'b0;
      quiet_q    <= '0;
    end else begin
      tgl_prev_q <= tgl_sync;
      if (tgl_edge) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_MAX) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  assign dead_o = (quiet_q == QUIET_MAX);

endmodule
