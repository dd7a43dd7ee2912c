// SymbiYosys harness for km_host_tbus in its request stage km_host_ctl: free host and commit
// requesters, free register file, free table-bus owners, free end of the clear after reset.
module km_host_tbus_fv_top
  import km_pkg::*;
  import km_host_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                req_vld_i,
    input km_host_req_t        req_i,
    input logic                rsp_rdy_i,
    input logic                reg_err_i,
    input logic         [31:0] reg_rdata_i,
    input logic                shadow_locked_i,
    input logic                cmt_tb_vld_i,
    input km_tb_rd_t           cmt_tb_i,
    input logic                tbus_open_i,
    input km_tbus_rsp_t        all_host_tbus_i,
    input logic                ack_late
);

  logic                req_rdy_o;
  logic                rsp_vld_o;
  km_host_rsp_t        rsp_o;
  logic                reg_vld_o;
  logic         [15:0] reg_off_o;
  logic                reg_we_o;
  logic         [31:0] reg_wdata_o;
  logic         [ 3:0] reg_sel_o;
  logic                reg_fire_o;
  logic                cmt_tb_rdy_o;
  logic                cmt_tb_done_o;
  logic                cmt_tb_timeout_o;
  logic         [31:0] cmt_tb_rdata_o;
  km_tbus_req_t        host_all_tbus_o;

  // prove_late and cover: owners may also answer after the timeout
`ifdef LATE_ANSWERS
  localparam logic LATE_ANSWERS = 1'b1;
`else
  localparam logic LATE_ANSWERS = 1'b0;
`endif
  // cover: also after TBUS_TAG_W timeouts, to show the design's limit
`ifdef STALE_ANSWERS
  localparam logic STALE_ANSWERS = 1'b1;
`else
  localparam logic STALE_ANSWERS = 1'b0;
`endif

  // Reset in the first cycle; after that reset may come at any time.
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  m_reset_first :
  assume property (@(posedge clk) !init_q || !rst_n);

  km_host_ctl u_ctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_vld_i       (req_vld_i),
      .req_rdy_o       (req_rdy_o),
      .req_i           (req_i),
      .rsp_vld_o       (rsp_vld_o),
      .rsp_rdy_i       (rsp_rdy_i),
      .rsp_o           (rsp_o),
      .reg_vld_o       (reg_vld_o),
      .reg_off_o       (reg_off_o),
      .reg_we_o        (reg_we_o),
      .reg_wdata_o     (reg_wdata_o),
      .reg_sel_o       (reg_sel_o),
      .reg_fire_o      (reg_fire_o),
      .reg_err_i       (reg_err_i),
      .reg_rdata_i     (reg_rdata_i),
      .shadow_locked_i (shadow_locked_i),
      .cmt_tb_vld_i    (cmt_tb_vld_i),
      .cmt_tb_rdy_o    (cmt_tb_rdy_o),
      .cmt_tb_i        (cmt_tb_i),
      .cmt_tb_done_o   (cmt_tb_done_o),
      .cmt_tb_timeout_o(cmt_tb_timeout_o),
      .cmt_tb_rdata_o  (cmt_tb_rdata_o),
      .tbus_open_i     (tbus_open_i),
      .vlt_old_busy_i  (1'b0),
      .host_all_tbus_o (host_all_tbus_o),
      .all_host_tbus_i (all_host_tbus_i)
  );

  km_host_tbus_fv u_fv (
      .clk            (clk),
      .rst_n          (rst_n),
      .tbus_open_i    (tbus_open_i),
      .ack_late       (ack_late),
      .late_answers   (LATE_ANSWERS),
      .stale_answers  (STALE_ANSWERS),
      .start_i        (u_ctl.u_tbus.start_i),
      .we_i           (u_ctl.u_tbus.we_i),
      .tbl_i          (u_ctl.u_tbus.tbl_i),
      .ch_i           (u_ctl.u_tbus.ch_i),
      .addr_i         (u_ctl.u_tbus.addr_i),
      .wdata_i        (u_ctl.u_tbus.wdata_i),
      .idle_o         (u_ctl.u_tbus.idle_o),
      .done_o         (u_ctl.u_tbus.done_o),
      .timeout_o      (u_ctl.u_tbus.timeout_o),
      .rdata_o        (u_ctl.u_tbus.rdata_o),
      .take_i         (u_ctl.u_tbus.take_i),
      .host_all_tbus_o(host_all_tbus_o),
      .all_host_tbus_i(all_host_tbus_i),
      .state_q        (u_ctl.u_tbus.state_q),
      .wait_cnt_q     (u_ctl.u_tbus.wait_cnt_q),
      .tag_q          (u_ctl.u_tbus.tag_q)
  );

endmodule
