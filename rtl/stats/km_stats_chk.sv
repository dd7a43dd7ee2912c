// Assertions for km_stats: exactly one table-bus ack per statistics request, with its tag, rdata
// zero without ack; the diagnostic stream holds valid and data until accepted.
module km_stats_chk
  import km_pkg::*;
(
    input logic         clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // vld, tbl only
    input km_tbus_req_t host_all_tbus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input km_tbus_rsp_t sta_host_tbus_o,
    input logic         sta_buf_diag_vld_o,
    input logic         buf_sta_diag_rdy_i,
    input km_avst_tx_t  sta_buf_diag_o,
    input logic         sta_host_diag_sent_o,
    input logic         diag_pend
);

  logic         stat_req;
  logic         ack;
  logic         open_q;
  km_tbus_tag_t tag_q;
  logic         in_frame_q;

  assign stat_req = (host_all_tbus_i.vld != '0) && host_all_tbus_i.tbl == KM_TBL_STAT;
  assign ack      = sta_host_tbus_o.ack != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else if (stat_req) open_q <= 1'b1;
    else if (ack) open_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_q <= '0;
    else if (stat_req) tag_q <= host_all_tbus_i.vld;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame_q <= 1'b0;
    else if (sta_buf_diag_vld_o && buf_sta_diag_rdy_i) in_frame_q <= !sta_buf_diag_o.beat.eop;
  end

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> open_q);

  a_ack_tag :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> sta_host_tbus_o.ack == tag_q);

  a_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) stat_req |-> ##[1:TBUS_TIMEOUT] ack);

  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !ack |-> sta_host_tbus_o.rdata == '0);

  a_diag_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sta_buf_diag_vld_o && !buf_sta_diag_rdy_i) |=> (sta_buf_diag_vld_o && $stable(
      sta_buf_diag_o
  )));

  a_diag_sop_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    sta_buf_diag_vld_o |-> (sta_buf_diag_o.beat.sop == !in_frame_q));

  // sent comes from the transmit MACs, after the frame was handed to the buffer
  a_diag_sent_after_frame :
  assert property (@(posedge clk) disable iff (!rst_n) sta_host_diag_sent_o |-> $past(diag_pend));

endmodule

bind km_stats km_stats_chk u_km_stats_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_all_tbus_i     (host_all_tbus_i),
    .sta_host_tbus_o     (sta_host_tbus_o),
    .sta_buf_diag_vld_o  (sta_buf_diag_vld_o),
    .buf_sta_diag_rdy_i  (buf_sta_diag_rdy_i),
    .sta_buf_diag_o      (sta_buf_diag_o),
    .sta_host_diag_sent_o(sta_host_diag_sent_o),
    .diag_pend           (u_diag.pend_q)
);
