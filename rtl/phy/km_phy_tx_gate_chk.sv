// Assertions for km_phy_tx_gate: nothing new reaches a stopped or flushing adapter, the MAC is
// never stalled by one, the flush handshake completes before words pass, one skip step a cycle.
module km_phy_tx_gate_chk
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] state_q,
    input logic                dead_i,
    input logic                in_vld_i,
    input logic                in_rdy_o,
    input logic                out_vld_o,
    input logic                kept_vld_q,
    input logic                flush_ack_sync,
    input logic [LAUNCH_W-1:0] skip_gray_q
);

  localparam logic [1:0] LIVE = 2'd0;
  localparam logic [1:0] DEAD = 2'd1;

  // disable iff samples the reset as a level; it is no synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  // only the word the FIFO had not taken at the stop reaches a stopped adapter
  a_no_word_unless_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q != LIVE |-> out_vld_o == kept_vld_q);

  a_no_new_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q != LIVE && !kept_vld_q |=> !kept_vld_q);

  a_dead_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == DEAD |-> in_rdy_o);

  // the PHY side has left its flush before the first word passes
  a_live_after_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == LIVE && $past(state_q) != LIVE |-> !$past(flush_ack_sync));

  a_live_not_dead_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == LIVE && dead_i && in_vld_i |=> state_q == DEAD);

  a_skip_gray_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(skip_gray_q ^ $past(skip_gray_q)) <= 1);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind km_phy_tx_gate km_phy_tx_gate_chk u_km_phy_tx_gate_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state_q       (state_q),
    .dead_i        (dead_i),
    .in_vld_i      (in_vld_i),
    .in_rdy_o      (in_rdy_o),
    .out_vld_o     (out_vld_o),
    .kept_vld_q    (kept_vld_q),
    .flush_ack_sync(flush_ack_sync),
    .skip_gray_q   (skip_gray_q)
);
