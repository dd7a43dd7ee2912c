// Assertions for km_phy_if: transmit handshake and rate tag, launch Gray inputs, fill bound,
// receive FIFOs never written when full, one SFD pulse per delivered frame start.
module km_phy_if_chk
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      txm_phy_vld_i,
    input logic                                      phy_txm_rdy_o,
    input km_xgmii_t                                 txm_phy_xgmii_i,
    input km_rate_e                                  txm_phy_rate_i,
    input logic      [FIFO_FILL_W-1:0]               phy_sch_fill_o,
    input logic      [NUM_ADAPTER-1:0][LAUNCH_W-1:0] sch_phy_launch_gray_i,
    input logic                                      phy_rxm_vld_o,
    input logic      [            7:0]               rx_c,
    input logic      [           63:0]               rx_d,
    input km_rate_e                                  phy_rxm_rate_o,
    input logic                                      phy_rxm_sfd_o,
    input logic                                      xgmii_rx_clk_i,
    input logic                                      xgmii_rx_rst_n,
    input logic                                      xgmii_rx_wvalid,
    input logic                                      xgmii_rx_wready,
    input logic                                      gmii_rx_clk_i,
    input logic                                      gmii_rx_rst_n,
    input logic                                      gmii_rx_wvalid,
    input logic                                      gmii_rx_wready,
    input logic                                      mii_rx_clk_i,
    input logic                                      mii_rx_rst_n,
    input logic                                      mii_rx_wvalid,
    input logic                                      mii_rx_wready
);

  localparam int FILL_BOUND = 1 << TX_XGMII_FIFO_LOG2;
  localparam int BAL_W = 4;
  localparam int BAL_MAX = 2;  // a pulse and its start word are a few cycles apart

  logic                                              tx_in_frame_q;
  km_rate_e                                          tx_frame_rate_q;
  logic                                              tx_accept;

  logic     [$bits(km_xgmii_t)+$bits(km_rate_e)-1:0] tx_offer;

  assign tx_accept = txm_phy_vld_i && phy_txm_rdy_o;
  assign tx_offer  = {txm_phy_xgmii_i, txm_phy_rate_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_in_frame_q   <= 1'b0;
      tx_frame_rate_q <= KM_RATE_10G;
    end else if (tx_accept) begin
      if (km_phy_has_start(txm_phy_xgmii_i.c, txm_phy_xgmii_i.d)) begin
        tx_in_frame_q   <= 1'b1;
        tx_frame_rate_q <= txm_phy_rate_i;
      end else if (km_phy_has_term(txm_phy_xgmii_i.c, txm_phy_xgmii_i.d)) begin
        tx_in_frame_q <= 1'b0;
      end
    end
  end

  // SFD pulses minus delivered start words
  logic signed [BAL_W-1:0] sfd_bal_q;
  logic                    rx_start;

  assign rx_start = phy_rxm_vld_o && km_phy_has_start(rx_c, rx_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_bal_q <= '0;
    end else begin
      sfd_bal_q <= sfd_bal_q + BAL_W'(phy_rxm_sfd_o) - BAL_W'(rx_start);
    end
  end

  // disable iff samples the reset as a level; it is no synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    txm_phy_vld_i && !phy_txm_rdy_o |=> txm_phy_vld_i && $stable(tx_offer));

  a_tx_rate_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    txm_phy_vld_i |-> txm_phy_rate_i inside {KM_RATE_10G, KM_RATE_1G, KM_RATE_100M});

  a_tx_rate_stable_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    txm_phy_vld_i && tx_in_frame_q |-> txm_phy_rate_i == tx_frame_rate_q);

  // a held frame starts with /S/ on lane 0 (at 10G also lane 4), and only its first word
  // carries hold
  a_tx_hold_on_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    txm_phy_vld_i && txm_phy_xgmii_i.hold |-> (txm_phy_xgmii_i.c[0]
                                              && txm_phy_xgmii_i.d[7:0] == XGMII_START)
                                              || (txm_phy_rate_i == KM_RATE_10G
                                              && txm_phy_xgmii_i.c[4]
                                              && txm_phy_xgmii_i.d[39:32] == XGMII_START));

  a_tx_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(phy_sch_fill_o) <= FILL_BOUND);

  for (genvar a = 0; a < NUM_ADAPTER; a++) begin : g_launch
    a_launch_gray_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      $countones(sch_phy_launch_gray_i[a] ^ $past(sch_phy_launch_gray_i[a])) <= 1);
  end

  // ---------------------------------------------------------------- receive
  a_xgmii_rx_no_overflow :
  assert property (@(posedge xgmii_rx_clk_i) disable iff (!xgmii_rx_rst_n)
    xgmii_rx_wvalid |-> xgmii_rx_wready);

  a_gmii_rx_no_overflow :
  assert property (@(posedge gmii_rx_clk_i) disable iff (!gmii_rx_rst_n)
    gmii_rx_wvalid |-> gmii_rx_wready);

  a_mii_rx_no_overflow :
  assert property (@(posedge mii_rx_clk_i) disable iff (!mii_rx_rst_n)
    mii_rx_wvalid |-> mii_rx_wready);

  a_sfd_per_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfd_bal_q <= BAL_W'(BAL_MAX) && sfd_bal_q >= -BAL_W'(BAL_MAX));

  // every frame of the old adapter got its pulse before a frame of another one starts (the new
  // frame's own pulse may already be out)
  a_sfd_balanced_at_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_start && phy_rxm_rate_o != $past(phy_rxm_rate_o) |-> sfd_bal_q inside {'0, BAL_W'(1)});
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind km_phy_if km_phy_if_chk u_km_phy_if_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .txm_phy_vld_i        (txm_phy_vld_i),
    .phy_txm_rdy_o        (phy_txm_rdy_o),
    .txm_phy_xgmii_i      (txm_phy_xgmii_i),
    .txm_phy_rate_i       (txm_phy_rate_i),
    .phy_sch_fill_o       (phy_sch_fill_o),
    .sch_phy_launch_gray_i(sch_phy_launch_gray_i),
    .phy_rxm_vld_o        (phy_rxm_vld_o),
    .rx_c                 (phy_rxm_xgmii_o.c),
    .rx_d                 (phy_rxm_xgmii_o.d),
    .phy_rxm_rate_o       (phy_rxm_rate_o),
    .phy_rxm_sfd_o        (phy_rxm_sfd_o),
    .xgmii_rx_clk_i       (xgmii_rx_clk_i),
    .xgmii_rx_rst_n       (xgmii_rx_rst_n),
    .xgmii_rx_wvalid      (u_rx.xgmii_rx_wvalid),
    .xgmii_rx_wready      (u_rx.xgmii_rx_wready),
    .gmii_rx_clk_i        (gmii_rx_clk_i),
    .gmii_rx_rst_n        (gmii_rx_rst_n),
    .gmii_rx_wvalid       (u_rx.gmii_rx_wvalid),
    .gmii_rx_wready       (u_rx.gmii_rx_wready),
    .mii_rx_clk_i         (mii_rx_clk_i),
    .mii_rx_rst_n         (mii_rx_rst_n),
    .mii_rx_wvalid        (u_rx.mii_rx_wvalid),
    .mii_rx_wready        (u_rx.mii_rx_wready)
);
