// Receive half of the PHY interface: the XGMII, GMII and MII collectors and FIFOs, gearboxes,
// the rate mux with the SFD pulses, and the SFD and adapter drop events.
module km_phy_if_rx
  import km_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_ADAPTER-1:0] rx_dead_i,  // adapter's PHY clock stopped
    input km_rate_e host_phy_rate_i,
    input logic host_phy_transition_i,
    // core side
    output logic phy_rxm_vld_o,
    output km_xgmii_t phy_rxm_xgmii_o,
    output km_rate_e phy_rxm_rate_o,
    output logic phy_rxm_sfd_o,
    output logic sfd_drop_o,  // one per GMII/MII frame dropped before its SFD, open adapter
    output logic adapter_drop_o,  // one per frame start the mux drops
    // PHY clocks and their resets
    input logic xgmii_rx_clk_i,
    input logic xgmii_rx_rst_n,
    input logic [63:0] xgmii_rxd_i,
    input logic [7:0] xgmii_rxc_i,
    input logic gmii_rx_clk_i,
    input logic gmii_rx_rst_n,
    input logic [7:0] gmii_rxd_i,
    input logic gmii_rx_dv_i,
    input logic gmii_rx_er_i,
    input logic mii_rx_clk_i,
    input logic mii_rx_rst_n,
    input logic [3:0] mii_rxd_i,
    input logic mii_rx_dv_i,
    input logic mii_rx_er_i
);

  import km_phy_pkg::*;

  localparam int ADP_XGMII = int'(KM_RATE_10G);
  localparam int ADP_GMII = int'(KM_RATE_1G);
  localparam int ADP_MII = int'(KM_RATE_100M);
  localparam int RX_XGMII_CNT_W = RX_XGMII_FIFO_LOG2 + 1;
  localparam int RX_BYTE_CNT_W = RX_BYTE_FIFO_LOG2 + 1;
  localparam int EVT_PEND_W = 3;

  logic [NUM_ADAPTER-1:0] rx_dead;
  assign rx_dead = rx_dead_i;

  // ---------------------------------------------------------------- receive: XGMII
  logic [   NUM_ADAPTER-1:0] rx_hold;  // the mux keeps a start word waiting its turn
  logic                      xgmii_rx_wvalid;
  logic                      xgmii_rx_wready;
  logic [       XGMII_W-1:0] xgmii_rx_wdata;
  // receive FIFOs are drained every core cycle: fills are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RX_XGMII_CNT_W-1:0] xgmii_rx_wfill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      xgmii_rx_rvalid;
  logic [       XGMII_W-1:0] xgmii_rx_rdata;
  logic [RX_XGMII_CNT_W-1:0] xgmii_rx_rfill;
  logic [   NUM_ADAPTER-1:0] sfd_tgl;
  logic [   NUM_ADAPTER-1:0] sfd_drop_tgl;  // GMII, MII; XGMII carries every word to the MAC

  km_phy_xgmii_rx u_xgmii_rx (
      .clk          (xgmii_rx_clk_i),
      .rst_n        (xgmii_rx_rst_n),
      .rxd_i        (xgmii_rxd_i),
      .rxc_i        (xgmii_rxc_i),
      .fifo_wvalid_o(xgmii_rx_wvalid),
      .fifo_wdata_o (xgmii_rx_wdata),
      .sfd_tgl_o    (sfd_tgl[ADP_XGMII])
  );

  // the core reads a word every cycle, far above 156.25 MHz; a start word waits only while the
  // fill stays under RX_WAIT_FILL_MAX, so no word is ever dropped
  km_async_fifo #(
      .WIDTH     (XGMII_W),
      .DEPTH_LOG2(RX_XGMII_FIFO_LOG2)
  ) u_xgmii_rx_fifo (
      .wclk  (xgmii_rx_clk_i),
      .wrst_n(xgmii_rx_rst_n),
      .wvalid(xgmii_rx_wvalid),
      .wready(xgmii_rx_wready),
      .wdata (xgmii_rx_wdata),
      .wfill (xgmii_rx_wfill),
      .rclk  (clk),
      .rrst_n(rst_n),
      .rvalid(xgmii_rx_rvalid),
      .rready(!rx_hold[ADP_XGMII]),
      .rdata (xgmii_rx_rdata),
      .rfill (xgmii_rx_rfill)
  );

  // ---------------------------------------------------------------- receive: GMII
  logic                                gmii_rx_wvalid;
  logic                                gmii_rx_wready;
  km_phy_rx_byte_t                     gmii_rx_wdata;
  // receive FIFOs are drained every core cycle: fills are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [RX_BYTE_CNT_W-1:0] gmii_rx_wfill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                gmii_rx_rvalid;
  km_phy_rx_byte_t                     gmii_rx_rdata;
  logic            [RX_BYTE_CNT_W-1:0] gmii_rx_rfill;
  logic                                gmii_rx_rready;

  km_phy_gmii_rx u_gmii_rx (
      .clk           (gmii_rx_clk_i),
      .rst_n         (gmii_rx_rst_n),
      .rxd_i         (gmii_rxd_i),
      .rx_dv_i       (gmii_rx_dv_i),
      .rx_er_i       (gmii_rx_er_i),
      .fifo_wvalid_o (gmii_rx_wvalid),
      .fifo_wdata_o  (gmii_rx_wdata),
      .sfd_tgl_o     (sfd_tgl[ADP_GMII]),
      .sfd_drop_tgl_o(sfd_drop_tgl[ADP_GMII])
  );

  km_async_fifo #(
      .WIDTH     (RX_BYTE_W),
      .DEPTH_LOG2(RX_BYTE_FIFO_LOG2)
  ) u_gmii_rx_fifo (
      .wclk  (gmii_rx_clk_i),
      .wrst_n(gmii_rx_rst_n),
      .wvalid(gmii_rx_wvalid),
      .wready(gmii_rx_wready),
      .wdata (gmii_rx_wdata),
      .wfill (gmii_rx_wfill),
      .rclk  (clk),
      .rrst_n(rst_n),
      .rvalid(gmii_rx_rvalid),
      .rready(gmii_rx_rready),
      .rdata (gmii_rx_rdata),
      .rfill (gmii_rx_rfill)
  );

  // ---------------------------------------------------------------- receive: MII
  logic                                mii_rx_wvalid;
  logic                                mii_rx_wready;
  km_phy_rx_byte_t                     mii_rx_wdata;
  // receive FIFOs are drained every core cycle: fills are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [RX_BYTE_CNT_W-1:0] mii_rx_wfill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                mii_rx_rvalid;
  km_phy_rx_byte_t                     mii_rx_rdata;
  logic            [RX_BYTE_CNT_W-1:0] mii_rx_rfill;
  logic                                mii_rx_rready;

  km_phy_mii_rx u_mii_rx (
      .clk           (mii_rx_clk_i),
      .rst_n         (mii_rx_rst_n),
      .rxd_i         (mii_rxd_i),
      .rx_dv_i       (mii_rx_dv_i),
      .rx_er_i       (mii_rx_er_i),
      .fifo_wvalid_o (mii_rx_wvalid),
      .fifo_wdata_o  (mii_rx_wdata),
      .sfd_tgl_o     (sfd_tgl[ADP_MII]),
      .sfd_drop_tgl_o(sfd_drop_tgl[ADP_MII])
  );

  km_async_fifo #(
      .WIDTH     (RX_BYTE_W),
      .DEPTH_LOG2(RX_BYTE_FIFO_LOG2)
  ) u_mii_rx_fifo (
      .wclk  (mii_rx_clk_i),
      .wrst_n(mii_rx_rst_n),
      .wvalid(mii_rx_wvalid),
      .wready(mii_rx_wready),
      .wdata (mii_rx_wdata),
      .wfill (mii_rx_wfill),
      .rclk  (clk),
      .rrst_n(rst_n),
      .rvalid(mii_rx_rvalid),
      .rready(mii_rx_rready),
      .rdata (mii_rx_rdata),
      .rfill (mii_rx_rfill)
  );

  // ---------------------------------------------------------------- receive: gearboxes, mux
  logic      [NUM_ADAPTER-1:0] rx_vld;
  km_xgmii_t [NUM_ADAPTER-1:0] rx_word;
  logic      [NUM_ADAPTER-1:0] sfd_tgl_sync;

  km_phy_rx_gearbox u_gmii_rx_gearbox (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_vld_i  (gmii_rx_rvalid),
      .in_rdy_o  (gmii_rx_rready),
      .in_byte_i (gmii_rx_rdata),
      .out_vld_o (rx_vld[ADP_GMII]),
      .out_hold_i(rx_hold[ADP_GMII]),
      .out_word_o(rx_word[ADP_GMII])
  );

  km_phy_rx_gearbox u_mii_rx_gearbox (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_vld_i  (mii_rx_rvalid),
      .in_rdy_o  (mii_rx_rready),
      .in_byte_i (mii_rx_rdata),
      .out_vld_o (rx_vld[ADP_MII]),
      .out_hold_i(rx_hold[ADP_MII]),
      .out_word_o(rx_word[ADP_MII])
  );

  assign rx_vld[ADP_XGMII]       = xgmii_rx_rvalid;
  assign rx_word[ADP_XGMII].hold = 1'b0;
  assign rx_word[ADP_XGMII].c    = xgmii_rx_rdata[XGMII_W-1-:LANES];
  assign rx_word[ADP_XGMII].d    = xgmii_rx_rdata[8*LANES-1:0];

  for (genvar a = 0; a < NUM_ADAPTER; a++) begin : g_sfd_sync
    km_sync_2ff #(
        .WIDTH    (1),
        .RESET_VAL(1'b0)
    ) u_sync (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (sfd_tgl[a]),
        .q    (sfd_tgl_sync[a])
    );
  end

  logic [NUM_ADAPTER-1:0] rx_wait_full;
  logic [NUM_ADAPTER-1:0] rx_open;
  logic [NUM_ADAPTER-1:0] rx_mux_drop;

  assign rx_wait_full[ADP_XGMII] = int'(xgmii_rx_rfill) >= RX_WAIT_FILL_MAX;
  assign rx_wait_full[ADP_GMII]  = int'(gmii_rx_rfill) >= RX_WAIT_FILL_MAX;
  assign rx_wait_full[ADP_MII]   = int'(mii_rx_rfill) >= RX_WAIT_FILL_MAX;

  km_phy_rx_mux u_rx_mux (
      .clk         (clk),
      .rst_n       (rst_n),
      .rate_i      (host_phy_rate_i),
      .transition_i(host_phy_transition_i),
      .vld_i       (rx_vld),
      .hold_o      (rx_hold),
      .word_i      (rx_word),
      .sfd_tgl_i   (sfd_tgl_sync),
      .dead_i      (rx_dead),
      .wait_full_i (rx_wait_full),
      .vld_o       (phy_rxm_vld_o),
      .word_o      (phy_rxm_xgmii_o),
      .rate_o      (phy_rxm_rate_o),
      .sfd_o       (phy_rxm_sfd_o),
      .open_o      (rx_open),
      .drop_o      (rx_mux_drop)
  );

  // ---------------------------------------------------------------- receive: drop events
  // SFD drops cross as toggles; they count on an open adapter only, like its frames
  logic [NUM_ADAPTER-1:0] sfd_drop_sync;
  logic [NUM_ADAPTER-1:0] sfd_drop_prev_q;
  logic [NUM_ADAPTER-1:0] sfd_drop_edge;
  logic [ EVT_PEND_W-1:0] sfd_pend_q;
  logic [ EVT_PEND_W-1:0] sfd_pend_nxt;
  logic [ EVT_PEND_W-1:0] adp_pend_q;
  logic [ EVT_PEND_W-1:0] adp_pend_nxt;

  assign sfd_drop_tgl[ADP_XGMII] = 1'b0;

  for (genvar a = 0; a < NUM_ADAPTER; a++) begin : g_sfd_drop_sync
    km_sync_2ff #(
        .WIDTH    (1),
        .RESET_VAL(1'b0)
    ) u_sync (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (sfd_drop_tgl[a]),
        .q    (sfd_drop_sync[a])
    );
  end

  assign sfd_drop_edge = (sfd_drop_sync ^ sfd_drop_prev_q) & rx_open;

  always_comb begin
    sfd_pend_nxt = sfd_pend_q - EVT_PEND_W'(sfd_pend_q != '0);
    adp_pend_nxt = adp_pend_q - EVT_PEND_W'(adp_pend_q != '0);
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      sfd_pend_nxt = sfd_pend_nxt + EVT_PEND_W'(sfd_drop_edge[a]);
      adp_pend_nxt = adp_pend_nxt + EVT_PEND_W'(rx_mux_drop[a]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_drop_prev_q <= '0;
      sfd_pend_q      <= '0;
      adp_pend_q      <= '0;
    end else begin
      sfd_drop_prev_q <= sfd_drop_sync;
      sfd_pend_q      <= sfd_pend_nxt;
      adp_pend_q      <= adp_pend_nxt;
    end
  end

  assign sfd_drop_o     = sfd_pend_q != '0;
  assign adapter_drop_o = adp_pend_q != '0;
endmodule
