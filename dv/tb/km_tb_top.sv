// Kintamani-MAC top-level testbench: clocks with ppm offsets, reset, Wishbone master, six
// Avalon-ST host ports, XGMII/GMII/MII PHY models per channel, watchdog; the C side runs the test.
module km_tb_top;
  timeunit 1ns; timeprecision 1fs;
  import km_pkg::*;
  import km_tb_dpi_pkg::*;

  localparam real CORE_NS = 2.0;
  localparam real WB_NS = 5.0;
  localparam real XGMII_NS = 6.4;
  localparam real GMII_NS = 8.0;
  localparam real MII_NS = 40.0;
  localparam int CLK_ID_CORE = 0;
  localparam int CLK_ID_WB = 1;
  localparam int RESET_CYCLES = 50;

  // ---------------------------------------------------------------- clocks and reset
  logic clk_core;
  logic clk_wb;
  logic rst_n;
  logic [NUM_CH-1:0] xgmii_tx_clk, xgmii_rx_clk, gmii_tx_clk, gmii_rx_clk, mii_tx_clk, mii_rx_clk;

  km_tb_clk #(
      .PERIOD_NS(CORE_NS),
      .ID(CLK_ID_CORE)
  ) u_clk_core (
      .clk(clk_core)
  );
  km_tb_clk #(
      .PERIOD_NS(WB_NS),
      .ID(CLK_ID_WB)
  ) u_clk_wb (
      .clk(clk_wb)
  );

  for (genvar c = 0; c < NUM_CH; c++) begin : g_phy_clk
    km_tb_clk #(
        .PERIOD_NS(XGMII_NS),
        .ID(phy_clk_id(c, 0, 0))
    ) u_xgmii_tx (
        .clk(xgmii_tx_clk[c])
    );
    km_tb_clk #(
        .PERIOD_NS(XGMII_NS),
        .ID(phy_clk_id(c, 0, 1))
    ) u_xgmii_rx (
        .clk(xgmii_rx_clk[c])
    );
    km_tb_clk #(
        .PERIOD_NS(GMII_NS),
        .ID(phy_clk_id(c, 1, 0))
    ) u_gmii_tx (
        .clk(gmii_tx_clk[c])
    );
    km_tb_clk #(
        .PERIOD_NS(GMII_NS),
        .ID(phy_clk_id(c, 1, 1))
    ) u_gmii_rx (
        .clk(gmii_rx_clk[c])
    );
    km_tb_clk #(
        .PERIOD_NS(MII_NS),
        .ID(phy_clk_id(c, 2, 0))
    ) u_mii_tx (
        .clk(mii_tx_clk[c])
    );
    km_tb_clk #(
        .PERIOD_NS(MII_NS),
        .ID(phy_clk_id(c, 2, 1))
    ) u_mii_rx (
        .clk(mii_rx_clk[c])
    );
  end

  int reset_left = RESET_CYCLES;

  function automatic void km_tb_reset_req(input int cycles);
    reset_left = cycles;
  endfunction
  export "DPI-C" function km_tb_reset_req;

  always @(posedge clk_core) begin
    if (reset_left > 0) reset_left--;
  end
  // power-on: rst_n starts high and falls before the first clock edge, so the asynchronous
  // resets see an edge
  logic por_done = 1'b0;
  initial #0.5 por_done = 1'b1;
  assign rst_n = !por_done || reset_left == 0;

  // ---------------------------------------------------------------- DUT
  logic wb_cyc, wb_stb, wb_we, wb_ack, wb_err, wb_stall, irq;
  logic [19:2] wb_adr;
  logic [31:0] wb_dat_w, wb_dat_r;
  logic [3:0] wb_sel;

  logic [2:0][63:0] tx_data;
  logic [2:0] tx_valid, tx_ready, tx_sop, tx_eop;
  logic [2:0][ 2:0] tx_empty;
  logic [2:0][15:0] tx_channel;
  logic [2:0][63:0] rx_data, rx_ts;
  logic [2:0] rx_valid, rx_ready, rx_sop, rx_eop;
  logic [2:0][ 2:0] rx_empty;
  logic [2:0][ 1:0] rx_channel;
  logic [2:0][15:0] rx_vl;

  logic [NUM_CH-1:0][63:0] xgmii_txd, xgmii_rxd;
  logic [NUM_CH-1:0][7:0] xgmii_txc, xgmii_rxc, gmii_txd, gmii_rxd;
  logic [NUM_CH-1:0] gmii_tx_en, gmii_tx_er, gmii_rx_dv, gmii_rx_er;
  logic [NUM_CH-1:0][3:0] mii_txd, mii_rxd;
  logic [NUM_CH-1:0] mii_tx_en, mii_tx_er, mii_rx_dv, mii_rx_er;

  km_top u_dut (
      .clk_core            (clk_core),
      .rst_n               (rst_n),
      .clk_wb              (clk_wb),
      .wb_cyc_i            (wb_cyc),
      .wb_stb_i            (wb_stb),
      .wb_we_i             (wb_we),
      .wb_adr_i            (wb_adr),
      .wb_dat_i            (wb_dat_w),
      .wb_sel_i            (wb_sel),
      .wb_dat_o            (wb_dat_r),
      .wb_ack_o            (wb_ack),
      .wb_err_o            (wb_err),
      .wb_stall_o          (wb_stall),
      .irq_o               (irq),
      .avst_tx_tt_data_i   (tx_data[KM_CLS_TT]),
      .avst_tx_tt_valid_i  (tx_valid[KM_CLS_TT]),
      .avst_tx_tt_ready_o  (tx_ready[KM_CLS_TT]),
      .avst_tx_tt_sop_i    (tx_sop[KM_CLS_TT]),
      .avst_tx_tt_eop_i    (tx_eop[KM_CLS_TT]),
      .avst_tx_tt_empty_i  (tx_empty[KM_CLS_TT]),
      .avst_tx_tt_channel_i(tx_channel[KM_CLS_TT]),
      .avst_tx_rc_data_i   (tx_data[KM_CLS_RC]),
      .avst_tx_rc_valid_i  (tx_valid[KM_CLS_RC]),
      .avst_tx_rc_ready_o  (tx_ready[KM_CLS_RC]),
      .avst_tx_rc_sop_i    (tx_sop[KM_CLS_RC]),
      .avst_tx_rc_eop_i    (tx_eop[KM_CLS_RC]),
      .avst_tx_rc_empty_i  (tx_empty[KM_CLS_RC]),
      .avst_tx_rc_channel_i(tx_channel[KM_CLS_RC]),
      .avst_tx_be_data_i   (tx_data[KM_CLS_BE]),
      .avst_tx_be_valid_i  (tx_valid[KM_CLS_BE]),
      .avst_tx_be_ready_o  (tx_ready[KM_CLS_BE]),
      .avst_tx_be_sop_i    (tx_sop[KM_CLS_BE]),
      .avst_tx_be_eop_i    (tx_eop[KM_CLS_BE]),
      .avst_tx_be_empty_i  (tx_empty[KM_CLS_BE]),
      .avst_tx_be_channel_i(tx_channel[KM_CLS_BE]),
      .avst_rx_tt_data_o   (rx_data[KM_CLS_TT]),
      .avst_rx_tt_valid_o  (rx_valid[KM_CLS_TT]),
      .avst_rx_tt_ready_i  (rx_ready[KM_CLS_TT]),
      .avst_rx_tt_sop_o    (rx_sop[KM_CLS_TT]),
      .avst_rx_tt_eop_o    (rx_eop[KM_CLS_TT]),
      .avst_rx_tt_empty_o  (rx_empty[KM_CLS_TT]),
      .avst_rx_tt_channel_o(rx_channel[KM_CLS_TT]),
      .avst_rx_tt_vl_o     (rx_vl[KM_CLS_TT]),
      .avst_rx_tt_ts_o     (rx_ts[KM_CLS_TT]),
      .avst_rx_rc_data_o   (rx_data[KM_CLS_RC]),
      .avst_rx_rc_valid_o  (rx_valid[KM_CLS_RC]),
      .avst_rx_rc_ready_i  (rx_ready[KM_CLS_RC]),
      .avst_rx_rc_sop_o    (rx_sop[KM_CLS_RC]),
      .avst_rx_rc_eop_o    (rx_eop[KM_CLS_RC]),
      .avst_rx_rc_empty_o  (rx_empty[KM_CLS_RC]),
      .avst_rx_rc_channel_o(rx_channel[KM_CLS_RC]),
      .avst_rx_rc_vl_o     (rx_vl[KM_CLS_RC]),
      .avst_rx_rc_ts_o     (rx_ts[KM_CLS_RC]),
      .avst_rx_be_data_o   (rx_data[KM_CLS_BE]),
      .avst_rx_be_valid_o  (rx_valid[KM_CLS_BE]),
      .avst_rx_be_ready_i  (rx_ready[KM_CLS_BE]),
      .avst_rx_be_sop_o    (rx_sop[KM_CLS_BE]),
      .avst_rx_be_eop_o    (rx_eop[KM_CLS_BE]),
      .avst_rx_be_empty_o  (rx_empty[KM_CLS_BE]),
      .avst_rx_be_channel_o(rx_channel[KM_CLS_BE]),
      .avst_rx_be_vl_o     (rx_vl[KM_CLS_BE]),
      .avst_rx_be_ts_o     (rx_ts[KM_CLS_BE]),
      .xgmii_tx_clk_i      (xgmii_tx_clk),
      .xgmii_txd_o         (xgmii_txd),
      .xgmii_txc_o         (xgmii_txc),
      .xgmii_rx_clk_i      (xgmii_rx_clk),
      .xgmii_rxd_i         (xgmii_rxd),
      .xgmii_rxc_i         (xgmii_rxc),
      .gmii_tx_clk_i       (gmii_tx_clk),
      .gmii_txd_o          (gmii_txd),
      .gmii_tx_en_o        (gmii_tx_en),
      .gmii_tx_er_o        (gmii_tx_er),
      .gmii_rx_clk_i       (gmii_rx_clk),
      .gmii_rxd_i          (gmii_rxd),
      .gmii_rx_dv_i        (gmii_rx_dv),
      .gmii_rx_er_i        (gmii_rx_er),
      .mii_tx_clk_i        (mii_tx_clk),
      .mii_txd_o           (mii_txd),
      .mii_tx_en_o         (mii_tx_en),
      .mii_tx_er_o         (mii_tx_er),
      .mii_rx_clk_i        (mii_rx_clk),
      .mii_rxd_i           (mii_rxd),
      .mii_rx_dv_i         (mii_rx_dv),
      .mii_rx_er_i         (mii_rx_er)
  );

  // ---------------------------------------------------------------- host side
  // +wb_live_reset: the master runs through the block's reset once the reset has held 4 WB
  // cycles (the slave's outputs are reset by then), so requests meet the reset
  bit wb_live_reset;
  int wb_rst_cycles = 0;
  initial wb_live_reset = $test$plusargs("wb_live_reset");
  always @(posedge clk_wb) wb_rst_cycles <= rst_n ? 0 : wb_rst_cycles + 1;

  km_tb_wb u_wb (
      .clk  (clk_wb),
      .rst_n(rst_n || (wb_live_reset && wb_rst_cycles >= 4)),
      .cyc  (wb_cyc),
      .stb  (wb_stb),
      .we   (wb_we),
      .adr  (wb_adr),
      .dat_o(wb_dat_w),
      .sel  (wb_sel),
      .dat_i(wb_dat_r),
      .ack  (wb_ack),
      .err  (wb_err),
      .stall(wb_stall)
  );

  function automatic void km_tb_wb_push(input int we, input int addr, input int data,
                                        input int tag);
    u_wb.push(we, addr, data, tag);
  endfunction
  export "DPI-C" function km_tb_wb_push;

  for (genvar k = 0; k < 3; k++) begin : g_host
    km_tb_avst_src #(
        .CLS(k)
    ) u_src (
        .clk    (clk_core),
        .rst_n  (rst_n),
        .data   (tx_data[k]),
        .valid  (tx_valid[k]),
        .ready  (tx_ready[k]),
        .sop    (tx_sop[k]),
        .eop    (tx_eop[k]),
        .empty  (tx_empty[k]),
        .channel(tx_channel[k])
    );
    km_tb_avst_sink #(
        .CLS(k)
    ) u_sink (
        .clk    (clk_core),
        .rst_n  (rst_n),
        .data   (rx_data[k]),
        .valid  (rx_valid[k]),
        .ready  (rx_ready[k]),
        .sop    (rx_sop[k]),
        .eop    (rx_eop[k]),
        .empty  (rx_empty[k]),
        .channel(rx_channel[k]),
        .vl     (rx_vl[k]),
        .ts     (rx_ts[k])
    );
  end

  // ---------------------------------------------------------------- PHY models
  for (genvar c = 0; c < NUM_CH; c++) begin : g_phy
    km_tb_xgmii #(
        .CH(c)
    ) u_xgmii (
        .rst_n (rst_n),
        .tx_clk(xgmii_tx_clk[c]),
        .txd   (xgmii_txd[c]),
        .txc   (xgmii_txc[c]),
        .rx_clk(xgmii_rx_clk[c]),
        .rxd   (xgmii_rxd[c]),
        .rxc   (xgmii_rxc[c])
    );
    km_tb_gmii #(
        .CH(c)
    ) u_gmii (
        .rst_n (rst_n),
        .tx_clk(gmii_tx_clk[c]),
        .txd   (gmii_txd[c]),
        .tx_en (gmii_tx_en[c]),
        .tx_er (gmii_tx_er[c]),
        .rx_clk(gmii_rx_clk[c]),
        .rxd   (gmii_rxd[c]),
        .rx_dv (gmii_rx_dv[c]),
        .rx_er (gmii_rx_er[c])
    );
    km_tb_mii #(
        .CH(c)
    ) u_mii (
        .rst_n (rst_n),
        .tx_clk(mii_tx_clk[c]),
        .txd   (mii_txd[c]),
        .tx_en (mii_tx_en[c]),
        .tx_er (mii_tx_er[c]),
        .rx_clk(mii_rx_clk[c]),
        .rxd   (mii_rxd[c]),
        .rx_dv (mii_rx_dv[c]),
        .rx_er (mii_rx_er[c])
    );
  end

  // ---------------------------------------------------------------- local time of the block
  // With KM_TB_TIME_PATH the time base's broadcast is probed; without it the time is estimated
  // as 2 ns per core cycle from reset (free-running role only).
`ifdef KM_TB_TIME_PATH
  km_time_t probe;
  assign probe = `KM_TB_TIME_PATH;
  localparam int HAVE_PROBE = 1;
`else
  km_time_t probe;
  longint   est_cycles;
  always @(posedge clk_core) est_cycles <= rst_n ? est_cycles + 1 : 0;
  always_comb begin
    probe = '0;
    probe.ns = km_ns_t'(2 * est_cycles);
  end
  localparam int HAVE_PROBE = 0;
`endif

`ifdef KM_TB_TIME_PATH
  // commit swaps, with the time base's sync_ok in the swap cycle: a case can require a swap
  // without synchronization (loss after the point of no return)
  always @(posedge clk_core)
    if (rst_n && u_dut.host_all_bank.swap)
      km_tb_swap_seen(int'(probe.sync_ok));
`endif

  // sampled after the edge's updates: the value the block holds for this core cycle
  real last_edge;
  always @(negedge clk_core) begin
    core_period_ns = 2.0 * ($realtime - last_edge);
    last_edge = $realtime;
    core_edge_ns = $realtime - core_period_ns / 2.0;
    core_edge_dut = real'(probe.ns) + real'(probe.frac) / 65536.0;
  end

  // local time is strictly increasing and never loaded (checked once the time base is out of
  // its synchronized reset)
  int up_cycles;
  always @(posedge clk_core) up_cycles <= !rst_n ? 0 : up_cycles < 64 ? up_cycles + 1 : up_cycles;
  assert property (@(posedge clk_core) disable iff (!rst_n || up_cycles < 64 || HAVE_PROBE == 0)
                   {probe.ns, probe.frac} > $past(
      {probe.ns, probe.frac}
  ))
  else $error("local time did not increase");

  // irq_o to the C side on each change, as the host sees it on clk_wb
  logic irq_seen = 1'b0;
  always @(posedge clk_wb) begin
    if (irq !== irq_seen) begin
      irq_seen <= irq;
      km_tb_irq(int'(irq === 1'b1), dut_now());
    end
  end

  // statistics read latency under load (+tbus_mon)
  km_tb_tbus_mon u_tbus_mon (
      .clk  (clk_core),
      .rst_n(rst_n),
      .req  (u_dut.host_all_tbus),
      .rsp  (u_dut.sta_host_tbus)
  );

  // VL-table reads on the OR-ed response bus against TBUS_TIMEOUT (+vl_tbus_mon)
  km_tb_tbus_mon #(
      .WATCH_VL(1'b1),
      .ACK_MAX (km_pkg::TBUS_TIMEOUT)
  ) u_tbus_mon_vl (
      .clk  (clk_core),
      .rst_n(rst_n),
      .req  (u_dut.host_all_tbus),
      .rsp  (u_dut.all_host_tbus)
  );

  // each abort's window, from the cut frame's stream end to its requeued head (km_tb_preempt.c);
  // it reads scheduler internals, which a netlist does not keep
`ifndef KM_GATE_NETLIST
  for (genvar c = 0; c < NUM_CH; c++) begin : g_preempt_mon
    km_tb_preempt_mon #(
        .CH(c)
    ) u_preempt_mon (
        .clk        (clk_core),
        .rst_n      (u_dut.rst_core_n),
        .beat_vld   (u_dut.sch_txm_beat_vld[c]),
        .beat_rdy   (u_dut.txm_sch_beat_rdy[c]),
        .beat       (u_dut.sch_txm_beat[c]),
        .meta       (u_dut.sch_txm_meta[c]),
        .abort      (u_dut.sch_txm_abort[c]),
        .done_vld   (u_dut.txm_all_done_vld[c]),
        .done       (u_dut.txm_all_done[c]),
        .qhead      (u_dut.buf_sch_qhead[c]),
        .pop_rsp_vld(u_dut.buf_sch_ttpop_rsp_vld[c]),
        .pop_rsp    (u_dut.buf_sch_ttpop_rsp[c]),
        .decide     (u_dut.g_ch[c].u_tt_sched.decide),
        .go_held    (u_dut.g_ch[c].u_tt_sched.go_held),
        .go_drop    (u_dut.g_ch[c].u_tt_sched.go_drop),
        .go_lower   (u_dut.g_ch[c].u_tt_sched.go_lower),
        .pick       (u_dut.g_ch[c].u_tt_sched.pick),
        .lower_room (u_dut.g_ch[c].u_tt_sched.lower_room),
        .run_arb    (u_dut.g_ch[c].u_tt_sched.run_arb),
        .cand_stable(u_dut.g_ch[c].u_tt_sched.cand_stable),
        .fit        (u_dut.g_ch[c].u_tt_sched.fit),
        .commit_fit (u_dut.g_ch[c].u_tt_sched.commit_fit),
        .preempt_fit(u_dut.g_ch[c].u_tt_sched.preempt_fit),
        .hol_exp    (u_dut.g_ch[c].u_tt_sched.hol_exp),
        .paused     (u_dut.txm_sch_paused[c])
    );
  end
`endif

  // ---------------------------------------------------------------- test control
  string test_name, case_path, outdir, meas_name;
  int seed, meas_rate, max_cycles;
  longint core_cycle;
  int done;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb";
    if (!$value$plusargs("case=%s", case_path)) case_path = "";
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("measure=%s", meas_name)) meas_name = "";
    if (!$value$plusargs("measure_rate=%d", meas_rate)) meas_rate = 0;
    $display("tb: configuration %s, %0d channels, %0d VLs", CFG_NAME, NUM_CH, NUM_VL);
    if (km_tb_init(
            test_name,
            case_path,
            outdir,
            seed,
            NUM_CH,
            NUM_VL,
            NUM_SCHED,
            NUM_ACC,
            BUF_BYTES,
            HAVE_PROBE
        ) != 0) begin
      $display("TEST FAILED: set-up");
      $finish;
    end
    max_cycles = km_tb_max_cycles();
    if ($value$plusargs("max_cycles=%d", max_cycles));
  end

  always @(posedge clk_core) begin
    core_cycle <= core_cycle + 1;
    if (done == 0 && core_cycle > 2) begin
      if (km_tb_tick(
              core_cycle,
              $realtime,
              dut_now(),
              int'(probe.cc_valid),
              int'(probe.cc_num),
              longint'(probe.cc_start),
              int'(probe.ic_valid),
              int'(probe.ic_num),
              longint'(probe.ic_start),
              int'(rst_n)
          ) != 0) begin
        done = 1;
        finish_test();
      end else if (core_cycle > longint'(max_cycles)) begin
        done = 1;
        void'(km_tb_final(meas_name, meas_rate));
        $display("TEST FAILED: watchdog (%0d core cycles)", max_cycles);
        $finish;
      end
    end
  end

  task automatic finish_test();
    int errors;
    errors = km_tb_final(meas_name, meas_rate);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial begin
    core_cycle = 0;
    done = 0;
    last_edge = 0.0;
  end
endmodule
