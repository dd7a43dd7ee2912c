// Transmit half of the PHY interface: rate routing, the gate, gearbox and FIFO of each adapter,
// launch hold in the adapters, fill, and the underrun and dead-clock drop events.
module km_phy_if_tx
  import km_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_ADAPTER-1:0] tx_dead_i,  // adapter's PHY clock stopped
    // core side
    input logic txm_phy_vld_i,
    output logic phy_txm_rdy_o,
    input km_xgmii_t txm_phy_xgmii_i,
    input km_rate_e txm_phy_rate_i,
    output logic [FIFO_FILL_W-1:0] phy_sch_fill_o,
    input logic [NUM_ADAPTER-1:0][LAUNCH_W-1:0] sch_phy_launch_gray_i,
    output logic underrun_o,  // one per underrun
    output logic phy_dead_o,  // one per frame dropped or cut at a stopped clock
    // PHY clocks and their resets
    input logic xgmii_tx_clk_i,
    input logic xgmii_tx_rst_n,
    output logic [63:0] xgmii_txd_o,
    output logic [7:0] xgmii_txc_o,
    input logic gmii_tx_clk_i,
    input logic gmii_tx_rst_n,
    output logic [7:0] gmii_txd_o,
    output logic gmii_tx_en_o,
    output logic gmii_tx_er_o,
    input logic mii_tx_clk_i,
    input logic mii_tx_rst_n,
    output logic [3:0] mii_txd_o,
    output logic mii_tx_en_o,
    output logic mii_tx_er_o
);

  import km_phy_pkg::*;

  localparam int ADP_XGMII = int'(KM_RATE_10G);
  localparam int ADP_GMII = int'(KM_RATE_1G);
  localparam int ADP_MII = int'(KM_RATE_100M);
  localparam int TX_XGMII_CNT_W = TX_XGMII_FIFO_LOG2 + 1;
  localparam int TX_BYTE_CNT_W = TX_BYTE_FIFO_LOG2 + 1;
  // bytes held on a GMII/MII transmit path: gearbox plus FIFO
  localparam int TX_BYTES_W = $clog2(LANES + (1 << TX_BYTE_FIFO_LOG2) + 1);
  localparam int EVT_PEND_W = 3;

  logic [NUM_ADAPTER-1:0] tx_dead;
  assign tx_dead = tx_dead_i;

  // ---------------------------------------------------------------- transmit: rate routing
  // Each word goes to the adapter of its rate tag; an adapter left behind drains its own FIFO.
  // A stopped adapter's gate drops its frames and flushes it when the clock returns.
  logic                                 tx_to_xgmii;
  logic                                 tx_to_gmii;
  logic                                 tx_to_mii;
  logic                                 xgmii_gate_in_vld;
  logic                                 gmii_gate_in_vld;
  logic                                 mii_gate_in_vld;
  logic                                 xgmii_gate_in_rdy;
  logic                                 gmii_gate_in_rdy;
  logic                                 mii_gate_in_rdy;
  logic                                 xgmii_tx_wvalid;
  logic                                 gmii_gbx_in_vld;
  logic                                 mii_gbx_in_vld;
  logic                                 xgmii_tx_wready;
  logic                                 gmii_gbx_in_rdy;
  logic                                 mii_gbx_in_rdy;
  logic [NUM_ADAPTER-1:0]               tx_flush_req_n;
  logic [NUM_ADAPTER-1:0]               tx_flush_ack;
  logic [NUM_ADAPTER-1:0][LAUNCH_W-1:0] tx_skip_gray;
  logic [NUM_ADAPTER-1:0]               gate_drop;

  assign tx_to_xgmii = (txm_phy_rate_i == KM_RATE_10G);
  assign tx_to_gmii = (txm_phy_rate_i == KM_RATE_1G);
  assign tx_to_mii = (txm_phy_rate_i == KM_RATE_100M);
  assign xgmii_gate_in_vld = txm_phy_vld_i && tx_to_xgmii;
  assign gmii_gate_in_vld = txm_phy_vld_i && tx_to_gmii;
  assign mii_gate_in_vld = txm_phy_vld_i && tx_to_mii;

  always_comb begin
    unique case (txm_phy_rate_i)
      KM_RATE_10G:  phy_txm_rdy_o = xgmii_gate_in_rdy;
      KM_RATE_1G:   phy_txm_rdy_o = gmii_gate_in_rdy;
      KM_RATE_100M: phy_txm_rdy_o = mii_gate_in_rdy;
      default:      phy_txm_rdy_o = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------- transmit: XGMII
  logic      [TX_XGMII_CNT_W-1:0] xgmii_tx_wfill;
  logic                           xgmii_tx_rvalid;
  logic                           xgmii_tx_rready;
  km_xgmii_t                      xgmii_tx_rdata;
  // the PHY side needs only rvalid
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [TX_XGMII_CNT_W-1:0] xgmii_tx_rfill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [   NUM_ADAPTER-1:0] underrun_tgl;

  km_xgmii_t                      xgmii_tx_wdata;

  km_phy_tx_gate u_xgmii_tx_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .dead_i       (tx_dead[ADP_XGMII]),
      .in_vld_i     (xgmii_gate_in_vld),
      .in_rdy_o     (xgmii_gate_in_rdy),
      .in_word_i    (txm_phy_xgmii_i),
      .out_vld_o    (xgmii_tx_wvalid),
      .out_rdy_i    (xgmii_tx_wready),
      .fifo_empty_i (xgmii_tx_wfill == '0),
      .out_word_o   (xgmii_tx_wdata),
      .flush_req_n_o(tx_flush_req_n[ADP_XGMII]),
      .flush_ack_i  (tx_flush_ack[ADP_XGMII]),
      .skip_gray_o  (tx_skip_gray[ADP_XGMII]),
      .drop_o       (gate_drop[ADP_XGMII])
  );

  km_async_fifo #(
      .WIDTH     ($bits(km_xgmii_t)),
      .DEPTH_LOG2(TX_XGMII_FIFO_LOG2)
  ) u_xgmii_tx_fifo (
      .wclk  (clk),
      .wrst_n(rst_n),
      .wvalid(xgmii_tx_wvalid),
      .wready(xgmii_tx_wready),
      .wdata (xgmii_tx_wdata),
      .wfill (xgmii_tx_wfill),
      .rclk  (xgmii_tx_clk_i),
      .rrst_n(xgmii_tx_rst_n),
      .rvalid(xgmii_tx_rvalid),
      .rready(xgmii_tx_rready),
      .rdata (xgmii_tx_rdata),
      .rfill (xgmii_tx_rfill)
  );

  km_phy_xgmii_tx u_xgmii_tx (
      .clk           (xgmii_tx_clk_i),
      .rst_n         (xgmii_tx_rst_n),
      .fifo_rvalid_i (xgmii_tx_rvalid),
      .fifo_rready_o (xgmii_tx_rready),
      .fifo_rdata_i  (xgmii_tx_rdata),
      .launch_gray_i (sch_phy_launch_gray_i[ADP_XGMII]),
      .skip_gray_i   (tx_skip_gray[ADP_XGMII]),
      .flush_req_n_i (tx_flush_req_n[ADP_XGMII]),
      .flush_o       (tx_flush_ack[ADP_XGMII]),
      .underrun_tgl_o(underrun_tgl[ADP_XGMII]),
      .txd_o         (xgmii_txd_o),
      .txc_o         (xgmii_txc_o)
  );

  // ---------------------------------------------------------------- transmit: GMII
  logic                                gmii_gbx_out_vld;
  logic                                gmii_tx_wready;
  km_phy_tx_byte_t                     gmii_gbx_out_byte;
  logic            [   BYTE_CNT_W-1:0] gmii_gbx_bytes;
  logic            [TX_BYTE_CNT_W-1:0] gmii_tx_wfill;
  logic                                gmii_tx_rvalid;
  logic                                gmii_tx_rready;
  km_phy_tx_byte_t                     gmii_tx_rdata;
  // the PHY side needs only rvalid
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [TX_BYTE_CNT_W-1:0] gmii_tx_rfill;
  /* verilator lint_on UNUSEDSIGNAL */

  km_xgmii_t                           gmii_gbx_in_word;

  km_phy_tx_gate u_gmii_tx_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .dead_i       (tx_dead[ADP_GMII]),
      .in_vld_i     (gmii_gate_in_vld),
      .in_rdy_o     (gmii_gate_in_rdy),
      .in_word_i    (txm_phy_xgmii_i),
      .out_vld_o    (gmii_gbx_in_vld),
      .out_rdy_i    (gmii_gbx_in_rdy),
      .fifo_empty_i (gmii_gbx_bytes == '0 && gmii_tx_wfill == '0),
      .out_word_o   (gmii_gbx_in_word),
      .flush_req_n_o(tx_flush_req_n[ADP_GMII]),
      .flush_ack_i  (tx_flush_ack[ADP_GMII]),
      .skip_gray_o  (tx_skip_gray[ADP_GMII]),
      .drop_o       (gate_drop[ADP_GMII])
  );

  km_phy_tx_gearbox u_gmii_tx_gearbox (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_vld_i  (gmii_gbx_in_vld),
      .in_rdy_o  (gmii_gbx_in_rdy),
      .in_word_i (gmii_gbx_in_word),
      .out_vld_o (gmii_gbx_out_vld),
      .out_rdy_i (gmii_tx_wready),
      .out_byte_o(gmii_gbx_out_byte),
      .bytes_o   (gmii_gbx_bytes)
  );

  km_async_fifo #(
      .WIDTH     (TX_BYTE_W),
      .DEPTH_LOG2(TX_BYTE_FIFO_LOG2)
  ) u_gmii_tx_fifo (
      .wclk  (clk),
      .wrst_n(rst_n),
      .wvalid(gmii_gbx_out_vld),
      .wready(gmii_tx_wready),
      .wdata (gmii_gbx_out_byte),
      .wfill (gmii_tx_wfill),
      .rclk  (gmii_tx_clk_i),
      .rrst_n(gmii_tx_rst_n),
      .rvalid(gmii_tx_rvalid),
      .rready(gmii_tx_rready),
      .rdata (gmii_tx_rdata),
      .rfill (gmii_tx_rfill)
  );

  km_phy_byte_tx #(
      .LINE_W(8)
  ) u_gmii_tx (
      .clk           (gmii_tx_clk_i),
      .rst_n         (gmii_tx_rst_n),
      .fifo_rvalid_i (gmii_tx_rvalid),
      .fifo_rready_o (gmii_tx_rready),
      .fifo_rdata_i  (gmii_tx_rdata),
      .launch_gray_i (sch_phy_launch_gray_i[ADP_GMII]),
      .skip_gray_i   (tx_skip_gray[ADP_GMII]),
      .flush_req_n_i (tx_flush_req_n[ADP_GMII]),
      .flush_o       (tx_flush_ack[ADP_GMII]),
      .underrun_tgl_o(underrun_tgl[ADP_GMII]),
      .txd_o         (gmii_txd_o),
      .tx_en_o       (gmii_tx_en_o),
      .tx_er_o       (gmii_tx_er_o)
  );

  // ---------------------------------------------------------------- transmit: MII
  logic                                mii_gbx_out_vld;
  logic                                mii_tx_wready;
  km_phy_tx_byte_t                     mii_gbx_out_byte;
  logic            [   BYTE_CNT_W-1:0] mii_gbx_bytes;
  logic            [TX_BYTE_CNT_W-1:0] mii_tx_wfill;
  logic                                mii_tx_rvalid;
  logic                                mii_tx_rready;
  km_phy_tx_byte_t                     mii_tx_rdata;
  // the PHY side needs only rvalid
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [TX_BYTE_CNT_W-1:0] mii_tx_rfill;
  /* verilator lint_on UNUSEDSIGNAL */

  km_xgmii_t                           mii_gbx_in_word;

  km_phy_tx_gate u_mii_tx_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .dead_i       (tx_dead[ADP_MII]),
      .in_vld_i     (mii_gate_in_vld),
      .in_rdy_o     (mii_gate_in_rdy),
      .in_word_i    (txm_phy_xgmii_i),
      .out_vld_o    (mii_gbx_in_vld),
      .out_rdy_i    (mii_gbx_in_rdy),
      .fifo_empty_i (mii_gbx_bytes == '0 && mii_tx_wfill == '0),
      .out_word_o   (mii_gbx_in_word),
      .flush_req_n_o(tx_flush_req_n[ADP_MII]),
      .flush_ack_i  (tx_flush_ack[ADP_MII]),
      .skip_gray_o  (tx_skip_gray[ADP_MII]),
      .drop_o       (gate_drop[ADP_MII])
  );

  km_phy_tx_gearbox u_mii_tx_gearbox (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_vld_i  (mii_gbx_in_vld),
      .in_rdy_o  (mii_gbx_in_rdy),
      .in_word_i (mii_gbx_in_word),
      .out_vld_o (mii_gbx_out_vld),
      .out_rdy_i (mii_tx_wready),
      .out_byte_o(mii_gbx_out_byte),
      .bytes_o   (mii_gbx_bytes)
  );

  km_async_fifo #(
      .WIDTH     (TX_BYTE_W),
      .DEPTH_LOG2(TX_BYTE_FIFO_LOG2)
  ) u_mii_tx_fifo (
      .wclk  (clk),
      .wrst_n(rst_n),
      .wvalid(mii_gbx_out_vld),
      .wready(mii_tx_wready),
      .wdata (mii_gbx_out_byte),
      .wfill (mii_tx_wfill),
      .rclk  (mii_tx_clk_i),
      .rrst_n(mii_tx_rst_n),
      .rvalid(mii_tx_rvalid),
      .rready(mii_tx_rready),
      .rdata (mii_tx_rdata),
      .rfill (mii_tx_rfill)
  );

  km_phy_byte_tx #(
      .LINE_W(4)
  ) u_mii_tx (
      .clk           (mii_tx_clk_i),
      .rst_n         (mii_tx_rst_n),
      .fifo_rvalid_i (mii_tx_rvalid),
      .fifo_rready_o (mii_tx_rready),
      .fifo_rdata_i  (mii_tx_rdata),
      .launch_gray_i (sch_phy_launch_gray_i[ADP_MII]),
      .skip_gray_i   (tx_skip_gray[ADP_MII]),
      .flush_req_n_i (tx_flush_req_n[ADP_MII]),
      .flush_o       (tx_flush_ack[ADP_MII]),
      .underrun_tgl_o(underrun_tgl[ADP_MII]),
      .txd_o         (mii_txd_o),
      .tx_en_o       (mii_tx_en_o),
      .tx_er_o       (mii_tx_er_o)
  );

  // ---------------------------------------------------------------- transmit: fill
  // Words waiting for the adapter of the current tag, write-side view; GMII/MII count bytes.
  logic [ TX_BYTES_W-1:0] gmii_tx_bytes;
  logic [ TX_BYTES_W-1:0] mii_tx_bytes;
  logic [ TX_BYTES_W-1:0] tx_fill_words;
  logic [FIFO_FILL_W-1:0] tx_fill_q;

  assign gmii_tx_bytes = TX_BYTES_W'(gmii_gbx_bytes) + TX_BYTES_W'(gmii_tx_wfill);
  assign mii_tx_bytes  = TX_BYTES_W'(mii_gbx_bytes) + TX_BYTES_W'(mii_tx_wfill);

  always_comb begin
    unique case (txm_phy_rate_i)
      KM_RATE_10G:  tx_fill_words = TX_BYTES_W'(xgmii_tx_wfill);
      KM_RATE_1G:   tx_fill_words = gmii_tx_bytes >> LANE_W;
      KM_RATE_100M: tx_fill_words = mii_tx_bytes >> LANE_W;
      default:      tx_fill_words = '0;
    endcase
  end

  logic [FIFO_FILL_W-1:0] tx_fill_sat;

  if (TX_BYTES_W > FIFO_FILL_W) begin : g_fill_sat
    localparam logic [FIFO_FILL_W-1:0] FILL_MAX = '1;
    assign tx_fill_sat = (tx_fill_words > TX_BYTES_W'(FILL_MAX)) ? FILL_MAX
                                                                 : FIFO_FILL_W'(tx_fill_words);
  end else begin : g_fill_fits
    // these depths cannot exceed the fill width
    assign tx_fill_sat = FIFO_FILL_W'(tx_fill_words);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_fill_q <= '0;
    end else begin
      tx_fill_q <= tx_fill_sat;
    end
  end

  assign phy_sch_fill_o = tx_fill_q;

  // ---------------------------------------------------------------- transmit: underrun events
  // toggles from the three PHY clocks; same-cycle edges queue so none is lost
  logic [NUM_ADAPTER-1:0] underrun_tgl_sync;
  logic [NUM_ADAPTER-1:0] underrun_prev_q;
  logic [NUM_ADAPTER-1:0] underrun_edge;
  logic [ EVT_PEND_W-1:0] underrun_pend_q;
  logic [ EVT_PEND_W-1:0] underrun_pend_nxt;
  logic                   underrun_evt;

  // one synchronizer per source clock
  for (genvar a = 0; a < NUM_ADAPTER; a++) begin : g_underrun_sync
    km_sync_2ff #(
        .WIDTH    (1),
        .RESET_VAL(1'b0)
    ) u_sync (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (underrun_tgl[a]),
        .q    (underrun_tgl_sync[a])
    );
  end

  assign underrun_edge = underrun_tgl_sync ^ underrun_prev_q;
  assign underrun_evt  = (underrun_pend_q != '0);

  always_comb begin
    underrun_pend_nxt = underrun_pend_q - EVT_PEND_W'(underrun_evt);
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      underrun_pend_nxt = underrun_pend_nxt + EVT_PEND_W'(underrun_edge[a]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underrun_prev_q <= '0;
      underrun_pend_q <= '0;
    end else begin
      underrun_prev_q <= underrun_tgl_sync;
      underrun_pend_q <= underrun_pend_nxt;
    end
  end

  assign underrun_o = underrun_evt;

  // ---------------------------------------------------------------- transmit: dead-clock drops
  // gates of different adapters can drop in the same cycle: one event per cycle, none lost
  logic [EVT_PEND_W-1:0] dead_pend_q;
  logic [EVT_PEND_W-1:0] dead_pend_nxt;

  always_comb begin
    dead_pend_nxt = dead_pend_q - EVT_PEND_W'(dead_pend_q != '0);
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      dead_pend_nxt = dead_pend_nxt + EVT_PEND_W'(gate_drop[a]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_pend_q <= '0;
    end else begin
      dead_pend_q <= dead_pend_nxt;
    end
  end

  assign phy_dead_o = dead_pend_q != '0;

endmodule
