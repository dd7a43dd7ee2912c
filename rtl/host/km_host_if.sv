// Host interface: Wishbone B4 pipelined slave on clk_wb with its clock crossing, register file,
// table bus, bank control and commit, interrupts, Avalon-ST port stages.
module km_host_if
  import km_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Wishbone B4 pipelined, clk_wb domain
    input  logic                         clk_wb,
    input  logic                         rst_wb_n,
    input  logic                         wb_cyc_i,
    input  logic                         wb_stb_i,
    input  logic                         wb_we_i,
    input  logic            [      19:2] wb_adr_i,
    input  logic            [      31:0] wb_dat_i,
    input  logic            [       3:0] wb_sel_i,
    output logic            [      31:0] wb_dat_o,
    output logic                         wb_ack_o,
    output logic                         wb_err_o,
    output logic                         wb_stall_o,
    output logic                         irq_o,
    // Avalon-ST ports, clk_core: 0 tt, 1 rc, 2 be
    input  logic            [       2:0] avst_tx_vld_i,
    output logic            [       2:0] avst_tx_rdy_o,
    input  km_avst_tx_t     [       2:0] avst_tx_i,
    output logic            [       2:0] avst_rx_vld_o,
    input  logic            [       2:0] avst_rx_rdy_i,
    output km_avst_rx_t     [       2:0] avst_rx_o,
    // buffer side of the same streams
    output logic            [       2:0] host_buf_tx_vld_o,
    input  logic            [       2:0] buf_host_tx_rdy_i,
    output km_avst_tx_t     [       2:0] host_buf_tx_o,
    input  logic            [       2:0] buf_host_rx_vld_i,
    output logic            [       2:0] host_buf_rx_rdy_o,
    input  km_avst_rx_t     [       2:0] buf_host_rx_i,
    // configuration to every unit
    output km_regs_t                     host_all_regs_o,
    output km_bank_t                     host_all_bank_o,
    output km_rate_e        [NUM_CH-1:0] host_all_rate_o,
    output km_rate_e        [NUM_CH-1:0] host_all_rate_next_o,    // bank active after the commit
    output km_tbus_req_t                 host_all_tbus_o,
    input  km_tbus_rsp_t                 all_host_tbus_i,         // OR of every owner's response
    input  logic                         buf_host_init_done_i,    // tables cleared after reset
    input  logic                         buf_host_settle_busy_i,  // commit settle pass runs
    input  logic                         sch_host_old_busy_i,     // retired-bank TT entry held
    input  logic                         vlt_host_old_busy_i,     // VL lookup queued on a retired bank
    // status
    input  km_time_t                     time_all_time_i,
    input  km_sync_status_t              sync_all_status_i,
    input  km_irq_src_t                  all_host_irq_i
);

  localparam int NUM_STREAM = 3;  // tt, rc, be
  localparam int IRQ_W = $bits(km_irq_src_t);
  localparam int AVST_TX_W = $bits(km_avst_tx_t);
  localparam int AVST_RX_W = $bits(km_avst_rx_t);

  logic                                        req_vld;
  logic                                        req_rdy;
  km_host_pkg::km_host_req_t                   req;
  logic                                        rsp_vld;
  logic                                        rsp_rdy;
  km_host_pkg::km_host_rsp_t                   rsp;
  logic                                        irq_core;
  logic                                        reg_vld;
  logic                           [      15:0] reg_off;
  logic                                        reg_we;
  logic                           [      31:0] reg_wdata;
  logic                           [       3:0] reg_sel;
  logic                                        reg_fire;
  logic                                        reg_err;
  logic                           [      31:0] reg_rdata;
  logic                                        shadow_locked;
  km_irq_src_t                                 irq_src;
  logic                                        irq_clear_we;
  logic                           [ IRQ_W-1:0] irq_clear_mask;
  logic                                        irq_enable_we;
  logic                           [ IRQ_W-1:0] irq_enable_wdata;
  logic                           [ IRQ_W-1:0] irq_status;
  logic                           [ IRQ_W-1:0] irq_enable;
  logic                                        cmt_tb_vld;
  logic                                        cmt_tb_rdy;
  km_host_pkg::km_tb_rd_t                      cmt_tb;
  logic                                        cmt_tb_done;
  logic                                        cmt_tb_timeout;
  logic                           [      31:0] cmt_tb_rdata;
  logic                                        bank_we;
  logic                                        bank_wdata;
  /* verilator lint_off UNUSEDSIGNAL */  // BANK register view, checked in km_host_regs_chk
  km_bank_t                                    regs_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  km_rate_e                       [NUM_CH-1:0] rate_shadow;
  km_host_pkg::km_commit_status_t              commit_status;
  km_irq_src_t                                 commit_irq;

  // the commit controller owns commit_done, commit_err and commit_late
  assign irq_src = all_host_irq_i | commit_irq;

  // TT frames of the commit target are staged before the boundary at the rate they go out at
  assign host_all_rate_next_o = host_all_bank_o.armed ? rate_shadow : host_all_rate_o;

  km_host_wb u_wb (
      .clk_wb    (clk_wb),
      .rst_wb_n  (rst_wb_n),
      .wb_cyc_i  (wb_cyc_i),
      .wb_stb_i  (wb_stb_i),
      .wb_we_i   (wb_we_i),
      .wb_adr_i  (wb_adr_i),
      .wb_dat_i  (wb_dat_i),
      .wb_sel_i  (wb_sel_i),
      .wb_dat_o  (wb_dat_o),
      .wb_ack_o  (wb_ack_o),
      .wb_err_o  (wb_err_o),
      .wb_stall_o(wb_stall_o),
      .irq_o     (irq_o),
      .clk       (clk),
      .rst_n     (rst_n),
      .req_vld_o (req_vld),
      .req_rdy_i (req_rdy),
      .req_o     (req),
      .rsp_vld_i (rsp_vld),
      .rsp_rdy_o (rsp_rdy),
      .rsp_i     (rsp),
      .irq_core_i(irq_core)
  );

  km_host_ctl u_ctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_vld_i       (req_vld),
      .req_rdy_o       (req_rdy),
      .req_i           (req),
      .rsp_vld_o       (rsp_vld),
      .rsp_rdy_i       (rsp_rdy),
      .rsp_o           (rsp),
      .reg_vld_o       (reg_vld),
      .reg_off_o       (reg_off),
      .reg_we_o        (reg_we),
      .reg_wdata_o     (reg_wdata),
      .reg_sel_o       (reg_sel),
      .reg_fire_o      (reg_fire),
      .reg_err_i       (reg_err),
      .reg_rdata_i     (reg_rdata),
      .shadow_locked_i (shadow_locked),
      .cmt_tb_vld_i    (cmt_tb_vld),
      .cmt_tb_rdy_o    (cmt_tb_rdy),
      .cmt_tb_i        (cmt_tb),
      .cmt_tb_done_o   (cmt_tb_done),
      .cmt_tb_timeout_o(cmt_tb_timeout),
      .cmt_tb_rdata_o  (cmt_tb_rdata),
      .tbus_open_i     (buf_host_init_done_i),
      .vlt_old_busy_i  (vlt_host_old_busy_i),
      .host_all_tbus_o (host_all_tbus_o),
      .all_host_tbus_i (all_host_tbus_i)
  );

  km_host_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .acc_vld_i       (reg_vld),
      .acc_off_i       (reg_off),
      .acc_we_i        (reg_we),
      .acc_wdata_i     (reg_wdata),
      .acc_sel_i       (reg_sel),
      .acc_fire_i      (reg_fire),
      .acc_err_o       (reg_err),
      .acc_rdata_o     (reg_rdata),
      .shadow_locked_i (shadow_locked),
      .active_i        (host_all_bank_o.active),
      .commit_status_i (commit_status),
      .bank_we_o       (bank_we),
      .bank_wdata_o    (bank_wdata),
      .regs_o          (host_all_regs_o),
      .bank_o          (regs_bank),
      .rate_o          (host_all_rate_o),
      .rate_shadow_o   (rate_shadow),
      .time_i          (time_all_time_i),
      .sync_status_i   (sync_all_status_i),
      .irq_status_i    (irq_status),
      .irq_enable_i    (irq_enable),
      .irq_clear_we_o  (irq_clear_we),
      .irq_clear_mask_o(irq_clear_mask),
      .irq_enable_we_o (irq_enable_we),
      .irq_enable_o    (irq_enable_wdata)
  );

  km_host_commit u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_i         (host_all_regs_o),
      .time_i         (time_all_time_i),
      .bank_we_i      (bank_we),
      .bank_wdata_i   (bank_wdata),
      .rate_shadow_i  (rate_shadow),
      .tb_vld_o       (cmt_tb_vld),
      .tb_rdy_i       (cmt_tb_rdy),
      .tb_o           (cmt_tb),
      .tb_done_i      (cmt_tb_done),
      .tb_timeout_i   (cmt_tb_timeout),
      .tb_rdata_i     (cmt_tb_rdata),
      .settle_busy_i  (buf_host_settle_busy_i),
      .old_busy_i     (sch_host_old_busy_i || vlt_host_old_busy_i),
      .bank_o         (host_all_bank_o),
      .shadow_locked_o(shadow_locked),
      .status_o       (commit_status),
      .irq_o          (commit_irq)
  );

  km_host_irq u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .src_i       (irq_src),
      .clear_we_i  (irq_clear_we),
      .clear_mask_i(irq_clear_mask),
      .enable_we_i (irq_enable_we),
      .enable_i    (irq_enable_wdata),
      .status_o    (irq_status),
      .enable_o    (irq_enable),
      .irq_o       (irq_core)
  );

  // Avalon-ST: one registered skid stage each way per stream
  for (genvar s = 0; s < NUM_STREAM; s++) begin : g_stream
    km_host_skid #(
        .WIDTH(AVST_TX_W)
    ) u_tx_skid (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_vld_i  (avst_tx_vld_i[s]),
        .in_rdy_o  (avst_tx_rdy_o[s]),
        .in_data_i (avst_tx_i[s]),
        .out_vld_o (host_buf_tx_vld_o[s]),
        .out_rdy_i (buf_host_tx_rdy_i[s]),
        .out_data_o(host_buf_tx_o[s])
    );

    km_host_skid #(
        .WIDTH(AVST_RX_W)
    ) u_rx_skid (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_vld_i  (buf_host_rx_vld_i[s]),
        .in_rdy_o  (host_buf_rx_rdy_o[s]),
        .in_data_i (buf_host_rx_i[s]),
        .out_vld_o (avst_rx_vld_o[s]),
        .out_rdy_i (avst_rx_rdy_i[s]),
        .out_data_o(avst_rx_o[s])
    );
  end

endmodule
