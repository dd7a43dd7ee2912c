// Assertions for km_ingress: reservation before writes, one fin per reservation, FIFO bounds,
// window slots, receive-state hazards, VL table answers, valid/ready stability. Simulation and lint.
/* verilator lint_off UNUSEDSIGNAL */  // a checker looks at parts of the structs it is given
module km_ingress_chk
  import km_pkg::*;
  import km_ing_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rsv_vld,
    input logic                          rsv_ack,
    input km_rxw_rsv_rsp_t               rsv_rsp,
    input logic                          wr_vld,
    input km_beat_t                      wr_beat,
    input logic                          fin_vld,
    input logic                          red_vld,
    input logic                          red_rdy,
    input km_rxdesc_t                    red_desc,
    input km_tbus_rsp_t                  tbus_rsp,
    input km_vl_evt_t                    vlevt,
    // internals
    input logic                          head_sop,         // beat FIFO head is a frame start
    input logic                          beat_push,
    input logic                          beat_full,
    input logic                          verdict_push,
    input logic                          verdict_full,
    input logic                          desc_push,
    input logic                          desc_full,
    input logic            [NUM_WIN-1:0] win_vld,
    input logic            [NUM_WIN-1:0] win_load,
    input logic            [NUM_WIN-1:0] win_take,
    input logic                          state_ren,
    input km_vl_idx_t                    state_raddr,
    input logic                          state_wen,
    input km_vl_idx_t                    state_waddr,
    input logic                          c1_vld,
    input km_vl_idx_t                    c1_vl,
    input logic                          c1_is_vl,
    input logic                          c2_vld,
    input km_vl_idx_t                    c2_vl,
    input logic                          c2_is_vl,
    input logic                          c3_vld,
    input km_vl_idx_t                    c3_vl,
    input logic                          c3_is_vl,
    input logic                          state_ren_ok,     // read for a frame without MAC error
    // transition: the old bank's rules only while transition [S1]
    input logic                          bank_transition,
    input logic                          lookup_vld,
    input logic                          old_rule_ok_fs,
    input logic                          sop_fs,
    // shared VL table answers: result FIFO
    input logic                          rsp_push,
    input logic                          rsp_full,
    input logic                          rsp_pop,
    input logic                          rsp_not_empty
);

  localparam int RSV_ACK_MAX = 8;

  logic chk_rst;
  assign chk_rst = !rst_n;

  // writer protocol: idle -> reservation pending -> reserved (or refused) -> fin
  logic rsv_pend_q;
  logic reserved_q;
  logic in_frame_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_pend_q <= 1'b0;
      reserved_q <= 1'b0;
      in_frame_q <= 1'b0;
    end else begin
      if (rsv_vld) rsv_pend_q <= 1'b1;
      else if (rsv_ack) rsv_pend_q <= 1'b0;
      if (rsv_ack && rsv_rsp.ok) reserved_q <= 1'b1;
      else if (fin_vld) reserved_q <= 1'b0;
      if (wr_vld) in_frame_q <= !wr_beat.eop;
    end
  end

  a_rsv_sop :
  assert property (@(posedge clk) disable iff (chk_rst) rsv_vld |-> head_sop);
  a_rsv_one :
  assert property (@(posedge clk) disable iff (chk_rst) rsv_vld |-> !rsv_pend_q && !reserved_q);
  a_rsv_ack :
  assert property (@(posedge clk) disable iff (chk_rst) rsv_vld |-> ##[1:RSV_ACK_MAX] rsv_ack);
  a_wr_reserved :
  assert property (@(posedge clk) disable iff (chk_rst)
      wr_vld |-> reserved_q || (rsv_ack && rsv_rsp.ok));
  a_fin_reserved :
  assert property (@(posedge clk) disable iff (chk_rst)
      fin_vld |-> reserved_q && !in_frame_q && !wr_vld);
  a_red_stable :
  assert property (@(posedge clk) disable iff (chk_rst) red_vld && !red_rdy |=> red_vld && $stable(
      red_desc
  ));
  a_tbus_zero :
  assert property (@(posedge clk) disable iff (chk_rst) (tbus_rsp.ack == '0) |-> tbus_rsp.rdata == '0);

  a_beat_fifo :
  assert property (@(posedge clk) disable iff (chk_rst) !(beat_push && beat_full));
  a_verdict_fifo :
  assert property (@(posedge clk) disable iff (chk_rst) !(verdict_push && verdict_full));
  a_desc_fifo :
  assert property (@(posedge clk) disable iff (chk_rst) !(desc_push && desc_full));

  // window registers: loads only into free slots, one take per frame
  a_win_load_free :
  assert property (@(posedge clk) disable iff (chk_rst) (win_load & win_vld) == '0);
  a_win_take :
  assert property (@(posedge clk) disable iff (chk_rst) $onehot0(
      win_take
  ) && ((win_take & ~win_vld) == '0));

  // receive state: no read of a VL whose update is still in flight
  a_state_raw :
  assert property (@(posedge clk) disable iff (chk_rst)
      state_ren |-> !(state_wen && (state_waddr == state_raddr)));
  // a frame that can update the state never follows one of its VL still in c1..c3
  a_state_raw_pipe :
  assert property (@(posedge clk) disable iff (chk_rst)
      state_ren_ok |-> !(c1_vld && c1_is_vl && (c1_vl == state_raddr))
      && !(c2_vld && c2_is_vl && (c2_vl == state_raddr))
      && !(c3_vld && c3_is_vl && (c3_vl == state_raddr)));

  // the old bank's entry counts only for a frame looked up during transition
  a_old_rule :
  assert property (@(posedge clk) disable iff (chk_rst)
      lookup_vld && !bank_transition |-> ##VLT_LAT !(sop_fs && old_rule_ok_fs));

  // every lookup's answer is in the result FIFO when its sop reaches the frame stage
  a_vlt_rsp_ready :
  assert property (@(posedge clk) disable iff (chk_rst) rsp_pop |-> rsp_not_empty);
  a_vlt_rsp_fifo :
  assert property (@(posedge clk) disable iff (chk_rst) !(rsp_push && rsp_full));
  // the answer to a lookup is popped exactly VLT_LAT cycles after it
  a_vlt_rsp_pop :
  assert property (@(posedge clk) disable iff (chk_rst) lookup_vld |-> ##VLT_LAT rsp_pop);

  c_tt_rx :
  cover property (@(posedge clk) vlevt.vld && vlevt.ctr == KM_VC_TT_RX);
  c_win_full :
  cover property (@(posedge clk) win_vld == '1);
  c_old_rule :
  cover property (@(posedge clk) sop_fs && old_rule_ok_fs);
  c_vlt_rsp_two :
  cover property (@(posedge clk) rsp_pop && rsp_push);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind km_ingress km_ingress_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rsv_vld        (ing_buf_rsv_vld_o),
    .rsv_ack        (buf_ing_rsv_ack_i),
    .rsv_rsp        (buf_ing_rsv_rsp_i),
    .wr_vld         (ing_buf_wr_vld_o),
    .wr_beat        (ing_buf_wr_o),
    .fin_vld        (ing_buf_fin_vld_o),
    .red_vld        (ing_red_vld_o),
    .red_rdy        (red_ing_rdy_i),
    .red_desc       (ing_red_o),
    .tbus_rsp       (ing_host_tbus_o),
    .vlevt          (ing_sta_vlevt_o),
    .head_sop       (u_wr.beat_head.beat.sop),
    .beat_push      (u_wr.beat_push_i),
    .beat_full      (u_wr.beat_full),
    .verdict_push   (u_wr.verdict_vld_i),
    .verdict_full   (u_wr.verdict_full),
    .desc_push      (u_wr.desc_push),
    .desc_full      (u_wr.desc_full),
    .win_vld        (u_win.win_vld_q),
    .win_load       (u_win.load_vec),
    .win_take       (u_win.take_vec),
    .state_ren      (u_check.state_ren),
    .state_raddr    (u_check.eof_i.ctx.vl),
    .state_wen      (u_check.c4_upd_q),
    .state_waddr    (u_check.c4_vl_q),
    .c1_vld         (u_check.c1_vld_q),
    .c1_vl          (u_check.c1_q.ctx.vl),
    .c1_is_vl       (u_check.c1_q.ctx.is_vl),
    .c2_vld         (u_check.c2_vld_q),
    .c2_vl          (u_check.c2_q.ctx.vl),
    .c2_is_vl       (u_check.c2_q.ctx.is_vl),
    .c3_vld         (u_check.c3_vld_q),
    .c3_vl          (u_check.c3_q.ctx.vl),
    .c3_is_vl       (u_check.c3_q.ctx.is_vl),
    .state_ren_ok   (u_check.state_ren && !u_check.eof_i.mac_err),
    .bank_transition(host_all_bank_i.transition),
    .lookup_vld     (lookup_vld_s0),
    .old_rule_ok_fs (rule_ok_fs[km_ing_pkg::RULE_OLD]),
    .sop_fs         (sop_fs),
    .rsp_push       (vlt_ing_rsp_i.vld),
    .rsp_full       (rsp_full),
    .rsp_pop        (rsp_pop),
    .rsp_not_empty  (rsp_not_empty)
);
