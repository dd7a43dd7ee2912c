// Assertions for the transmit adapters km_phy_xgmii_tx and km_phy_byte_tx: FIFO reads, launch
// hold, the launch count bounds and the flush.
module km_phy_tx_chk
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                fifo_rvalid_i,
    input logic                fifo_rready_o,
    input logic                head_hold,
    input logic [LAUNCH_W-1:0] launch_ahead,
    input logic                released,
    input logic                flush,
    input logic [         1:0] state_q
);

  localparam logic [1:0] FRAME = 2'd1;

  // disable iff samples the reset as a level; it is no synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_rready_o |-> fifo_rvalid_i);

  // a flush drops held words unsent, counting them as taken
  a_held_waits_for_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_rready_o && head_hold && !flush |-> released);

  a_launch_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'($signed(launch_ahead)) <= LAUNCH_AHEAD_MAX &&
    int'($signed(launch_ahead)) >= -LAUNCH_BEHIND_MAX);

  // a flush leaves no frame open on the line
  a_flush_ends_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush ##1 flush ##1 flush |-> state_q != FRAME);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind km_phy_xgmii_tx km_phy_tx_chk u_km_phy_tx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fifo_rvalid_i(fifo_rvalid_i),
    .fifo_rready_o(fifo_rready_o),
    .head_hold    (fifo_rdata_i.hold),
    .launch_ahead (launch_ahead),
    .released     (released),
    .flush        (flush),
    .state_q      (state_q)
);

bind km_phy_byte_tx km_phy_tx_chk u_km_phy_tx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fifo_rvalid_i(fifo_rvalid_i),
    .fifo_rready_o(fifo_rready_o),
    .head_hold    (fifo_rdata_i.hold),
    .launch_ahead (launch_ahead),
    .released     (released),
    .flush        (flush),
    .state_q      (state_q)
);
