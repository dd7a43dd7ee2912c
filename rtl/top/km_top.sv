// Kintamani-MAC top level: NUM_CH channels of PHY interface, MACs, scheduler and ingress around
// the shared buffer, shaper, redundancy manager, time base, sync engine, host interface and stats.
module km_top
  import km_pkg::*;
(
  input  logic                           clk_core,
  input  logic                           rst_n,
  // Wishbone B4 pipelined slave
  input  logic                           clk_wb,
  input  logic                           wb_cyc_i,
  input  logic                           wb_stb_i,
  input  logic                           wb_we_i,
  input  logic        [19:2]             wb_adr_i,
  input  logic        [31:0]             wb_dat_i,
  input  logic        [3:0]              wb_sel_i,
  output logic        [31:0]             wb_dat_o,
  output logic                           wb_ack_o,
  output logic                           wb_err_o,
  output logic                           wb_stall_o,
  output logic                           irq_o,
  // Avalon-ST sinks, host to block (clk_core); channel = VL index (tt, rc) or channel mask (be)
  input  logic        [63:0]             avst_tx_tt_data_i,
  input  logic                           avst_tx_tt_valid_i,
  output logic                           avst_tx_tt_ready_o,
  input  logic                           avst_tx_tt_sop_i,
  input  logic                           avst_tx_tt_eop_i,
  input  logic        [2:0]              avst_tx_tt_empty_i,
  input  logic        [15:0]             avst_tx_tt_channel_i,
  input  logic        [63:0]             avst_tx_rc_data_i,
  input  logic                           avst_tx_rc_valid_i,
  output logic                           avst_tx_rc_ready_o,
  input  logic                           avst_tx_rc_sop_i,
  input  logic                           avst_tx_rc_eop_i,
  input  logic        [2:0]              avst_tx_rc_empty_i,
  input  logic        [15:0]             avst_tx_rc_channel_i,
  input  logic        [63:0]             avst_tx_be_data_i,
  input  logic                           avst_tx_be_valid_i,
  output logic                           avst_tx_be_ready_o,
  input  logic                           avst_tx_be_sop_i,
  input  logic                           avst_tx_be_eop_i,
  input  logic        [2:0]              avst_tx_be_empty_i,
  input  logic        [15:0]             avst_tx_be_channel_i,
  // Avalon-ST sources, block to host (clk_core); sideband valid with sop
  output logic        [63:0]             avst_rx_tt_data_o,
  output logic                           avst_rx_tt_valid_o,
  input  logic                           avst_rx_tt_ready_i,
  output logic                           avst_rx_tt_sop_o,
  output logic                           avst_rx_tt_eop_o,
  output logic        [2:0]              avst_rx_tt_empty_o,
  output logic        [1:0]              avst_rx_tt_channel_o,
  output logic        [15:0]             avst_rx_tt_vl_o,
  output logic        [63:0]             avst_rx_tt_ts_o,
  output logic        [63:0]             avst_rx_rc_data_o,
  output logic                           avst_rx_rc_valid_o,
  input  logic                           avst_rx_rc_ready_i,
  output logic                           avst_rx_rc_sop_o,
  output logic                           avst_rx_rc_eop_o,
  output logic        [2:0]              avst_rx_rc_empty_o,
  output logic        [1:0]              avst_rx_rc_channel_o,
  output logic        [15:0]             avst_rx_rc_vl_o,
  output logic        [63:0]             avst_rx_rc_ts_o,
  output logic        [63:0]             avst_rx_be_data_o,
  output logic                           avst_rx_be_valid_o,
  input  logic                           avst_rx_be_ready_i,
  output logic                           avst_rx_be_sop_o,
  output logic                           avst_rx_be_eop_o,
  output logic        [2:0]              avst_rx_be_empty_o,
  output logic        [1:0]              avst_rx_be_channel_o,
  output logic        [15:0]             avst_rx_be_vl_o,
  output logic        [63:0]             avst_rx_be_ts_o,
  // XGMII per channel (64 bits per 156.25 MHz cycle, lane i = bits 8i+7:8i)
  input  logic        [NUM_CH-1:0]       xgmii_tx_clk_i,
  output logic        [NUM_CH-1:0][63:0] xgmii_txd_o,
  output logic        [NUM_CH-1:0][7:0]  xgmii_txc_o,
  input  logic        [NUM_CH-1:0]       xgmii_rx_clk_i,
  input  logic        [NUM_CH-1:0][63:0] xgmii_rxd_i,
  input  logic        [NUM_CH-1:0][7:0]  xgmii_rxc_i,
  // GMII per channel
  input  logic        [NUM_CH-1:0]       gmii_tx_clk_i,
  output logic        [NUM_CH-1:0][7:0]  gmii_txd_o,
  output logic        [NUM_CH-1:0]       gmii_tx_en_o,
  output logic        [NUM_CH-1:0]       gmii_tx_er_o,
  input  logic        [NUM_CH-1:0]       gmii_rx_clk_i,
  input  logic        [NUM_CH-1:0][7:0]  gmii_rxd_i,
  input  logic        [NUM_CH-1:0]       gmii_rx_dv_i,
  input  logic        [NUM_CH-1:0]       gmii_rx_er_i,
  // MII per channel
  input  logic        [NUM_CH-1:0]       mii_tx_clk_i,
  output logic        [NUM_CH-1:0][3:0]  mii_txd_o,
  output logic        [NUM_CH-1:0]       mii_tx_en_o,
  output logic        [NUM_CH-1:0]       mii_tx_er_o,
  input  logic        [NUM_CH-1:0]       mii_rx_clk_i,
  input  logic        [NUM_CH-1:0][3:0]  mii_rxd_i,
  input  logic        [NUM_CH-1:0]       mii_rx_dv_i,
  input  logic        [NUM_CH-1:0]       mii_rx_er_i
);

  // ---------------------------------------------------------------- resets
  logic rst_core_n;
  logic rst_wb_n;

  km_rst_sync u_rst_core (
    .clk        (clk_core),
    .rst_async_n(rst_n),
    .rst_sync_n (rst_core_n)
  );

  km_rst_sync u_rst_wb (
    .clk        (clk_wb),
    .rst_async_n(rst_n),
    .rst_sync_n (rst_wb_n)
  );

  // ---------------------------------------------------------------- broadcast state
  km_regs_t                            host_all_regs;
  km_bank_t                            host_all_bank;
  km_rate_e        [NUM_CH-1:0]        host_all_rate;
  km_rate_e        [NUM_CH-1:0]        host_all_rate_next;
  km_tbus_req_t                        host_all_tbus;
  km_tbus_rsp_t                        all_host_tbus;
  km_time_t                            time_all_time;
  km_tctl_t                            sync_time_ctl;
  km_sync_status_t                     sync_all_status;
  km_irq_src_t                         all_host_irq;

  // table-bus responses, OR-ed (every owner drives zero when not acking)
  km_tbus_rsp_t                        buf_host_tbus;
  logic                                buf_host_init_done;
  logic                                buf_host_settle_busy;
  logic            [       NUM_CH-1:0] sch_host_old_busy;
  km_tbus_rsp_t                        shp_host_tbus;
  km_tbus_rsp_t                        red_host_tbus;
  km_tbus_rsp_t                        sync_host_tbus;
  km_tbus_rsp_t                        sta_host_tbus;
  km_tbus_rsp_t    [NUM_CH-1:0]        sch_host_tbus;
  km_tbus_rsp_t    [NUM_CH-1:0]        ing_host_tbus;
  km_tbus_rsp_t                        vlt_host_tbus;
  logic                                vlt_host_old_busy;
  km_vlt_req_t     [NUM_CH-1:0]        ing_vlt_req;
  km_vlt_rsp_t     [NUM_CH-1:0]        vlt_ing_rsp;

  // ---------------------------------------------------------------- host streams
  logic            [2:0]               avst_tx_vld;
  logic            [2:0]               avst_tx_rdy;
  km_avst_tx_t     [2:0]               avst_tx;
  logic            [2:0]               avst_rx_vld;
  logic            [2:0]               avst_rx_rdy;
  km_avst_rx_t     [2:0]               avst_rx;
  logic            [2:0]               host_buf_tx_vld;
  logic            [2:0]               buf_host_tx_rdy;
  km_avst_tx_t     [2:0]               host_buf_tx;
  logic            [2:0]               buf_host_rx_vld;
  logic            [2:0]               host_buf_rx_rdy;
  km_avst_rx_t     [2:0]               buf_host_rx;

  // ---------------------------------------------------------------- buffer, shaper, stats
  logic                                sta_buf_diag_vld;
  logic                                buf_sta_diag_rdy;
  km_avst_tx_t                         sta_buf_diag;
  logic                                buf_shp_desc_vld;
  logic                                shp_buf_desc_rdy;
  km_txdesc_t                          buf_shp_desc;
  logic                                shp_buf_rel_vld;
  logic                                buf_shp_rel_rdy;
  km_txdesc_t                          shp_buf_rel;
  logic                                shp_buf_rel_drop;
  logic                                red_buf_vld;
  logic                                buf_red_rdy;
  km_rxdeliv_t                         red_buf;
  km_vl_evt_t                          buf_sta_vlevt;
  km_vl_evt_t                          red_sta_vlevt;
  km_vl_evt_t      [NUM_VLEVT_SRC-1:0] all_sta_vlevt;
  logic                                sta_host_ovf;
  logic                                sta_host_diag_sent;
  logic                                sync_host_irq_change;

  // ---------------------------------------------------------------- per channel
  km_qhead_t       [NUM_CH-1:0][4:0]   buf_sch_qhead;
  logic            [NUM_CH-1:0]        sch_buf_ttpop_vld;
  logic            [NUM_CH-1:0]        buf_sch_ttpop_rdy;
  km_tt_pop_t      [NUM_CH-1:0]        sch_buf_ttpop;
  logic            [NUM_CH-1:0]        buf_sch_ttpop_rsp_vld;
  km_tt_pop_rsp_t  [NUM_CH-1:0]        buf_sch_ttpop_rsp;
  logic            [NUM_CH-1:0]        sch_buf_cmd_vld;
  logic            [NUM_CH-1:0]        buf_sch_cmd_rdy;
  km_rd_cmd_t      [NUM_CH-1:0]        sch_buf_cmd;
  logic            [NUM_CH-1:0]        buf_sch_beat_vld;
  logic            [NUM_CH-1:0]        sch_buf_beat_rdy;
  km_beat_t        [NUM_CH-1:0]        buf_sch_beat;
  km_txmeta_t      [NUM_CH-1:0]        buf_sch_meta;
  logic            [NUM_CH-1:0]        sync_sch_slot_vld;
  logic            [NUM_CH-1:0]        sch_sync_slot_rdy;
  km_pcf_slot_t    [NUM_CH-1:0]        sync_sch_slot;
  km_ns_t          [NUM_CH-1:0]        sch_sync_line_free;
  logic            [NUM_CH-1:0]        sch_txm_beat_vld;
  logic            [NUM_CH-1:0]        txm_sch_beat_rdy;
  km_beat_t        [NUM_CH-1:0]        sch_txm_beat;
  km_txmeta_t      [NUM_CH-1:0]        sch_txm_meta;
  logic            [NUM_CH-1:0]        sch_txm_abort;
  logic            [NUM_CH-1:0]        txm_sch_paused;
  logic            [NUM_CH-1:0]        txm_sch_held_sop;
  logic            [NUM_CH-1:0]        txm_sch_sop_lane4;
  logic            [NUM_CH-1:0]        txm_sch_ahead_ok;
  logic            [NUM_CH-1:0]        txm_all_done_vld;
  km_txdone_t      [NUM_CH-1:0]        txm_all_done;
  logic            [NUM_CH-1:0]        rxm_txm_pause_vld;
  km_pause_t       [NUM_CH-1:0]        rxm_txm_pause;
  logic            [NUM_CH-1:0]        txm_phy_vld;
  logic            [NUM_CH-1:0]        phy_txm_rdy;
  km_xgmii_t       [NUM_CH-1:0]        txm_phy_xgmii;
  km_rate_e        [NUM_CH-1:0]        txm_phy_rate;
  logic            [NUM_CH-1:0][FIFO_FILL_W-1:0] phy_sch_fill;
  logic            [NUM_CH-1:0][NUM_ADAPTER-1:0][LAUNCH_W-1:0] sch_phy_launch_gray;
  logic            [NUM_CH-1:0]        phy_rxm_vld;
  km_xgmii_t       [NUM_CH-1:0]        phy_rxm_xgmii;
  km_rate_e        [NUM_CH-1:0]        phy_rxm_rate;
  logic            [NUM_CH-1:0]        phy_rxm_sfd;
  logic            [NUM_CH-1:0]        rxm_ing_vld;
  km_rxmac_t       [NUM_CH-1:0]        rxm_ing;
  logic            [NUM_CH-1:0]        ing_buf_rsv_vld;
  km_rxw_rsv_t     [NUM_CH-1:0]        ing_buf_rsv;
  logic            [NUM_CH-1:0]        buf_ing_rsv_ack;
  km_rxw_rsv_rsp_t [NUM_CH-1:0]        buf_ing_rsv_rsp;
  logic            [NUM_CH-1:0]        ing_buf_wr_vld;
  km_beat_t        [NUM_CH-1:0]        ing_buf_wr;
  logic            [NUM_CH-1:0]        ing_buf_fin_vld;
  km_rxw_fin_t     [NUM_CH-1:0]        ing_buf_fin;
  logic            [NUM_CH-1:0]        ing_red_vld;
  logic            [NUM_CH-1:0]        red_ing_rdy;
  km_rxdesc_t      [NUM_CH-1:0]        ing_red;
  logic            [NUM_CH-1:0]        ing_sync_pcf_vld;
  km_pcf_rx_t      [NUM_CH-1:0]        ing_sync_pcf;
  km_vl_evt_t      [NUM_CH-1:0]        ing_sta_vlevt;

  // per-port events, OR-ed per channel: each source drives only its own fields
  km_port_evt_t    [NUM_CH-1:0]        buf_sta_evt;
  km_port_evt_t    [NUM_CH-1:0]        sync_sta_evt;
  km_port_evt_t    [NUM_CH-1:0]        sch_sta_evt;
  km_port_evt_t    [NUM_CH-1:0]        txm_sta_evt;
  logic            [NUM_CH-1:0]        txm_sta_diag_sent;
  km_port_evt_t    [NUM_CH-1:0]        rxm_sta_evt;
  km_port_evt_t    [NUM_CH-1:0]        phy_sta_evt;
  km_port_evt_t    [NUM_CH-1:0]        ing_sta_evt;
  km_port_evt_t    [NUM_CH-1:0]        all_sta_evt;

  // ---------------------------------------------------------------- pins <-> host streams
  assign avst_tx_vld = {avst_tx_be_valid_i, avst_tx_rc_valid_i, avst_tx_tt_valid_i};
  assign avst_tx_tt_ready_o = avst_tx_rdy[0];
  assign avst_tx_rc_ready_o = avst_tx_rdy[1];
  assign avst_tx_be_ready_o = avst_tx_rdy[2];

  always_comb begin
    avst_tx[0] = '{
        beat: '{data: avst_tx_tt_data_i, empty: avst_tx_tt_empty_i,
                sop: avst_tx_tt_sop_i, eop: avst_tx_tt_eop_i},
        channel: avst_tx_tt_channel_i};
    avst_tx[1] = '{
        beat: '{data: avst_tx_rc_data_i, empty: avst_tx_rc_empty_i,
                sop: avst_tx_rc_sop_i, eop: avst_tx_rc_eop_i},
        channel: avst_tx_rc_channel_i};
    avst_tx[2] = '{
        beat: '{data: avst_tx_be_data_i, empty: avst_tx_be_empty_i,
                sop: avst_tx_be_sop_i, eop: avst_tx_be_eop_i},
        channel: avst_tx_be_channel_i};
  end

  assign avst_rx_rdy = {avst_rx_be_ready_i, avst_rx_rc_ready_i, avst_rx_tt_ready_i};

  assign avst_rx_tt_valid_o = avst_rx_vld[0];
  assign avst_rx_tt_data_o = avst_rx[0].beat.data;
  assign avst_rx_tt_sop_o = avst_rx[0].beat.sop;
  assign avst_rx_tt_eop_o = avst_rx[0].beat.eop;
  assign avst_rx_tt_empty_o = avst_rx[0].beat.empty;
  assign avst_rx_tt_channel_o = avst_rx[0].channel;
  assign avst_rx_tt_vl_o = avst_rx[0].vl_id;
  assign avst_rx_tt_ts_o = avst_rx[0].ts;

  assign avst_rx_rc_valid_o = avst_rx_vld[1];
  assign avst_rx_rc_data_o = avst_rx[1].beat.data;
  assign avst_rx_rc_sop_o = avst_rx[1].beat.sop;
  assign avst_rx_rc_eop_o = avst_rx[1].beat.eop;
  assign avst_rx_rc_empty_o = avst_rx[1].beat.empty;
  assign avst_rx_rc_channel_o = avst_rx[1].channel;
  assign avst_rx_rc_vl_o = avst_rx[1].vl_id;
  assign avst_rx_rc_ts_o = avst_rx[1].ts;

  assign avst_rx_be_valid_o = avst_rx_vld[2];
  assign avst_rx_be_data_o = avst_rx[2].beat.data;
  assign avst_rx_be_sop_o = avst_rx[2].beat.sop;
  assign avst_rx_be_eop_o = avst_rx[2].beat.eop;
  assign avst_rx_be_empty_o = avst_rx[2].beat.empty;
  assign avst_rx_be_channel_o = avst_rx[2].channel;
  assign avst_rx_be_vl_o = avst_rx[2].vl_id;
  assign avst_rx_be_ts_o = avst_rx[2].ts;

  // ---------------------------------------------------------------- OR trees
  always_comb begin
    all_host_tbus = buf_host_tbus | shp_host_tbus | red_host_tbus | sync_host_tbus | sta_host_tbus
        | vlt_host_tbus;
    for (int c = 0; c < NUM_CH; c++) begin
      all_host_tbus = all_host_tbus | sch_host_tbus[c] | ing_host_tbus[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      all_sta_evt[c] = buf_sta_evt[c] | sync_sta_evt[c] | sch_sta_evt[c] | txm_sta_evt[c]
                     | rxm_sta_evt[c] | phy_sta_evt[c] | ing_sta_evt[c];
    end
  end

  always_comb begin
    all_sta_vlevt[0] = buf_sta_vlevt;
    all_sta_vlevt[1] = red_sta_vlevt;
    for (int c = 0; c < NUM_CH; c++) begin
      all_sta_vlevt[2+c] = ing_sta_vlevt[c];
    end
  end

  always_comb begin
    all_host_irq = '0;
    all_host_irq.sync_change = sync_host_irq_change;
    all_host_irq.stats_ovf = sta_host_ovf;
    all_host_irq.rx_avail = |buf_host_rx_vld;
    all_host_irq.diag_sent = sta_host_diag_sent;
  end

  // ---------------------------------------------------------------- shared units
  km_host_if u_host_if (
    .clk              (clk_core),
    .rst_n            (rst_core_n),
    .clk_wb           (clk_wb),
    .rst_wb_n         (rst_wb_n),
    .wb_cyc_i         (wb_cyc_i),
    .wb_stb_i         (wb_stb_i),
    .wb_we_i          (wb_we_i),
    .wb_adr_i         (wb_adr_i),
    .wb_dat_i         (wb_dat_i),
    .wb_sel_i         (wb_sel_i),
    .wb_dat_o         (wb_dat_o),
    .wb_ack_o         (wb_ack_o),
    .wb_err_o         (wb_err_o),
    .wb_stall_o       (wb_stall_o),
    .irq_o            (irq_o),
    .avst_tx_vld_i    (avst_tx_vld),
    .avst_tx_rdy_o    (avst_tx_rdy),
    .avst_tx_i        (avst_tx),
    .avst_rx_vld_o    (avst_rx_vld),
    .avst_rx_rdy_i    (avst_rx_rdy),
    .avst_rx_o        (avst_rx),
    .host_buf_tx_vld_o(host_buf_tx_vld),
    .buf_host_tx_rdy_i(buf_host_tx_rdy),
    .host_buf_tx_o    (host_buf_tx),
    .buf_host_rx_vld_i(buf_host_rx_vld),
    .host_buf_rx_rdy_o(host_buf_rx_rdy),
    .buf_host_rx_i    (buf_host_rx),
    .host_all_regs_o  (host_all_regs),
    .host_all_bank_o  (host_all_bank),
    .host_all_rate_o  (host_all_rate),
    .host_all_rate_next_o(host_all_rate_next),
    .host_all_tbus_o  (host_all_tbus),
    .all_host_tbus_i  (all_host_tbus),
    .buf_host_init_done_i(buf_host_init_done),
    .buf_host_settle_busy_i(buf_host_settle_busy),
    .sch_host_old_busy_i   (|sch_host_old_busy),
    .vlt_host_old_busy_i   (vlt_host_old_busy),
    .time_all_time_i  (time_all_time),
    .sync_all_status_i(sync_all_status),
    .all_host_irq_i   (all_host_irq)
  );

  km_time_base u_time_base (
    .clk            (clk_core),
    .rst_n          (rst_core_n),
    .host_all_regs_i(host_all_regs),
    .sync_time_ctl_i(sync_time_ctl),
    .time_all_time_o(time_all_time)
  );

  km_sync_engine u_sync_engine (
    .clk                   (clk_core),
    .rst_n                 (rst_core_n),
    .host_all_regs_i       (host_all_regs),
    .host_all_rate_i       (host_all_rate),
    .time_all_time_i       (time_all_time),
    .sync_time_ctl_o       (sync_time_ctl),
    .ing_sync_pcf_vld_i    (ing_sync_pcf_vld),
    .ing_sync_pcf_i        (ing_sync_pcf),
    .sync_sch_slot_vld_o   (sync_sch_slot_vld),
    .sch_sync_slot_rdy_i   (sch_sync_slot_rdy),
    .sync_sch_slot_o       (sync_sch_slot),
    .sch_sync_line_free_i  (sch_sync_line_free),
    .host_all_tbus_i       (host_all_tbus),
    .sync_host_tbus_o      (sync_host_tbus),
    .sync_all_status_o     (sync_all_status),
    .sync_host_irq_change_o(sync_host_irq_change),
    .sync_sta_evt_o        (sync_sta_evt)
  );

  km_buf_mgr u_buf_mgr (
    .clk                    (clk_core),
    .rst_n                  (rst_core_n),
    .host_all_regs_i        (host_all_regs),
    .host_all_bank_i        (host_all_bank),
    .time_all_time_i        (time_all_time),
    .host_all_tbus_i        (host_all_tbus),
    .buf_host_tbus_o        (buf_host_tbus),
    .buf_host_init_done_o   (buf_host_init_done),
    .buf_host_settle_busy_o (buf_host_settle_busy),
    .host_buf_tx_vld_i      (host_buf_tx_vld),
    .buf_host_tx_rdy_o      (buf_host_tx_rdy),
    .host_buf_tx_i          (host_buf_tx),
    .sta_buf_diag_vld_i     (sta_buf_diag_vld),
    .buf_sta_diag_rdy_o     (buf_sta_diag_rdy),
    .sta_buf_diag_i         (sta_buf_diag),
    .buf_shp_desc_vld_o     (buf_shp_desc_vld),
    .shp_buf_desc_rdy_i     (shp_buf_desc_rdy),
    .buf_shp_desc_o         (buf_shp_desc),
    .shp_buf_rel_vld_i      (shp_buf_rel_vld),
    .buf_shp_rel_rdy_o      (buf_shp_rel_rdy),
    .shp_buf_rel_i          (shp_buf_rel),
    .shp_buf_rel_drop_i     (shp_buf_rel_drop),
    .buf_sch_qhead_o        (buf_sch_qhead),
    .sch_buf_ttpop_vld_i    (sch_buf_ttpop_vld),
    .buf_sch_ttpop_rdy_o    (buf_sch_ttpop_rdy),
    .sch_buf_ttpop_i        (sch_buf_ttpop),
    .buf_sch_ttpop_rsp_vld_o(buf_sch_ttpop_rsp_vld),
    .buf_sch_ttpop_rsp_o    (buf_sch_ttpop_rsp),
    .sch_buf_cmd_vld_i      (sch_buf_cmd_vld),
    .buf_sch_cmd_rdy_o      (buf_sch_cmd_rdy),
    .sch_buf_cmd_i          (sch_buf_cmd),
    .buf_sch_beat_vld_o     (buf_sch_beat_vld),
    .sch_buf_beat_rdy_i     (sch_buf_beat_rdy),
    .buf_sch_beat_o         (buf_sch_beat),
    .buf_sch_meta_o         (buf_sch_meta),
    .txm_buf_done_vld_i     (txm_all_done_vld),
    .txm_buf_done_i         (txm_all_done),
    .ing_buf_rsv_vld_i      (ing_buf_rsv_vld),
    .ing_buf_rsv_i          (ing_buf_rsv),
    .buf_ing_rsv_ack_o      (buf_ing_rsv_ack),
    .buf_ing_rsv_rsp_o      (buf_ing_rsv_rsp),
    .ing_buf_wr_vld_i       (ing_buf_wr_vld),
    .ing_buf_wr_i           (ing_buf_wr),
    .ing_buf_fin_vld_i      (ing_buf_fin_vld),
    .ing_buf_fin_i          (ing_buf_fin),
    .red_buf_vld_i          (red_buf_vld),
    .buf_red_rdy_o          (buf_red_rdy),
    .red_buf_i              (red_buf),
    .buf_host_rx_vld_o      (buf_host_rx_vld),
    .host_buf_rx_rdy_i      (host_buf_rx_rdy),
    .buf_host_rx_o          (buf_host_rx),
    .buf_sta_evt_o          (buf_sta_evt),
    .buf_sta_vlevt_o        (buf_sta_vlevt)
  );

  km_rc_shaper u_rc_shaper (
    .clk               (clk_core),
    .rst_n             (rst_core_n),
    .host_all_regs_i   (host_all_regs),
    .host_all_bank_i   (host_all_bank),
    .time_all_time_i   (time_all_time),
    .host_all_tbus_i   (host_all_tbus),
    .shp_host_tbus_o   (shp_host_tbus),
    .buf_shp_desc_vld_i(buf_shp_desc_vld),
    .shp_buf_desc_rdy_o(shp_buf_desc_rdy),
    .buf_shp_desc_i    (buf_shp_desc),
    .shp_buf_rel_vld_o (shp_buf_rel_vld),
    .buf_shp_rel_rdy_i (buf_shp_rel_rdy),
    .shp_buf_rel_o     (shp_buf_rel),
    .shp_buf_rel_drop_o(shp_buf_rel_drop)
  );

  km_redundancy u_redundancy (
    .clk            (clk_core),
    .rst_n          (rst_core_n),
    .host_all_regs_i(host_all_regs),
    .host_all_bank_i(host_all_bank),
    .time_all_time_i(time_all_time),
    .host_all_tbus_i(host_all_tbus),
    .red_host_tbus_o(red_host_tbus),
    .ing_red_vld_i  (ing_red_vld),
    .red_ing_rdy_o  (red_ing_rdy),
    .ing_red_i      (ing_red),
    .red_buf_vld_o  (red_buf_vld),
    .buf_red_rdy_i  (buf_red_rdy),
    .red_buf_o      (red_buf),
    .red_sta_vlevt_o(red_sta_vlevt)
  );

  km_stats u_stats (
    .clk                 (clk_core),
    .rst_n               (rst_core_n),
    .host_all_regs_i     (host_all_regs),
    .time_all_time_i     (time_all_time),
    .host_all_tbus_i     (host_all_tbus),
    .sta_host_tbus_o     (sta_host_tbus),
    .all_sta_evt_i       (all_sta_evt),
    .all_sta_vlevt_i     (all_sta_vlevt),
    .txm_sta_diag_sent_i (txm_sta_diag_sent),
    .sync_all_status_i   (sync_all_status),
    .sta_buf_diag_vld_o  (sta_buf_diag_vld),
    .buf_sta_diag_rdy_i  (buf_sta_diag_rdy),
    .sta_buf_diag_o      (sta_buf_diag),
    .sta_host_ovf_o      (sta_host_ovf),
    .sta_host_diag_sent_o(sta_host_diag_sent)
  );

  // ---------------------------------------------------------------- channels
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    km_tt_sched #(
      .CH(c)
    ) u_tt_sched (
      .clk                    (clk_core),
      .rst_n                  (rst_core_n),
      .host_all_regs_i        (host_all_regs),
      .host_all_bank_i        (host_all_bank),
      .host_sch_rate_i        (host_all_rate[c]),
      .host_sch_rate_next_i   (host_all_rate_next[c]),
      .time_all_time_i        (time_all_time),
      .host_all_tbus_i        (host_all_tbus),
      .sch_host_tbus_o        (sch_host_tbus[c]),
      .buf_sch_qhead_i        (buf_sch_qhead[c]),
      .sch_buf_ttpop_vld_o    (sch_buf_ttpop_vld[c]),
      .buf_sch_ttpop_rdy_i    (buf_sch_ttpop_rdy[c]),
      .sch_buf_ttpop_o        (sch_buf_ttpop[c]),
      .buf_sch_ttpop_rsp_vld_i(buf_sch_ttpop_rsp_vld[c]),
      .buf_sch_ttpop_rsp_i    (buf_sch_ttpop_rsp[c]),
      .sch_buf_cmd_vld_o      (sch_buf_cmd_vld[c]),
      .buf_sch_cmd_rdy_i      (buf_sch_cmd_rdy[c]),
      .sch_buf_cmd_o          (sch_buf_cmd[c]),
      .buf_sch_beat_vld_i     (buf_sch_beat_vld[c]),
      .sch_buf_beat_rdy_o     (sch_buf_beat_rdy[c]),
      .buf_sch_beat_i         (buf_sch_beat[c]),
      .buf_sch_meta_i         (buf_sch_meta[c]),
      .sync_sch_slot_vld_i    (sync_sch_slot_vld[c]),
      .sch_sync_slot_rdy_o    (sch_sync_slot_rdy[c]),
      .sync_sch_slot_i        (sync_sch_slot[c]),
      .sch_sync_line_free_o   (sch_sync_line_free[c]),
      .sch_txm_beat_vld_o     (sch_txm_beat_vld[c]),
      .txm_sch_beat_rdy_i     (txm_sch_beat_rdy[c]),
      .sch_txm_beat_o         (sch_txm_beat[c]),
      .sch_txm_meta_o         (sch_txm_meta[c]),
      .sch_txm_abort_o        (sch_txm_abort[c]),
      .txm_sch_paused_i       (txm_sch_paused[c]),
      .txm_sch_held_sop_i     (txm_sch_held_sop[c]),
      .txm_sch_sop_lane4_i    (txm_sch_sop_lane4[c]),
      .txm_sch_ahead_ok_i     (txm_sch_ahead_ok[c]),
      .txm_all_done_vld_i     (txm_all_done_vld[c]),
      .txm_all_done_i         (txm_all_done[c]),
      .phy_sch_fill_i         (phy_sch_fill[c]),
      .sch_phy_launch_gray_o  (sch_phy_launch_gray[c]),
      .sch_sta_evt_o          (sch_sta_evt[c]),
      .sch_host_old_busy_o    (sch_host_old_busy[c])
    );

    km_tx_mac #(
      .CH(c)
    ) u_tx_mac (
      .clk                (clk_core),
      .rst_n              (rst_core_n),
      .host_all_regs_i    (host_all_regs),
      .host_txm_rate_i    (host_all_rate[c]),
      .time_all_time_i    (time_all_time),
      .sch_txm_beat_vld_i (sch_txm_beat_vld[c]),
      .txm_sch_beat_rdy_o (txm_sch_beat_rdy[c]),
      .sch_txm_beat_i     (sch_txm_beat[c]),
      .sch_txm_meta_i     (sch_txm_meta[c]),
      .sch_txm_abort_i    (sch_txm_abort[c]),
      .txm_sch_paused_o   (txm_sch_paused[c]),
      .txm_sch_held_sop_o (txm_sch_held_sop[c]),
      .txm_sch_sop_lane4_o(txm_sch_sop_lane4[c]),
      .txm_sch_ahead_ok_o (txm_sch_ahead_ok[c]),
      .rxm_txm_pause_vld_i(rxm_txm_pause_vld[c]),
      .rxm_txm_pause_i    (rxm_txm_pause[c]),
      .txm_all_done_vld_o (txm_all_done_vld[c]),
      .txm_all_done_o     (txm_all_done[c]),
      .txm_phy_vld_o      (txm_phy_vld[c]),
      .phy_txm_rdy_i      (phy_txm_rdy[c]),
      .txm_phy_xgmii_o    (txm_phy_xgmii[c]),
      .txm_phy_rate_o     (txm_phy_rate[c]),
      .txm_sta_evt_o      (txm_sta_evt[c]),
      .txm_sta_diag_sent_o(txm_sta_diag_sent[c])
    );

    km_phy_if #(
      .CH(c)
    ) u_phy_if (
      .clk                  (clk_core),
      .rst_n                (rst_core_n),
      .rst_async_n          (rst_n),
      .host_phy_rate_i      (host_all_rate[c]),
      .host_phy_transition_i(host_all_bank.transition),
      .txm_phy_vld_i        (txm_phy_vld[c]),
      .phy_txm_rdy_o        (phy_txm_rdy[c]),
      .txm_phy_xgmii_i      (txm_phy_xgmii[c]),
      .txm_phy_rate_i       (txm_phy_rate[c]),
      .phy_sch_fill_o       (phy_sch_fill[c]),
      .sch_phy_launch_gray_i(sch_phy_launch_gray[c]),
      .phy_rxm_vld_o        (phy_rxm_vld[c]),
      .phy_rxm_xgmii_o      (phy_rxm_xgmii[c]),
      .phy_rxm_rate_o       (phy_rxm_rate[c]),
      .phy_rxm_sfd_o        (phy_rxm_sfd[c]),
      .phy_sta_evt_o        (phy_sta_evt[c]),
      .xgmii_tx_clk_i       (xgmii_tx_clk_i[c]),
      .xgmii_txd_o          (xgmii_txd_o[c]),
      .xgmii_txc_o          (xgmii_txc_o[c]),
      .xgmii_rx_clk_i       (xgmii_rx_clk_i[c]),
      .xgmii_rxd_i          (xgmii_rxd_i[c]),
      .xgmii_rxc_i          (xgmii_rxc_i[c]),
      .gmii_tx_clk_i        (gmii_tx_clk_i[c]),
      .gmii_txd_o           (gmii_txd_o[c]),
      .gmii_tx_en_o         (gmii_tx_en_o[c]),
      .gmii_tx_er_o         (gmii_tx_er_o[c]),
      .gmii_rx_clk_i        (gmii_rx_clk_i[c]),
      .gmii_rxd_i           (gmii_rxd_i[c]),
      .gmii_rx_dv_i         (gmii_rx_dv_i[c]),
      .gmii_rx_er_i         (gmii_rx_er_i[c]),
      .mii_tx_clk_i         (mii_tx_clk_i[c]),
      .mii_txd_o            (mii_txd_o[c]),
      .mii_tx_en_o          (mii_tx_en_o[c]),
      .mii_tx_er_o          (mii_tx_er_o[c]),
      .mii_rx_clk_i         (mii_rx_clk_i[c]),
      .mii_rxd_i            (mii_rxd_i[c]),
      .mii_rx_dv_i          (mii_rx_dv_i[c]),
      .mii_rx_er_i          (mii_rx_er_i[c])
    );

    km_rx_mac #(
      .CH(c)
    ) u_rx_mac (
      .clk                (clk_core),
      .rst_n              (rst_core_n),
      .host_all_regs_i    (host_all_regs),
      .time_all_time_i    (time_all_time),
      .phy_rxm_vld_i      (phy_rxm_vld[c]),
      .phy_rxm_xgmii_i    (phy_rxm_xgmii[c]),
      .phy_rxm_rate_i     (phy_rxm_rate[c]),
      .phy_rxm_sfd_i      (phy_rxm_sfd[c]),
      .rxm_ing_vld_o      (rxm_ing_vld[c]),
      .rxm_ing_o          (rxm_ing[c]),
      .rxm_txm_pause_vld_o(rxm_txm_pause_vld[c]),
      .rxm_txm_pause_o    (rxm_txm_pause[c]),
      .rxm_sta_evt_o      (rxm_sta_evt[c])
    );

    km_ingress #(
      .CH(c)
    ) u_ingress (
      .clk               (clk_core),
      .rst_n             (rst_core_n),
      .host_all_regs_i   (host_all_regs),
      .host_all_bank_i   (host_all_bank),
      .host_ing_rate_i   (host_all_rate[c]),
      .time_all_time_i   (time_all_time),
      .host_all_tbus_i   (host_all_tbus),
      .ing_host_tbus_o   (ing_host_tbus[c]),
      .ing_vlt_req_o     (ing_vlt_req[c]),
      .vlt_ing_rsp_i     (vlt_ing_rsp[c]),
      .rxm_ing_vld_i     (rxm_ing_vld[c]),
      .rxm_ing_i         (rxm_ing[c]),
      .ing_buf_rsv_vld_o (ing_buf_rsv_vld[c]),
      .ing_buf_rsv_o     (ing_buf_rsv[c]),
      .buf_ing_rsv_ack_i (buf_ing_rsv_ack[c]),
      .buf_ing_rsv_rsp_i (buf_ing_rsv_rsp[c]),
      .ing_buf_wr_vld_o  (ing_buf_wr_vld[c]),
      .ing_buf_wr_o      (ing_buf_wr[c]),
      .ing_buf_fin_vld_o (ing_buf_fin_vld[c]),
      .ing_buf_fin_o     (ing_buf_fin[c]),
      .ing_red_vld_o     (ing_red_vld[c]),
      .red_ing_rdy_i     (red_ing_rdy[c]),
      .ing_red_o         (ing_red[c]),
      .ing_sync_pcf_vld_o(ing_sync_pcf_vld[c]),
      .ing_sync_pcf_o    (ing_sync_pcf[c]),
      .ing_sta_evt_o     (ing_sta_evt[c]),
      .ing_sta_vlevt_o   (ing_sta_vlevt[c])
    );
  end

  // ---------------------------------------------------------------- shared VL receive table
  km_ing_vltab u_ing_vltab (
    .clk           (clk_core),
    .rst_n         (rst_core_n),
    .bank_active_i (host_all_bank.active),
    .tbus_req_i    (host_all_tbus),
    .tbus_rsp_o    (vlt_host_tbus),
    .ing_vlt_req_i (ing_vlt_req),
    .vlt_ing_rsp_o (vlt_ing_rsp),
    .vlt_old_busy_o(vlt_host_old_busy)
  );

endmodule
