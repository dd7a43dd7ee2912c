// Synchronization engine: PCF build and acceptance, transparent clock, permanence, and the
// synchronization protocol (role SM, SC or free-running).
module km_sync_engine
  import km_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  km_regs_t                     host_all_regs_i,
    input  km_rate_e        [NUM_CH-1:0] host_all_rate_i,
    input  km_time_t                     time_all_time_i,
    output km_tctl_t                     sync_time_ctl_o,
    // received PCFs, one stream per channel ingress
    input  logic            [NUM_CH-1:0] ing_sync_pcf_vld_i,
    input  km_pcf_rx_t      [NUM_CH-1:0] ing_sync_pcf_i,
    // PCF slots into each channel scheduler
    output logic            [NUM_CH-1:0] sync_sch_slot_vld_o,
    input  logic            [NUM_CH-1:0] sch_sync_slot_rdy_i,
    output km_pcf_slot_t    [NUM_CH-1:0] sync_sch_slot_o,
    input  km_ns_t          [NUM_CH-1:0] sch_sync_line_free_i,
    // host
    input  km_tbus_req_t                 host_all_tbus_i,
    output km_tbus_rsp_t                 sync_host_tbus_o,
    output km_sync_status_t              sync_all_status_o,
    output logic                         sync_host_irq_change_o,
    output km_port_evt_t    [NUM_CH-1:0] sync_sta_evt_o
);

  import km_sync_pkg::*;

  // ---------------------------------------------------------------- PCF acceptance per channel
  logic      [NUM_CH-1:0] acc_vld;
  sync_pcf_t [NUM_CH-1:0] acc_pcf;
  logic      [NUM_CH-1:0] acc_rdy;
  logic      [NUM_CH-1:0] pcf_rx;
  logic      [NUM_CH-1:0] pcf_drop;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_rx
    km_sync_pcf_rx u_pcf_rx (
        .clk           (clk),
        .rst_n         (rst_n),
        .sync_domain_i (host_all_regs_i.sync_domain),
        .max_tx_delay_i(host_all_regs_i.max_tx_delay),
        .memb_ignore_i (host_all_regs_i.memb_ignore),
        .wire_delay_i  (host_all_regs_i.wire_delay[c]),
        .rx_delay_i    (host_all_regs_i.rx_delay[c]),
        .pcf_vld_i     (ing_sync_pcf_vld_i[c]),
        .pcf_i         (ing_sync_pcf_i[c]),
        .pcf_rx_o      (pcf_rx[c]),
        .pcf_drop_o    (pcf_drop[c]),
        .out_vld_o     (acc_vld[c]),
        .out_o         (acc_pcf[c]),
        .out_rdy_i     (acc_rdy[c])
    );

    always_comb begin
      sync_sta_evt_o[c]          = '0;
      sync_sta_evt_o[c].pcf_rx   = pcf_rx[c];
      sync_sta_evt_o[c].pcf_drop = pcf_drop[c];
    end
  end

  // ---------------------------------------------------------------- permanence
  logic      rel_vld;
  sync_pcf_t rel_pcf;

  km_sync_perm u_perm (
      .clk      (clk),
      .rst_n    (rst_n),
      .now_i    (time_all_time_i.ns),
      .in_vld_i (acc_vld),
      .in_i     (acc_pcf),
      .in_rdy_o (acc_rdy),
      .rel_vld_o(rel_vld),
      .rel_o    (rel_pcf)
  );

  logic       eval_vld;
  sync_eval_t eval;

  km_sync_eval u_eval (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_i        (time_all_time_i),
      .expected_pit_i(host_all_regs_i.expected_pit),
      .precision_i   (host_all_regs_i.precision),
      .rel_vld_i     (rel_vld),
      .rel_i         (rel_pcf),
      .eval_vld_o    (eval_vld),
      .eval_o        (eval)
  );

  km_sync_log u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .eval_vld_i(eval_vld),
      .eval_i    (eval),
      .tbus_req_i(host_all_tbus_i),
      .tbus_rsp_o(sync_host_tbus_o)
  );

  // ---------------------------------------------------------------- configuration checks
  logic            [ 4:0] cfg_err;
  logic            [31:0] win_max;
  logic            [31:0] win;
  km_sync_status_t        proto_status;

  km_sync_cfg u_cfg (
      .clk      (clk),
      .rst_n    (rst_n),
      .regs_i   (host_all_regs_i),
      .rate_i   (host_all_rate_i),
      .cfg_err_o(cfg_err),
      .win_max_o(win_max),
      .win_o    (win)
  );

  always_comb begin
    sync_all_status_o         = proto_status;
    sync_all_status_o.cfg_err = cfg_err;
  end

  // ---------------------------------------------------------------- protocol and transmit
  logic         tx_in_req;
  sync_tx_req_e tx_uns_req;
  logic         tx_busy;

  km_sync_proto u_proto (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_i        (host_all_regs_i),
      .win_i         (win),
      .win_max_i     (win_max),
      .time_i        (time_all_time_i),
      .eval_vld_i    (eval_vld),
      .eval_i        (eval),
      .tctl_o        (sync_time_ctl_o),
      .tx_in_req_o   (tx_in_req),
      .tx_uns_req_o  (tx_uns_req),
      .status_o      (proto_status),
      .state_change_o(sync_host_irq_change_o)
  );

  km_sync_tx u_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .regs_i     (host_all_regs_i),
      .rate_i     (host_all_rate_i),
      .time_i     (time_all_time_i),
      .in_req_i   (tx_in_req),
      .uns_req_i  (tx_uns_req),
      .busy_o     (tx_busy),
      .slot_vld_o (sync_sch_slot_vld_o),
      .slot_rdy_i (sch_sync_slot_rdy_i),
      .slot_o     (sync_sch_slot_o),
      .line_free_i(sch_sync_line_free_i)
  );

  // the protocol will use this to pace CS and CA
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_busy;
  assign unused_busy = tx_busy;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
