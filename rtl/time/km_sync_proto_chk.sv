// Assertions for km_sync_proto: state and interrupt, sync_ok, one correction per cycle within
// precision, startup requests, trim range. Simulation and lint only.
/* verilator lint_off UNUSEDSIGNAL */  // a checker looks at parts of the structs it is given
module km_sync_proto_chk
  import km_pkg::*;
  import km_sync_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input km_regs_t              regs,
    input km_time_t              tm,
    input km_tctl_t              tctl,
    input km_sync_state_e        state,
    input logic                  state_change,
    input logic                  restart,
    input sync_tx_req_e          uns_req,
    input logic                  in_req,
    input logic                  sel_corr_vld,
    input logic signed    [31:0] sel_corr_ns,
    input logic                  judge,
    input logic                  integ_open,
    input logic                  integ_done
);

  logic chk_rst;
  assign chk_rst = !rst_n;

  logic in_sync;
  assign in_sync = (state == KM_SS_SYNC) || (state == KM_SS_STABLE);

  // corrections since the last cycle start
  logic [1:0] corr_count_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) corr_count_q <= '0;
    else if (tm.ic_pulse) corr_count_q <= '0;
    else if (sel_corr_vld && corr_count_q != 2'd3) corr_count_q <= corr_count_q + 1'b1;
  end

  a_state_known :
  assert property (@(posedge clk) disable iff (chk_rst) state != km_sync_state_e'(3'd7));
  // the interrupt pulses exactly once per state change
  a_irq_change :
  assert property (@(posedge clk) disable iff (chk_rst) ##1 state_change == (state != $past(
      state
  )));
  a_sync_ok :
  assert property (@(posedge clk) disable iff (chk_rst) tctl.sync_ok == in_sync);
  a_role_states :
  assert property (@(posedge clk) disable iff (chk_rst)
      !restart && (regs.role == KM_ROLE_SC) |-> (state inside {KM_SS_INTEGRATE, KM_SS_SYNC,
                                                                KM_SS_STABLE}));
  a_free_quiet :
  assert property (@(posedge clk) disable iff (chk_rst)
      state == KM_SS_FREE |-> !tctl.corr_vld && !tctl.origin_vld && uns_req == SYNC_TX_NONE);
  a_corr_in_sync :
  assert property (@(posedge clk) disable iff (chk_rst) tctl.corr_vld |-> $past(in_sync));
  // the selected set lies inside expected +- precision, so do its mean and median
  a_corr_in_precision :
  assert property (@(posedge clk) disable iff (chk_rst) sel_corr_vld |-> (sel_corr_ns <= $signed(
      {16'b0, regs.precision}
  )) && (sel_corr_ns >= -$signed(
      {16'b0, regs.precision}
  )));
  a_one_corr_per_cycle :
  assert property (@(posedge clk) disable iff (chk_rst) sel_corr_vld |-> corr_count_q == '0);
  a_origin_or_clear :
  assert property (@(posedge clk) disable iff (chk_rst) !(tctl.origin_vld && tctl.origin_clear));
  a_cs_from_listen :
  assert property (@(posedge clk) disable iff (chk_rst)
      uns_req == SYNC_TX_CS |-> state == KM_SS_CS_WAIT && $past(
      state
  ) == KM_SS_LISTEN);
  a_ca_from_cs_wait :
  assert property (@(posedge clk) disable iff (chk_rst)
      uns_req == SYNC_TX_CA |-> state == KM_SS_CA_WAIT && $past(
      state
  ) == KM_SS_CS_WAIT);
  a_uns_req_pulse :
  assert property (@(posedge clk) disable iff (chk_rst)
      uns_req != SYNC_TX_NONE |=> uns_req == SYNC_TX_NONE);
  a_in_req_sm :
  assert property (@(posedge clk) disable iff (chk_rst) in_req |-> $past(
      regs.role == KM_ROLE_SM && in_sync
  ));
  a_judge_in_sync :
  assert property (@(posedge clk) disable iff (chk_rst) judge |-> in_sync);
  // the integration window exists only in the integrating states, and ends in integration
  a_window_state :
  assert property (@(posedge clk) disable iff (chk_rst)
      integ_open |-> state inside {KM_SS_INTEGRATE, KM_SS_LISTEN, KM_SS_CS_WAIT, KM_SS_CA_WAIT});
  a_window_no_uns :
  assert property (@(posedge clk) disable iff (chk_rst) integ_open |=> uns_req == SYNC_TX_NONE);
  a_window_done :
  assert property (@(posedge clk) disable iff (chk_rst) integ_done |=> state == KM_SS_SYNC || $past(
      restart
  ));
  // the trim is clamped symmetrically
  a_rate_range :
  assert property (@(posedge clk) disable iff (chk_rst)
      tctl.rate_vld |-> tctl.rate_adj != 24'sh80_0000);

  c_stable :
  cover property (@(posedge clk) disable iff (chk_rst) state == KM_SS_STABLE);
  c_ca_wait :
  cover property (@(posedge clk) disable iff (chk_rst) state == KM_SS_CA_WAIT);
  c_window_sm :
  cover property (@(posedge clk) disable iff (chk_rst) integ_open && state != KM_SS_INTEGRATE);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind km_sync_proto km_sync_proto_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .regs        (regs_i),
    .tm          (time_i),
    .tctl        (tctl_o),
    .state       (state_q),
    .state_change(state_change_o),
    .restart     (restart),
    .uns_req     (tx_uns_req_o),
    .in_req      (tx_in_req_o),
    .sel_corr_vld(sel_corr_vld),
    .sel_corr_ns (sel_corr_ns),
    .judge       (judge),
    .integ_open  (integ_open),
    .integ_done  (integ_done)
);
