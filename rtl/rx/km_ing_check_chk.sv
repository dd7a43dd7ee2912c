// Assertions for km_ing_check: state RAM port sharing, expiry sweep against the frame
// write-back, expired flags. Simulation and lint only.
module km_ing_check_chk
  import km_pkg::*;
  import km_ing_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      state_ren,
    input logic                      sweep_ren,
    input logic                      sweep_due,
    input km_vl_idx_t                sweep_idx,
    input logic                      state_wen,
    input km_vl_idx_t                state_waddr,
    input logic                      sweep_set,
    input km_vl_idx_t                sweep_set_vl,
    input logic       [  NUM_VL-1:0] state_valid,
    input logic       [  NUM_VL-1:0] expired,
    input logic                      c2_vld,
    input logic                      c2_is_vl,
    input logic                      c2_history,
    input logic                      c2_expired,
    input logic       [NUM_RULE-1:0] bag_ok
);

  logic chk_rst;
  assign chk_rst = !rst_n;

  a_sweep_idx :
  assert property (@(posedge clk) disable iff (chk_rst) int'(sweep_idx) < NUM_VL);
  // the frame path owns the read port; the sweep waits at most one cycle for it
  a_sweep_port :
  assert property (@(posedge clk) disable iff (chk_rst) !(sweep_ren && state_ren));
  a_frame_gap :
  assert property (@(posedge clk) disable iff (chk_rst) state_ren |=> !state_ren);
  a_sweep_wait :
  assert property (@(posedge clk) disable iff (chk_rst) sweep_due && !sweep_ren |=> sweep_ren);

  // The sweep marks a VL SWEEP_LAT cycles after reading it, never when the VL was written in
  // the read cycle or since.
  localparam int SWEEP_LAT = 3;
  logic       [SWEEP_LAT-1:0] wen_hist_q;
  km_vl_idx_t                 waddr_hist_q       [SWEEP_LAT];
  logic       [SWEEP_LAT-1:0] ren_hist_q;
  km_vl_idx_t                 ridx_hist_q        [SWEEP_LAT];
  logic                       written_since_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wen_hist_q <= '0;
      ren_hist_q <= '0;
    end else begin
      wen_hist_q <= {wen_hist_q[SWEEP_LAT-2:0], state_wen};
      ren_hist_q <= {ren_hist_q[SWEEP_LAT-2:0], sweep_ren};
    end
  end

  always_ff @(posedge clk) begin
    waddr_hist_q[0] <= state_waddr;
    ridx_hist_q[0]  <= sweep_idx;
    for (int i = 1; i < SWEEP_LAT; i++) begin
      waddr_hist_q[i] <= waddr_hist_q[i-1];
      ridx_hist_q[i]  <= ridx_hist_q[i-1];
    end
  end

  always_comb begin
    written_since_read = state_wen && (state_waddr == sweep_set_vl);
    for (int i = 0; i < SWEEP_LAT; i++) begin
      if (wen_hist_q[i] && (waddr_hist_q[i] == sweep_set_vl)) written_since_read = 1'b1;
    end
  end

  a_expire_write :
  assert property (@(posedge clk) disable iff (chk_rst) sweep_set |-> !written_since_read);
  a_expire_read :
  assert property (@(posedge clk) disable iff (chk_rst)
      sweep_set |-> ren_hist_q[SWEEP_LAT-1] && (ridx_hist_q[SWEEP_LAT-1] == sweep_set_vl));
  a_expire_valid :
  assert property (@(posedge clk) disable iff (chk_rst) (expired & ~state_valid) == '0);

  // an expired or fresh base never refuses a frame for its BAG
  a_no_history_pass :
  assert property (@(posedge clk) disable iff (chk_rst)
      c2_vld && c2_is_vl && !c2_history |-> (&bag_ok));

  c_expire :
  cover property (@(posedge clk) sweep_set);
  c_expired_frame :
  cover property (@(posedge clk) c2_vld && c2_is_vl && c2_expired);

endmodule

bind km_ing_check km_ing_check_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .state_ren   (state_ren),
    .sweep_ren   (sweep_ren),
    .sweep_due   (sweep_due_q),
    .sweep_idx   (sweep_idx_q),
    .state_wen   (c4_upd_q),
    .state_waddr (c4_vl_q),
    .sweep_set   (sweep_set),
    .sweep_set_vl(x3_vl_q),
    .state_valid (state_valid_q),
    .expired     (expired_q),
    .c2_vld      (c2_vld_q),
    .c2_is_vl    (c2_q.ctx.is_vl),
    .c2_history  (history),
    .c2_expired  (c2_expired_q),
    .bag_ok      (bag_ok)
);
