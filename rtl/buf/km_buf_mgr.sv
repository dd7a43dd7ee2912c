// Frame buffer manager: packet SRAM and arbiters, cells and free list, descriptors, host TX
// writers, per-channel queues and readers, RX writers and queues, host RX readers, pools.
module km_buf_mgr
  import km_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  km_regs_t                          host_all_regs_i,
    input  km_bank_t                          host_all_bank_i,
    /* verilator lint_off UNUSEDSIGNAL */  // time is not needed by the buffer
    input  km_time_t                          time_all_time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  km_tbus_req_t                      host_all_tbus_i,
    output km_tbus_rsp_t                      buf_host_tbus_o,
    output logic                              buf_host_init_done_o,     // VL words cleared
    output logic                              buf_host_settle_busy_o,   // commit settle pass runs
    // host TX sinks: 0 tt, 1 rc, 2 be
    input  logic            [       2:0]      host_buf_tx_vld_i,
    output logic            [       2:0]      buf_host_tx_rdy_o,
    input  km_avst_tx_t     [       2:0]      host_buf_tx_i,
    // diagnostic frame, through the BE writer or (diag_rc) the RC writer between host frames
    input  logic                              sta_buf_diag_vld_i,
    output logic                              buf_sta_diag_rdy_o,
    input  km_avst_tx_t                       sta_buf_diag_i,
    // RC shaper
    output logic                              buf_shp_desc_vld_o,
    input  logic                              shp_buf_desc_rdy_i,
    output km_txdesc_t                        buf_shp_desc_o,
    input  logic                              shp_buf_rel_vld_i,
    output logic                              buf_shp_rel_rdy_o,
    input  km_txdesc_t                        shp_buf_rel_i,
    input  logic                              shp_buf_rel_drop_i,
    // per channel: queue heads, TT staging, read commands, frame streams, done
    output km_qhead_t       [NUM_CH-1:0][4:0] buf_sch_qhead_o,
    input  logic            [NUM_CH-1:0]      sch_buf_ttpop_vld_i,
    output logic            [NUM_CH-1:0]      buf_sch_ttpop_rdy_o,
    input  km_tt_pop_t      [NUM_CH-1:0]      sch_buf_ttpop_i,
    output logic            [NUM_CH-1:0]      buf_sch_ttpop_rsp_vld_o,
    output km_tt_pop_rsp_t  [NUM_CH-1:0]      buf_sch_ttpop_rsp_o,
    input  logic            [NUM_CH-1:0]      sch_buf_cmd_vld_i,
    output logic            [NUM_CH-1:0]      buf_sch_cmd_rdy_o,
    input  km_rd_cmd_t      [NUM_CH-1:0]      sch_buf_cmd_i,
    output logic            [NUM_CH-1:0]      buf_sch_beat_vld_o,
    input  logic            [NUM_CH-1:0]      sch_buf_beat_rdy_i,
    output km_beat_t        [NUM_CH-1:0]      buf_sch_beat_o,
    output km_txmeta_t      [NUM_CH-1:0]      buf_sch_meta_o,
    input  logic            [NUM_CH-1:0]      txm_buf_done_vld_i,
    input  km_txdone_t      [NUM_CH-1:0]      txm_buf_done_i,
    // per channel RX writers
    input  logic            [NUM_CH-1:0]      ing_buf_rsv_vld_i,
    input  km_rxw_rsv_t     [NUM_CH-1:0]      ing_buf_rsv_i,
    output logic            [NUM_CH-1:0]      buf_ing_rsv_ack_o,
    output km_rxw_rsv_rsp_t [NUM_CH-1:0]      buf_ing_rsv_rsp_o,
    input  logic            [NUM_CH-1:0]      ing_buf_wr_vld_i,
    input  km_beat_t        [NUM_CH-1:0]      ing_buf_wr_i,
    input  logic            [NUM_CH-1:0]      ing_buf_fin_vld_i,
    input  km_rxw_fin_t     [NUM_CH-1:0]      ing_buf_fin_i,
    // delivery from the redundancy manager
    input  logic                              red_buf_vld_i,
    output logic                              buf_red_rdy_o,
    input  km_rxdeliv_t                       red_buf_i,
    // host RX sources: 0 tt, 1 rc, 2 be
    output logic            [       2:0]      buf_host_rx_vld_o,
    input  logic            [       2:0]      host_buf_rx_rdy_i,
    output km_avst_rx_t     [       2:0]      buf_host_rx_o,
    // statistics
    output km_port_evt_t    [NUM_CH-1:0]      buf_sta_evt_o,
    output km_vl_evt_t                        buf_sta_vlevt_o
);

  import km_buf_pkg::*;

  localparam int W_TT = 0;
  localparam int W_RC = 1;
  localparam int W_BE = 2;
  localparam int SC_RD = 0;  // packet SRAM client bases
  localparam int SC_RXW = NUM_CH;
  localparam int SC_TXW = 2 * NUM_CH;
  localparam int SC_HRD = 2 * NUM_CH + NUM_TXW;
  localparam int REL_WR = NUM_CH;  // release requester bases
  localparam int QEVT_W = 6;

  // ---------------------------------------------------------------- shared resources
  logic                                          cells_init_done;
  logic                                          vltab_init_done;
  logic         [        NUM_WR-1:0]             rsv_req;
  km_pool_t     [        NUM_WR-1:0]             rsv_pool;
  logic         [        NUM_WR-1:0]             rsv_gnt;
  logic                                          rsv_ok;
  logic         [        NUM_WR-1:0]             cell_req;
  logic         [        NUM_WR-1:0]             cell_gnt;
  km_cell_t                                      alloc_cell;
  logic         [        NUM_WR-1:0]             lw_req;
  km_cell_t     [        NUM_WR-1:0]             lw_addr;
  km_cell_t     [        NUM_WR-1:0]             lw_data;
  logic         [        NUM_WR-1:0]             lw_gnt;
  logic         [       NUM_LRD-1:0]             lr_req;
  km_cell_t     [       NUM_LRD-1:0]             lr_addr;
  logic         [       NUM_LRD-1:0]             lr_gnt;
  logic         [       NUM_LRD-1:0]             lr_rvld;
  km_cell_t                                      lr_rdata;
  logic         [        NUM_WR-1:0]             dw_req;
  km_cell_t     [        NUM_WR-1:0]             dw_addr;
  km_buf_desc_t [        NUM_WR-1:0]             dw_data;
  logic         [        NUM_WR-1:0]             dw_gnt;
  logic         [        NUM_CH-1:0]             dr_req;
  km_cell_t     [        NUM_CH-1:0]             dr_addr;
  logic         [        NUM_CH-1:0]             dr_gnt;
  logic         [        NUM_CH-1:0]             dr_rvld;
  km_buf_desc_t                                  dr_rdata;
  logic         [       NUM_REL-1:0]             rel_vld;
  logic         [       NUM_REL-1:0]             rel_rdy;
  logic                                          add_vld;
  logic                                          add_rdy;
  km_cell_t                                      add_head;
  logic         [       DELTA_W-1:0]             add_delta;
  km_rel_req_t  [       NUM_REL-1:0]             rel;
  logic         [   NUM_SRAM_CL-1:0]             sram_vld;
  km_sram_req_t [   NUM_SRAM_CL-1:0]             sram_req;
  logic         [   NUM_SRAM_CL-1:0]             sram_gnt;
  logic         [   NUM_SRAM_CL-1:0]             sram_rvld;
  logic         [   NUM_SRAM_CL-1:0]             sram_rbank;
  logic         [WORDS_PER_CELL-1:0][WORD_W-1:0] sram_rdata;

  km_buf_sram u_sram (
      .clk(clk),
      .rst_n(rst_n),
      .req_vld_i(sram_vld),
      .req_i(sram_req),
      .gnt_o(sram_gnt),
      .rvld_o(sram_rvld),
      .rbank_o(sram_rbank),
      .rdata_o(sram_rdata)
  );

  km_buf_cells u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .host_all_regs_i(host_all_regs_i),
      .init_done_o(cells_init_done),
      .rsv_req_i(rsv_req),
      .rsv_pool_i(rsv_pool),
      .rsv_gnt_o(rsv_gnt),
      .rsv_ok_o(rsv_ok),
      .cell_req_i(cell_req),
      .cell_gnt_o(cell_gnt),
      .cell_o(alloc_cell),
      .lw_req_i(lw_req),
      .lw_addr_i(lw_addr),
      .lw_data_i(lw_data),
      .lw_gnt_o(lw_gnt),
      .lr_req_i(lr_req),
      .lr_addr_i(lr_addr),
      .lr_gnt_o(lr_gnt),
      .lr_rvld_o(lr_rvld),
      .lr_rdata_o(lr_rdata),
      .dw_req_i(dw_req),
      .dw_addr_i(dw_addr),
      .dw_data_i(dw_data),
      .dw_gnt_o(dw_gnt),
      .dr_req_i(dr_req),
      .dr_addr_i(dr_addr),
      .dr_gnt_o(dr_gnt),
      .dr_rvld_o(dr_rvld),
      .dr_rdata_o(dr_rdata),
      .rel_vld_i(rel_vld),
      .rel_rdy_o(rel_rdy),
      .rel_i(rel),
      .add_vld_i(add_vld),
      .add_rdy_o(add_rdy),
      .add_head_i(add_head),
      .add_delta_i(add_delta)
  );

  // ---------------------------------------------------------------- VL words, SNs, commit settle
  logic         [       1:0]            lk_req;
  km_vl_idx_t   [       1:0]            lk_vl;
  logic         [       1:0]            lk_gnt;
  logic         [       1:0]            lk_rvld;
  logic         [       1:0][1:0][31:0] lk_rdata;
  logic         [       1:0]            sn_req;
  km_vl_idx_t   [       1:0]            sn_vl;
  logic         [       1:0]            sn_gnt;
  logic         [       1:0]            sn_rvld;
  logic         [       7:0]            sn;
  logic         [NUM_CH-1:0]            flush_vld;
  logic         [NUM_CH-1:0]            flush_rdy;
  km_vl_idx_t                           flush_vl;
  logic         [NUM_CH-1:0]            pop_hold;
  logic         [NUM_CH-1:0]            pop_old;
  km_epoch_t                            epoch;
  logic         [NUM_CH-1:0]            stl_vld;
  logic         [NUM_CH-1:0]            stl_rdy;
  km_stl_req_t  [NUM_CH-1:0]            stl_req;
  logic         [NUM_CH-1:0]            stl_rsp_vld;
  km_ring_row_t [NUM_CH-1:0]            stl_row;
  logic                                 lock_vld;
  km_vl_idx_t                           lock_vl;
  logic                                 dist_tt_busy;
  km_vl_idx_t                           dist_tt_vl;
  logic                                 rcd_vld;
  logic                                 rcd_rdy;
  km_txdesc_t                           rcd;
  logic                                 st_rd_req;
  km_vl_idx_t                           st_rd_vl;
  logic                                 st_rd_gnt;

  assign buf_host_init_done_o = vltab_init_done;

  km_buf_vltab u_vltab (
      .clk(clk),
      .rst_n(rst_n),
      .host_all_regs_i(host_all_regs_i),
      .host_all_bank_i(host_all_bank_i),
      .host_all_tbus_i(host_all_tbus_i),
      .buf_host_tbus_o(buf_host_tbus_o),
      .init_done_o(vltab_init_done),
      .lk_req_i(lk_req),
      .lk_vl_i(lk_vl),
      .lk_gnt_o(lk_gnt),
      .lk_rvld_o(lk_rvld),
      .lk_rdata_o(lk_rdata),
      .sn_req_i(sn_req),
      .sn_vl_i(sn_vl),
      .sn_gnt_o(sn_gnt),
      .sn_rvld_o(sn_rvld),
      .sn_o(sn),
      .flush_vld_o(flush_vld),
      .flush_rdy_i(flush_rdy),
      .flush_vl_o(flush_vl),
      .st_rd_req_i(st_rd_req),
      .st_rd_vl_i(st_rd_vl),
      .st_rd_gnt_o(st_rd_gnt),
      .lock_vld_i(lock_vld),
      .lock_vl_i(lock_vl)
  );

  km_buf_settle u_settle (
      .clk(clk),
      .rst_n(rst_n),
      .host_all_regs_i(host_all_regs_i),
      .host_all_bank_i(host_all_bank_i),
      .vl_rd_req_o(st_rd_req),
      .vl_rd_vl_o(st_rd_vl),
      .vl_rd_gnt_i(st_rd_gnt),
      .vl_rdata_i(lk_rdata),
      .ttpop_vld_i(sch_buf_ttpop_vld_i),
      .ttpop_rdy_i(buf_sch_ttpop_rdy_o),
      .ttpop_i(sch_buf_ttpop_i),
      .pop_hold_o(pop_hold),
      .pop_old_o(pop_old),
      .epoch_o(epoch),
      .settle_busy_o(buf_host_settle_busy_o),
      .stl_vld_o(stl_vld),
      .stl_rdy_i(stl_rdy),
      .stl_o(stl_req),
      .stl_rsp_vld_i(stl_rsp_vld),
      .stl_row_i(stl_row),
      .lock_vld_o(lock_vld),
      .lock_vl_o(lock_vl),
      .dist_tt_busy_i(dist_tt_busy),
      .dist_tt_vl_i(dist_tt_vl),
      .add_vld_o(add_vld),
      .add_rdy_i(add_rdy),
      .add_head_o(add_head),
      .add_delta_o(add_delta),
      .rcd_vld_o(rcd_vld),
      .rcd_rdy_i(rcd_rdy),
      .rcd_o(rcd)
  );

  // ---------------------------------------------------------------- diagnostic frame routing
  // the route is fixed for a whole diagnostic frame; it follows diag_rc between frames
  logic diag_in_frame_q;
  logic diag_route_rc_q;
  logic diag_route_rc;
  logic diag_acc;

  assign diag_route_rc = diag_in_frame_q ? diag_route_rc_q : host_all_regs_i.diag_rc;
  assign diag_acc = sta_buf_diag_vld_i && buf_sta_diag_rdy_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_in_frame_q <= 1'b0;
      diag_route_rc_q <= 1'b0;
    end else if (diag_acc) begin
      if (sta_buf_diag_i.beat.sop) diag_route_rc_q <= diag_route_rc;
      diag_in_frame_q <= !sta_buf_diag_i.beat.eop;
    end
  end

  // ---------------------------------------------------------------- host TX writers
  logic       [NUM_TXW-1:0] alt_rdy;
  logic       [NUM_TXW-1:0] adm_vld;
  logic       [NUM_TXW-1:0] adm_rdy;
  km_txdesc_t [NUM_TXW-1:0] adm;
  logic       [NUM_TXW-1:0] wr_evt_vld;
  logic       [NUM_TXW-1:0] wr_evt_rdy;
  km_vl_evt_t [NUM_TXW-1:0] wr_evt;
  km_chmask_t [NUM_TXW-1:0] wr_qdrop;
  logic       [NUM_TXW-1:0] wr_vl_drop;
  logic       [NUM_TXW-1:0] alt_en;
  /* verilator lint_off UNUSEDSIGNAL */  // the BE writer has no VL lookup or SN
  logic       [NUM_TXW-1:0] lk_req_w;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the BE writer has no VL lookup or SN
  km_vl_idx_t [NUM_TXW-1:0] lk_vl_w;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the BE writer has no VL lookup or SN
  logic       [NUM_TXW-1:0] sn_req_w;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the BE writer has no VL lookup or SN
  km_vl_idx_t [NUM_TXW-1:0] sn_vl_w;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alt_en = {!diag_route_rc, diag_route_rc, 1'b0};
  assign buf_sta_diag_rdy_o = |alt_rdy;

  for (genvar w = 0; w < NUM_TXW; w++) begin : g_txw
    localparam km_class_e WCLS = km_class_e'(w);
    localparam int LK = (w == W_RC) ? 1 : 0;  // lookup and SN port (be has none)

    km_buf_txw #(
        .CLS(WCLS)
    ) u_txw (
        .clk(clk),
        .rst_n(rst_n),
        .host_all_regs_i(host_all_regs_i),
        .host_all_bank_i(host_all_bank_i),
        .init_done_i(cells_init_done && vltab_init_done),
        .host_vld_i(host_buf_tx_vld_i[w]),
        .host_rdy_o(buf_host_tx_rdy_o[w]),
        .host_i(host_buf_tx_i[w]),
        .alt_en_i(alt_en[w]),
        .alt_vld_i(sta_buf_diag_vld_i),
        .alt_rdy_o(alt_rdy[w]),
        .alt_i(sta_buf_diag_i),
        .rsv_req_o(rsv_req[w]),
        .rsv_gnt_i(rsv_gnt[w]),
        .cell_req_o(cell_req[w]),
        .cell_gnt_i(cell_gnt[w]),
        .cell_i(alloc_cell),
        .lw_req_o(lw_req[w]),
        .lw_addr_o(lw_addr[w]),
        .lw_data_o(lw_data[w]),
        .lw_gnt_i(lw_gnt[w]),
        .dw_req_o(dw_req[w]),
        .dw_addr_o(dw_addr[w]),
        .dw_data_o(dw_data[w]),
        .dw_gnt_i(dw_gnt[w]),
        .free_vld_o(rel_vld[REL_WR+w]),
        .free_rdy_i(rel_rdy[REL_WR+w]),
        .free_o(rel[REL_WR+w]),
        .sram_vld_o(sram_vld[SC_TXW+w]),
        .sram_o(sram_req[SC_TXW+w]),
        .sram_gnt_i(sram_gnt[SC_TXW+w]),
        .lk_req_o(lk_req_w[w]),
        .lk_vl_o(lk_vl_w[w]),
        .lk_gnt_i((w != W_BE) && lk_gnt[LK]),
        .lk_rvld_i((w != W_BE) && lk_rvld[LK]),
        .lk_rdata_i(lk_rdata),
        .sn_req_o(sn_req_w[w]),
        .sn_vl_o(sn_vl_w[w]),
        .sn_gnt_i((w != W_BE) && sn_gnt[LK]),
        .sn_rvld_i((w != W_BE) && sn_rvld[LK]),
        .sn_i(sn),
        .adm_vld_o(adm_vld[w]),
        .adm_rdy_i(adm_rdy[w]),
        .adm_o(adm[w]),
        .vlevt_vld_o(wr_evt_vld[w]),
        .vlevt_rdy_i(wr_evt_rdy[w]),
        .vlevt_o(wr_evt[w]),
        .qdrop_o(wr_qdrop[w]),
        .vl_range_drop_o(wr_vl_drop[w])
    );
  end
  assign rsv_pool[NUM_TXW-1:0] = {
    km_pool_t'(POOL_TX_BE), km_pool_t'(POOL_TX_RC), km_pool_t'(POOL_TX_TT)
  };
  assign lk_req = lk_req_w[1:0];
  assign lk_vl = lk_vl_w[1:0];
  assign sn_req = sn_req_w[1:0];
  assign sn_vl = sn_vl_w[1:0];

  // RC frames go to the shaper, with TT frames a commit moves to RC; TT and BE to the
  // distributor. The source holds until the shaper takes its descriptor.
  logic shp_sel_rcd_q;
  logic shp_busy_q;
  logic shp_sel_rcd;

  assign shp_sel_rcd = shp_busy_q ? shp_sel_rcd_q : (rcd_vld && !adm_vld[W_RC]);
  assign buf_shp_desc_vld_o = shp_sel_rcd ? rcd_vld : adm_vld[W_RC];
  assign buf_shp_desc_o = shp_sel_rcd ? rcd : adm[W_RC];
  assign adm_rdy[W_RC] = !shp_sel_rcd && shp_buf_desc_rdy_i;
  assign rcd_rdy = shp_sel_rcd && shp_buf_desc_rdy_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shp_busy_q <= 1'b0;
      shp_sel_rcd_q <= 1'b0;
    end else begin
      shp_busy_q <= buf_shp_desc_vld_o && !shp_buf_desc_rdy_i;
      shp_sel_rcd_q <= shp_sel_rcd;
    end
  end

  // ---------------------------------------------------------------- distributor
  logic         [NUM_CH-1:0] push_vld;
  logic         [NUM_CH-1:0] push_rdy;
  km_txq_push_t              push;
  logic                      dist_evt_vld;
  logic                      dist_evt_rdy;
  km_vl_evt_t                dist_evt;

  km_buf_dist u_dist (
      .clk(clk),
      .rst_n(rst_n),
      .tt_vld_i(adm_vld[W_TT]),
      .tt_rdy_o(adm_rdy[W_TT]),
      .tt_i(adm[W_TT]),
      .be_vld_i(adm_vld[W_BE]),
      .be_rdy_o(adm_rdy[W_BE]),
      .be_i(adm[W_BE]),
      .rel_vld_i(shp_buf_rel_vld_i),
      .rel_rdy_o(buf_shp_rel_rdy_o),
      .rel_i(shp_buf_rel_i),
      .rel_drop_i(shp_buf_rel_drop_i),
      .push_vld_o(push_vld),
      .push_rdy_i(push_rdy),
      .push_o(push),
      .lock_vld_i(lock_vld),
      .lock_vl_i(lock_vl),
      .tt_busy_o(dist_tt_busy),
      .tt_vl_o(dist_tt_vl),
      .free_vld_o(rel_vld[REL_DIST]),
      .free_rdy_i(rel_rdy[REL_DIST]),
      .free_o(rel[REL_DIST]),
      .vlevt_vld_o(dist_evt_vld),
      .vlevt_rdy_i(dist_evt_rdy),
      .vlevt_o(dist_evt)
  );

  // ---------------------------------------------------------------- per channel: queues, reader, RX writer
  logic [NUM_CH-1:0]      rxw_busy;
  logic [NUM_CH-1:0][3:0] txq_qdrop;
  logic [NUM_CH-1:0][1:0] txq_ttflush;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic       job_vld;
    logic       job_rdy;
    km_rd_job_t job;
    /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
    logic       done_ovf;
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
    logic       rx_lost;
    /* verilator lint_on UNUSEDSIGNAL */

    km_buf_txq #(
        .CH(c)
    ) u_txq (
        .clk(clk),
        .rst_n(rst_n),
        .host_all_regs_i(host_all_regs_i),
        .push_vld_i(push_vld[c]),
        .push_rdy_o(push_rdy[c]),
        .push_i(push),
        .flush_vld_i(flush_vld[c]),
        .flush_rdy_o(flush_rdy[c]),
        .flush_vl_i(flush_vl),
        .stl_vld_i(stl_vld[c]),
        .stl_rdy_o(stl_rdy[c]),
        .stl_i(stl_req[c]),
        .stl_rsp_vld_o(stl_rsp_vld[c]),
        .stl_row_o(stl_row[c]),
        .pop_hold_i(pop_hold[c]),
        .pop_old_i(pop_old[c]),
        .epoch_i(epoch),
        .qhead_o(buf_sch_qhead_o[c]),
        .ttpop_vld_i(sch_buf_ttpop_vld_i[c]),
        .ttpop_rdy_o(buf_sch_ttpop_rdy_o[c]),
        .ttpop_i(sch_buf_ttpop_i[c]),
        .ttpop_rsp_vld_o(buf_sch_ttpop_rsp_vld_o[c]),
        .ttpop_rsp_o(buf_sch_ttpop_rsp_o[c]),
        .cmd_vld_i(sch_buf_cmd_vld_i[c]),
        .cmd_rdy_o(buf_sch_cmd_rdy_o[c]),
        .cmd_i(sch_buf_cmd_i[c]),
        .done_vld_i(txm_buf_done_vld_i[c]),
        .done_i(txm_buf_done_i[c]),
        .job_vld_o(job_vld),
        .job_rdy_i(job_rdy),
        .job_o(job),
        .rel_vld_o(rel_vld[c]),
        .rel_rdy_i(rel_rdy[c]),
        .rel_o(rel[c]),
        .qdrop_cnt_o(txq_qdrop[c]),
        .ttflush_cnt_o(txq_ttflush[c]),
        .done_ovf_o(done_ovf)
    );

    km_buf_rd u_rd (
        .clk(clk),
        .rst_n(rst_n),
        .job_vld_i(job_vld),
        .job_rdy_o(job_rdy),
        .job_i(job),
        .dr_req_o(dr_req[c]),
        .dr_addr_o(dr_addr[c]),
        .dr_gnt_i(dr_gnt[c]),
        .dr_rvld_i(dr_rvld[c]),
        .dr_rdata_i(dr_rdata),
        .beat_vld_o(buf_sch_beat_vld_o[c]),
        .beat_rdy_i(sch_buf_beat_rdy_i[c]),
        .beat_o(buf_sch_beat_o[c]),
        .meta_o(buf_sch_meta_o[c]),
        .sram_vld_o(sram_vld[SC_RD+c]),
        .sram_o(sram_req[SC_RD+c]),
        .sram_gnt_i(sram_gnt[SC_RD+c]),
        .sram_rvld_i(sram_rvld[SC_RD+c]),
        .sram_rbank_i(sram_rbank[SC_RD+c]),
        .sram_rdata_i(sram_rdata),
        .lr_req_o(lr_req[c]),
        .lr_addr_o(lr_addr[c]),
        .lr_gnt_i(lr_gnt[c]),
        .lr_rvld_i(lr_rvld[c]),
        .lr_rdata_i(lr_rdata)
    );

    km_buf_rxw u_rxw (
        .clk(clk),
        .rst_n(rst_n),
        .init_done_i(cells_init_done),
        .rsv_vld_i(ing_buf_rsv_vld_i[c]),
        .rsv_i(ing_buf_rsv_i[c]),
        .rsv_ack_o(buf_ing_rsv_ack_o[c]),
        .rsv_rsp_o(buf_ing_rsv_rsp_o[c]),
        .wr_vld_i(ing_buf_wr_vld_i[c]),
        .wr_i(ing_buf_wr_i[c]),
        .fin_vld_i(ing_buf_fin_vld_i[c]),
        .fin_i(ing_buf_fin_i[c]),
        .rsv_req_o(rsv_req[NUM_TXW+c]),
        .rsv_pool_o(rsv_pool[NUM_TXW+c]),
        .rsv_gnt_i(rsv_gnt[NUM_TXW+c]),
        .rsv_ok_i(rsv_ok),
        .cell_req_o(cell_req[NUM_TXW+c]),
        .cell_gnt_i(cell_gnt[NUM_TXW+c]),
        .cell_i(alloc_cell),
        .lw_req_o(lw_req[NUM_TXW+c]),
        .lw_addr_o(lw_addr[NUM_TXW+c]),
        .lw_data_o(lw_data[NUM_TXW+c]),
        .lw_gnt_i(lw_gnt[NUM_TXW+c]),
        .dw_req_o(dw_req[NUM_TXW+c]),
        .dw_addr_o(dw_addr[NUM_TXW+c]),
        .dw_data_o(dw_data[NUM_TXW+c]),
        .dw_gnt_i(dw_gnt[NUM_TXW+c]),
        .free_vld_o(rel_vld[REL_WR+NUM_TXW+c]),
        .free_rdy_i(rel_rdy[REL_WR+NUM_TXW+c]),
        .free_o(rel[REL_WR+NUM_TXW+c]),
        .sram_vld_o(sram_vld[SC_RXW+c]),
        .sram_o(sram_req[SC_RXW+c]),
        .sram_gnt_i(sram_gnt[SC_RXW+c]),
        .busy_o(rxw_busy[c]),
        .lost_o(rx_lost)
    );
  end

  // ---------------------------------------------------------------- RX queues and host readers
  km_buf_rxq u_rxq (
      .clk(clk),
      .rst_n(rst_n),
      .red_vld_i(red_buf_vld_i),
      .red_rdy_o(buf_red_rdy_o),
      .red_i(red_buf_i),
      .rxw_busy_i(rxw_busy),
      .rx_vld_o(buf_host_rx_vld_o),
      .rx_rdy_i(host_buf_rx_rdy_i),
      .rx_o(buf_host_rx_o),
      .free_vld_o(rel_vld[REL_RXQ]),
      .free_rdy_i(rel_rdy[REL_RXQ]),
      .free_o(rel[REL_RXQ]),
      .sram_vld_o(sram_vld[SC_HRD+:NUM_HRD]),
      .sram_o(sram_req[SC_HRD+:NUM_HRD]),
      .sram_gnt_i(sram_gnt[SC_HRD+:NUM_HRD]),
      .sram_rvld_i(sram_rvld[SC_HRD+:NUM_HRD]),
      .sram_rbank_i(sram_rbank[SC_HRD+:NUM_HRD]),
      .sram_rdata_i(sram_rdata),
      .lr_req_o(lr_req[NUM_CH+:NUM_HRD]),
      .lr_addr_o(lr_addr[NUM_CH+:NUM_HRD]),
      .lr_gnt_i(lr_gnt[NUM_CH+:NUM_HRD]),
      .lr_rvld_i(lr_rvld[NUM_CH+:NUM_HRD]),
      .lr_rdata_i(lr_rdata)
  );

  // ---------------------------------------------------------------- VL events, one per cycle
  localparam int NUM_ESRC = 3;  // tt writer, rc writer, distributor
  logic       [NUM_ESRC-1:0] esrc_vld;
  logic       [NUM_ESRC-1:0] esrc_gnt;
  km_vl_evt_t [NUM_ESRC-1:0] esrc_evt;

  assign esrc_vld = {dist_evt_vld, wr_evt_vld[W_RC], wr_evt_vld[W_TT]};
  assign esrc_evt = {dist_evt, wr_evt[W_RC], wr_evt[W_TT]};
  assign wr_evt_rdy = {1'b0, esrc_gnt[1], esrc_gnt[0]};
  assign dist_evt_rdy = esrc_gnt[2];

  km_buf_rr #(
      .N(NUM_ESRC)
  ) u_evt_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (esrc_vld),
      .adv  (1'b1),
      .gnt  (esrc_gnt)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_sta_vlevt_o <= '0;
    end else begin
      buf_sta_vlevt_o <= '0;
      for (int s = 0; s < NUM_ESRC; s++) begin
        if (esrc_gnt[s]) begin
          buf_sta_vlevt_o.vld <= 1'b1;
          buf_sta_vlevt_o.ctr <= esrc_evt[s].ctr;
          buf_sta_vlevt_o.vl  <= esrc_evt[s].vl;
        end
      end
    end
  end

  // host frames with an out-of-range VL field: no VL to count on, so channel 0's port counters
  logic [1:0] vl_drop_pend_q;
  logic [2:0] vl_drop_nxt;
  assign vl_drop_nxt = {1'b0, vl_drop_pend_q} + 3'(wr_vl_drop[W_TT]) + 3'(wr_vl_drop[W_RC]) -
      3'(vl_drop_pend_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vl_drop_pend_q <= '0;
    else vl_drop_pend_q <= vl_drop_nxt[2] ? '1 : vl_drop_nxt[1:0];
  end

  // ---------------------------------------------------------------- port events: pending counts drain one per cycle
  for (genvar c = 0; c < NUM_CH; c++) begin : g_evt
    logic [QEVT_W-1:0] qdrop_pend_q;
    logic [QEVT_W-1:0] flush_pend_q;
    logic [  QEVT_W:0] qdrop_nxt;
    logic [  QEVT_W:0] flush_nxt;

    assign qdrop_nxt = {1'b0, qdrop_pend_q} + (QEVT_W + 1)'(txq_qdrop[c]) +
        (QEVT_W + 1)'(wr_qdrop[W_BE][c]) - (QEVT_W + 1)'(qdrop_pend_q != '0);
    assign flush_nxt = {1'b0, flush_pend_q} + (QEVT_W + 1)'(txq_ttflush[c]) -
        (QEVT_W + 1)'(flush_pend_q != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qdrop_pend_q <= '0;
        flush_pend_q <= '0;
      end else begin
        // saturate: a burst beyond the counter loses counts, never wraps
        qdrop_pend_q <= qdrop_nxt[QEVT_W] ? '1 : qdrop_nxt[QEVT_W-1:0];
        flush_pend_q <= flush_nxt[QEVT_W] ? '1 : flush_nxt[QEVT_W-1:0];
      end
    end

    always_comb begin
      buf_sta_evt_o[c] = '0;
      buf_sta_evt_o[c].q_drop = (qdrop_pend_q != '0);
      buf_sta_evt_o[c].tt_flush = (flush_pend_q != '0);
      buf_sta_evt_o[c].tx_vl_drop = (c == 0) && (vl_drop_pend_q != '0);
    end
  end

endmodule
