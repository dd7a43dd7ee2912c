// Assertions for km_host_ctl: no table write reaches a locked shadow bank, commit reads are reads,
// and each answer goes to the requester that owns the bus request.
module km_host_ctl_chk
  import km_pkg::*;
(
    input logic         clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic         shadow_locked_i,
    input logic         owner_cmt_q,
    input logic         cmt_tb_vld_i,
    input logic         cmt_tb_rdy_o,
    input logic         cmt_tb_done_o,
    input logic         host_tb_done,
    input logic         tbus_open_i,
    input logic         vl_wr_hold,
    /* verilator lint_off UNUSEDSIGNAL */  // vld, we and tbl are checked
    input km_tbus_req_t host_all_tbus_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // the window decode samples the lock in the cycle before the request leaves
  a_no_shadow_write_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_all_tbus_o.vld != '0) && host_all_tbus_o.we &&
    host_all_tbus_o.tbl inside {KM_TBL_VL, KM_TBL_DISP, KM_TBL_ACC} |-> !$past(
      shadow_locked_i
  ));

  a_commit_reads_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_all_tbus_o.vld != '0) && owner_cmt_q |-> !host_all_tbus_o.we);

  a_cmt_rdy_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_tb_rdy_o |-> cmt_tb_vld_i);

  a_no_request_before_open :
  assert property (@(posedge clk) disable iff (!rst_n) (host_all_tbus_o.vld != '0) |-> $past(
      tbus_open_i
  ));

  // the shared VL table's old-bank reads end within VLT_LAT cycles of the BANK write
  localparam int HOLD_W = $clog2(VLT_LAT + 2);
  logic [HOLD_W-1:0] hold_cnt_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_cnt_q <= '0;
    else if (!vl_wr_hold) hold_cnt_q <= '0;
    else if (hold_cnt_q <= HOLD_W'(VLT_LAT)) hold_cnt_q <= hold_cnt_q + 1'b1;
  end

  a_vl_wr_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) vl_wr_hold |-> hold_cnt_q < HOLD_W'(VLT_LAT));

  a_vl_wr_hold_unlocked :  // a locked shadow refuses the write at once, it never waits
  assert property (@(posedge clk) disable iff (!rst_n) vl_wr_hold |-> !shadow_locked_i);

  a_one_answer_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmt_tb_done_o && host_tb_done));

endmodule

bind km_host_ctl km_host_ctl_chk u_km_host_ctl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .shadow_locked_i(shadow_locked_i),
    .owner_cmt_q    (owner_cmt_q),
    .cmt_tb_vld_i   (cmt_tb_vld_i),
    .cmt_tb_rdy_o   (cmt_tb_rdy_o),
    .cmt_tb_done_o  (cmt_tb_done_o),
    .host_tb_done   (host_tb_done),
    .tbus_open_i    (tbus_open_i),
    .vl_wr_hold     (vl_wr_hold),
    .host_all_tbus_o(host_all_tbus_o)
);
