// Assertions for km_phy_rx_gearbox: the collector's entries alternate START, bytes, END, and a
// held output word stays.
module km_phy_rx_gearbox_chk
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             in_vld_i,
    input km_phy_rxb_kind_e in_kind,
    input logic             in_frame_q,
    input logic             out_vld_o,
    input logic             out_hold_i,
    input km_xgmii_t        out_word_o
);

  // disable iff samples the reset as a level; it is no synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_start_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_vld_i && in_kind == KM_RXB_START |-> !in_frame_q);

  a_bytes_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_vld_i && in_kind != KM_RXB_START |-> in_frame_q);

  a_hold_keeps_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_vld_o && out_hold_i |=> out_vld_o && $stable(out_word_o));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind km_phy_rx_gearbox km_phy_rx_gearbox_chk u_km_phy_rx_gearbox_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_vld_i  (in_vld_i && in_rdy_o),
    .in_kind   (in_byte_i.kind),
    .in_frame_q(in_frame_q),
    .out_vld_o (out_vld_o),
    .out_hold_i(out_hold_i),
    .out_word_o(out_word_o)
);
