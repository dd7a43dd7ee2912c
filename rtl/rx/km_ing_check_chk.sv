// Assertions for km_ing_check: state RAM port sharing with the expiry sweep, expired flags.
// Simulation and lint only; the sweep's own properties are in km_vl_expiry_chk.
module km_ing_check_chk
  import km_pkg::*;
  import km_ing_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      state_ren,
    input logic                      sweep_ren,
    input logic                      sweep_due,
    input logic       [  NUM_VL-1:0] state_valid,
    input logic       [  NUM_VL-1:0] expired,
    input logic                      c2_vld,
    input logic                      c2_is_vl,
    input logic                      c2_history,
    input logic                      c2_expired,
    input logic       [NUM_RULE-1:0] bag_ok,
    input logic                      upd,
    input logic                      psn_upd,
    input km_vl_idx_t                upd_vl
);

  logic chk_rst;
  assign chk_rst = !rst_n;

  // the frame path owns the read port; the sweep waits at most one cycle for it
  a_frame_gap :
  assert property (@(posedge clk) disable iff (chk_rst) state_ren |=> !state_ren);
  a_sweep_wait :
  assert property (@(posedge clk) disable iff (chk_rst) sweep_due && !sweep_ren |=> sweep_ren);
  a_expire_valid :
  assert property (@(posedge clk) disable iff (chk_rst) (expired & ~state_valid) == '0);

  // an expired or fresh base never refuses a frame for its BAG
  a_no_history_pass :
  assert property (@(posedge clk) disable iff (chk_rst)
      c2_vld && c2_is_vl && !c2_history |-> (&bag_ok));

  // a refused frame rewrites PSN only of a VL that has state, never beside a full write
  a_psn_upd_state :
  assert property (@(posedge clk) disable iff (chk_rst) psn_upd |-> state_valid[upd_vl] && !upd);
  c_psn_resync :
  cover property (@(posedge clk) psn_upd);

  c_expired_frame :
  cover property (@(posedge clk) c2_vld && c2_is_vl && c2_expired);

endmodule

bind km_ing_check km_ing_check_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .state_ren  (state_ren),
    .sweep_ren  (sweep_ren),
    .sweep_due  (u_expiry.due_q),
    .state_valid(state_valid_q),
    .expired    (expired_q),
    .c2_vld     (c2_vld_q),
    .c2_is_vl   (c2_q.ctx.is_vl),
    .c2_history (history),
    .c2_expired (c2_expired_q),
    .bag_ok     (bag_ok),
    .upd        (c4_upd_q),
    .psn_upd    (c4_psn_upd_q),
    .upd_vl     (c4_vl_q)
);
