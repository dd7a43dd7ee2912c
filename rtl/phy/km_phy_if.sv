// PHY interface of one channel: PHY-clock resets and clock monitors around the transmit half
// (km_phy_if_tx) and the receive half (km_phy_if_rx).
module km_phy_if
  import km_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int CH = 0  // channel index for instance naming; the adapters do not depend on it
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    input logic rst_async_n,  // raw reset for the PHY-clock synchronizers
    input km_rate_e host_phy_rate_i,
    input logic host_phy_transition_i,  // TRANSITION after a swap: the old receive adapter stays
    // transmit, core side
    input logic txm_phy_vld_i,
    output logic phy_txm_rdy_o,
    input km_xgmii_t txm_phy_xgmii_i,
    input km_rate_e txm_phy_rate_i,
    output logic [FIFO_FILL_W-1:0] phy_sch_fill_o,
    input logic [NUM_ADAPTER-1:0][LAUNCH_W-1:0] sch_phy_launch_gray_i,
    // receive, core side
    output logic phy_rxm_vld_o,
    output km_xgmii_t phy_rxm_xgmii_o,
    output km_rate_e phy_rxm_rate_o,
    output logic phy_rxm_sfd_o,
    output km_port_evt_t phy_sta_evt_o,
    // XGMII
    input logic xgmii_tx_clk_i,
    output logic [63:0] xgmii_txd_o,
    output logic [7:0] xgmii_txc_o,
    input logic xgmii_rx_clk_i,
    input logic [63:0] xgmii_rxd_i,
    input logic [7:0] xgmii_rxc_i,
    // GMII
    input logic gmii_tx_clk_i,
    output logic [7:0] gmii_txd_o,
    output logic gmii_tx_en_o,
    output logic gmii_tx_er_o,
    input logic gmii_rx_clk_i,
    input logic [7:0] gmii_rxd_i,
    input logic gmii_rx_dv_i,
    input logic gmii_rx_er_i,
    // MII
    input logic mii_tx_clk_i,
    output logic [3:0] mii_txd_o,
    output logic mii_tx_en_o,
    output logic mii_tx_er_o,
    input logic mii_rx_clk_i,
    input logic [3:0] mii_rxd_i,
    input logic mii_rx_dv_i,
    input logic mii_rx_er_i
);

  localparam int ADP_XGMII = int'(KM_RATE_10G);
  localparam int ADP_GMII = int'(KM_RATE_1G);
  localparam int ADP_MII = int'(KM_RATE_100M);

  // ---------------------------------------------------------------- PHY-clock resets
  logic xgmii_tx_rst_n;
  logic xgmii_rx_rst_n;
  logic gmii_tx_rst_n;
  logic gmii_rx_rst_n;
  logic mii_tx_rst_n;
  logic mii_rx_rst_n;

  km_rst_sync u_xgmii_tx_rst (
      .clk        (xgmii_tx_clk_i),
      .rst_async_n(rst_async_n),
      .rst_sync_n (xgmii_tx_rst_n)
  );

  km_rst_sync u_xgmii_rx_rst (
      .clk        (xgmii_rx_clk_i),
      .rst_async_n(rst_async_n),
      .rst_sync_n (xgmii_rx_rst_n)
  );

  km_rst_sync u_gmii_tx_rst (
      .clk        (gmii_tx_clk_i),
      .rst_async_n(rst_async_n),
      .rst_sync_n (gmii_tx_rst_n)
  );

  km_rst_sync u_gmii_rx_rst (
      .clk        (gmii_rx_clk_i),
      .rst_async_n(rst_async_n),
      .rst_sync_n (gmii_rx_rst_n)
  );

  km_rst_sync u_mii_tx_rst (
      .clk        (mii_tx_clk_i),
      .rst_async_n(rst_async_n),
      .rst_sync_n (mii_tx_rst_n)
  );

  km_rst_sync u_mii_rx_rst (
      .clk        (mii_rx_clk_i),
      .rst_async_n(rst_async_n),
      .rst_sync_n (mii_rx_rst_n)
  );

  // ---------------------------------------------------------------- stopped PHY clocks
  logic [NUM_ADAPTER-1:0] tx_dead;
  logic [NUM_ADAPTER-1:0] rx_dead;

  km_phy_clk_mon u_xgmii_tx_mon (
      .phy_clk  (xgmii_tx_clk_i),
      .phy_rst_n(xgmii_tx_rst_n),
      .clk      (clk),
      .rst_n    (rst_n),
      .dead_o   (tx_dead[ADP_XGMII])
  );

  km_phy_clk_mon u_gmii_tx_mon (
      .phy_clk  (gmii_tx_clk_i),
      .phy_rst_n(gmii_tx_rst_n),
      .clk      (clk),
      .rst_n    (rst_n),
      .dead_o   (tx_dead[ADP_GMII])
  );

  km_phy_clk_mon u_mii_tx_mon (
      .phy_clk  (mii_tx_clk_i),
      .phy_rst_n(mii_tx_rst_n),
      .clk      (clk),
      .rst_n    (rst_n),
      .dead_o   (tx_dead[ADP_MII])
  );

  km_phy_clk_mon u_xgmii_rx_mon (
      .phy_clk  (xgmii_rx_clk_i),
      .phy_rst_n(xgmii_rx_rst_n),
      .clk      (clk),
      .rst_n    (rst_n),
      .dead_o   (rx_dead[ADP_XGMII])
  );

  km_phy_clk_mon u_gmii_rx_mon (
      .phy_clk  (gmii_rx_clk_i),
      .phy_rst_n(gmii_rx_rst_n),
      .clk      (clk),
      .rst_n    (rst_n),
      .dead_o   (rx_dead[ADP_GMII])
  );

  km_phy_clk_mon u_mii_rx_mon (
      .phy_clk  (mii_rx_clk_i),
      .phy_rst_n(mii_rx_rst_n),
      .clk      (clk),
      .rst_n    (rst_n),
      .dead_o   (rx_dead[ADP_MII])
  );

  // ---------------------------------------------------------------- transmit and receive
  logic underrun;
  logic phy_dead;
  logic sfd_drop;
  logic adapter_drop;

  km_phy_if_tx u_tx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tx_dead_i            (tx_dead),
      .txm_phy_vld_i        (txm_phy_vld_i),
      .phy_txm_rdy_o        (phy_txm_rdy_o),
      .txm_phy_xgmii_i      (txm_phy_xgmii_i),
      .txm_phy_rate_i       (txm_phy_rate_i),
      .phy_sch_fill_o       (phy_sch_fill_o),
      .sch_phy_launch_gray_i(sch_phy_launch_gray_i),
      .underrun_o           (underrun),
      .phy_dead_o           (phy_dead),
      .xgmii_tx_clk_i       (xgmii_tx_clk_i),
      .xgmii_tx_rst_n       (xgmii_tx_rst_n),
      .xgmii_txd_o          (xgmii_txd_o),
      .xgmii_txc_o          (xgmii_txc_o),
      .gmii_tx_clk_i        (gmii_tx_clk_i),
      .gmii_tx_rst_n        (gmii_tx_rst_n),
      .gmii_txd_o           (gmii_txd_o),
      .gmii_tx_en_o         (gmii_tx_en_o),
      .gmii_tx_er_o         (gmii_tx_er_o),
      .mii_tx_clk_i         (mii_tx_clk_i),
      .mii_tx_rst_n         (mii_tx_rst_n),
      .mii_txd_o            (mii_txd_o),
      .mii_tx_en_o          (mii_tx_en_o),
      .mii_tx_er_o          (mii_tx_er_o)
  );

  km_phy_if_rx u_rx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rx_dead_i            (rx_dead),
      .host_phy_rate_i      (host_phy_rate_i),
      .host_phy_transition_i(host_phy_transition_i),
      .phy_rxm_vld_o        (phy_rxm_vld_o),
      .phy_rxm_xgmii_o      (phy_rxm_xgmii_o),
      .phy_rxm_rate_o       (phy_rxm_rate_o),
      .phy_rxm_sfd_o        (phy_rxm_sfd_o),
      .sfd_drop_o           (sfd_drop),
      .adapter_drop_o       (adapter_drop),
      .xgmii_rx_clk_i       (xgmii_rx_clk_i),
      .xgmii_rx_rst_n       (xgmii_rx_rst_n),
      .xgmii_rxd_i          (xgmii_rxd_i),
      .xgmii_rxc_i          (xgmii_rxc_i),
      .gmii_rx_clk_i        (gmii_rx_clk_i),
      .gmii_rx_rst_n        (gmii_rx_rst_n),
      .gmii_rxd_i           (gmii_rxd_i),
      .gmii_rx_dv_i         (gmii_rx_dv_i),
      .gmii_rx_er_i         (gmii_rx_er_i),
      .mii_rx_clk_i         (mii_rx_clk_i),
      .mii_rx_rst_n         (mii_rx_rst_n),
      .mii_rxd_i            (mii_rxd_i),
      .mii_rx_dv_i          (mii_rx_dv_i),
      .mii_rx_er_i          (mii_rx_er_i)
  );

  always_comb begin
    phy_sta_evt_o              = '0;
    phy_sta_evt_o.underrun     = underrun;
    phy_sta_evt_o.phy_dead     = phy_dead;
    phy_sta_evt_o.sfd_drop     = sfd_drop;
    phy_sta_evt_o.adapter_drop = adapter_drop;
  end

endmodule
