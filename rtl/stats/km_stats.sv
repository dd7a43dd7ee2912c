// Statistics and diagnosis: per-port and per-VL counters in RAM, event FIFOs, read-and-clear,
// diagnostic frame.
module km_stats
  import km_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input km_regs_t host_all_regs_i,
    input km_time_t time_all_time_i,
    input km_tbus_req_t host_all_tbus_i,
    output km_tbus_rsp_t sta_host_tbus_o,
    input km_port_evt_t [NUM_CH-1:0] all_sta_evt_i,  // OR of every source, per channel
    input  km_vl_evt_t      [NUM_VLEVT_SRC-1:0]  all_sta_vlevt_i,    // 0 buf_mgr, 1 redundancy, 2.. ingress per channel
    input logic [NUM_CH-1:0] txm_sta_diag_sent_i,  // a diagnostic frame's copy left the MAC
    input km_sync_status_t sync_all_status_i,
    output logic sta_buf_diag_vld_o,
    input logic buf_sta_diag_rdy_i,
    output km_avst_tx_t sta_buf_diag_o,
    output logic sta_host_ovf_o,
    output logic sta_host_diag_sent_o
);

  localparam int DIAG_PORT_CTR = 4;
  localparam int STATUS_READ_CLEAR_BIT = 8;

  logic                                               req_vld_s1;
  logic                                               req_we_s1;
  logic         [      15:0]                          req_addr_s1;
  logic         [      31:0]                          host_all_tbus_wdata_s1;
  km_tbus_tag_t                                       req_tag_s1;
  logic                                               port_side_s1;
  logic                                               status_s1;
  logic                                               port_vld;
  logic                                               vl_vld;
  logic                                               port_ack;
  logic         [      31:0]                          port_rdata;
  logic                                               vl_ack;
  logic         [      31:0]                          vl_rdata;
  logic                                               status_ack_q;
  logic         [      31:0]                          status_rdata_q;
  logic                                               evq_ovf;
  logic                                               ovf_q;
  logic                                               ovf_clear;
  logic                                               read_clear_q;
  km_tbus_rsp_t                                       rsp_q;
  km_tbus_rsp_t                                       rsp_nxt;
  logic         [NUM_CH-1:0][DIAG_PORT_CTR-1:0][31:0] diag_ctr;

  // ---------------------------------------------------------------- table bus
  // KM_TBL_STAT word address: bit 15 clear = VL counter 16 * vl + ctr, set = port side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_vld_s1 <= 1'b0;
    else if (req_vld_s1 || (host_all_tbus_i.vld != '0)) begin
      req_vld_s1 <= (host_all_tbus_i.vld != '0) && host_all_tbus_i.tbl == KM_TBL_STAT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_we_s1 <= 1'b0;
      req_addr_s1 <= '0;
      host_all_tbus_wdata_s1 <= '0;
      req_tag_s1 <= '0;
    end else if ((host_all_tbus_i.vld != '0) && host_all_tbus_i.tbl == KM_TBL_STAT) begin
      req_we_s1 <= host_all_tbus_i.we;
      req_addr_s1 <= host_all_tbus_i.addr;
      host_all_tbus_wdata_s1 <= host_all_tbus_i.wdata;
      req_tag_s1 <= host_all_tbus_i.vld;
    end
  end

  assign port_side_s1 = req_addr_s1[km_host_pkg::STAT_PORT_BIT];
  assign status_s1    = req_addr_s1 == km_host_pkg::STAT_STATUS_WORD;
  assign port_vld     = req_vld_s1 && port_side_s1 && !status_s1;
  assign vl_vld       = req_vld_s1 && !port_side_s1;

  km_stats_port u_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .evt_i       (all_sta_evt_i),
      .host_vld_i  (port_vld),
      .host_we_i   (req_we_s1),
      .read_clear_i(read_clear_q),
      .host_ch_i   (req_addr_s1[km_host_pkg::PORT_STRIDE_LOG2+:CH_W]),
      .host_word_i (req_addr_s1[km_host_pkg::PORT_STRIDE_LOG2-1:0]),
      .host_ack_o  (port_ack),
      .host_rdata_o(port_rdata),
      .diag_ctr_o  (diag_ctr)
  );

  km_stats_vl u_vl (
      .clk         (clk),
      .rst_n       (rst_n),
      .vlevt_i     (all_sta_vlevt_i),
      .host_vld_i  (vl_vld),
      .host_we_i   (req_we_s1),
      .read_clear_i(read_clear_q),
      .host_vl_i   (req_addr_s1[km_host_pkg::VL_CTR_STRIDE_LOG2+:VL_W]),
      .host_ctr_i  (km_vl_ctr_e'(req_addr_s1[km_host_pkg::VL_CTR_STRIDE_LOG2-1:0])),
      .host_ack_o  (vl_ack),
      .host_rdata_o(vl_rdata),
      .ovf_o       (evq_ovf)
  );

  // status word: sticky overflow, any write clears; a new overflow in the same cycle wins
  assign ovf_clear = req_vld_s1 && status_s1 && req_we_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ovf_q <= 1'b0;
    else if (evq_ovf || ovf_clear) ovf_q <= evq_ovf;
  end

  // status bit 8: counter reads also clear (read-and-clear in one read-modify-write)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_clear_q <= 1'b0;
    else if (ovf_clear) read_clear_q <= host_all_tbus_wdata_s1[STATUS_READ_CLEAR_BIT];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_ack_q   <= 1'b0;
      status_rdata_q <= '0;
    end else if (status_ack_q || (req_vld_s1 && status_s1)) begin
      status_ack_q <= req_vld_s1 && status_s1;
      status_rdata_q <= (req_vld_s1 && status_s1 && !req_we_s1) ?
          (32'(ovf_q) | (32'(read_clear_q) << STATUS_READ_CLEAR_BIT)) : '0;
    end
  end

  // only one request is outstanding, so at most one of the three answers in a cycle; each
  // answers in a fixed few cycles, below TBUS_TIMEOUT, so the request's tag is still held
  assign rsp_nxt.ack   = (port_ack || vl_ack || status_ack_q) ? req_tag_s1 : '0;
  assign rsp_nxt.rdata = port_rdata | vl_rdata | status_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_q <= '0;
    else if ((rsp_q.ack != '0) || (rsp_nxt.ack != '0)) rsp_q <= rsp_nxt;
  end

  assign sta_host_tbus_o = rsp_q;
  assign sta_host_ovf_o  = ovf_q;

  // ---------------------------------------------------------------- diagnostic frame
  km_stats_diag u_diag (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_i       (host_all_regs_i),
      .time_i       (time_all_time_i),
      .sync_status_i(sync_all_status_i),
      .tbus_i       (host_all_tbus_i),
      .port_ctr_i   (diag_ctr),
      .tx_sent_i    (txm_sta_diag_sent_i),
      .diag_vld_o   (sta_buf_diag_vld_o),
      .diag_rdy_i   (buf_sta_diag_rdy_i),
      .diag_o       (sta_buf_diag_o),
      .diag_sent_o  (sta_host_diag_sent_o)
  );

endmodule
