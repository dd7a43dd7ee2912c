// Assertions for km_redundancy: valid/ready stability, grant, output FIFO bound, RAM port and
// state hazards, expiry sweep. Simulation and lint only.
/* verilator lint_off UNUSEDSIGNAL */  // a checker looks at parts of the structs it is given
module km_redundancy_chk
  import km_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic         [NUM_CH-1:0] in_vld,
    input logic         [NUM_CH-1:0] in_rdy,
    input km_rxdesc_t   [NUM_CH-1:0] in_desc,
    input logic                      out_vld,
    input logic                      out_rdy,
    input km_rxdeliv_t               out,
    input km_tbus_rsp_t              tbus_rsp,
    // internals
    input logic                      out_push,
    input logic                      out_full,
    input logic                      tbus_rd_busy,
    input logic                      lookup_vld,
    input logic                      state_ren,
    input km_vl_idx_t                state_raddr,
    input logic                      state_wen,
    input km_vl_idx_t                state_waddr,
    input logic                      bank_transition,
    input logic                      old_lookup,       // lookup also reads the old bank
    input logic                      old_skew_sel,     // decision uses the old bank's SKEW_MAX
    // expiry sweep
    input logic                      sweep_ren,
    input logic                      sweep_due,
    input logic                      last_set,
    input logic                      state_zero_wen,
    input logic         [NUM_VL-1:0] state_valid,
    input logic         [NUM_VL-1:0] last_expired,
    input logic         [NUM_VL-1:0] zero_expired
);

  // r0 takes at most a few FIFO-held descriptors back to back; ingress sends one per 9 cycles
  localparam int SWEEP_WAIT_MAX = 64;

  logic chk_rst;
  assign chk_rst = !rst_n;

  a_out_stable :
  assert property (@(posedge clk) disable iff (chk_rst) out_vld && !out_rdy |=> out_vld && $stable(
      out
  ));
  a_grant :
  assert property (@(posedge clk) disable iff (chk_rst) $onehot0(
      in_rdy
  ) && ((in_rdy & ~in_vld) == '0));
  a_out_fifo :
  assert property (@(posedge clk) disable iff (chk_rst) !(out_push && out_full));
  a_port_share :
  assert property (@(posedge clk) disable iff (chk_rst) !(tbus_rd_busy && lookup_vld));
  a_state_raw :
  assert property (@(posedge clk) disable iff (chk_rst)
      state_ren |-> !(state_wen && (state_waddr == state_raddr)));
  a_tbus_zero :
  assert property (@(posedge clk) disable iff (chk_rst) (tbus_rsp.ack == '0) |-> tbus_rsp.rdata == '0);

  // inputs from the ingress channels follow valid/ready
  for (genvar c = 0; c < NUM_CH; c++) begin : g_in
    a_in_stable :
    assert property (@(posedge clk) disable iff (chk_rst)
        in_vld[c] && !in_rdy[c] |=> in_vld[c] && $stable(
        in_desc[c]
    ));
  end

  // the old bank is read only for a lookup during transition [S1]
  a_old_lookup :
  assert property (@(posedge clk) disable iff (chk_rst) old_lookup |-> bank_transition);

  // expiry sweep: free read cycles only (its own properties are in km_vl_expiry_chk)
  a_sweep_wait :
  assert property (@(posedge clk) disable iff (chk_rst)
      sweep_due |-> ##[0:SWEEP_WAIT_MAX] sweep_ren);
  a_zero_wen :
  assert property (@(posedge clk) disable iff (chk_rst) state_zero_wen |-> state_wen);
  a_expired_valid :
  assert property (@(posedge clk) disable iff (chk_rst)
      ((last_expired | zero_expired) & ~state_valid) == '0);

  c_last_expire :
  cover property (@(posedge clk) last_set);
  c_old_skew :
  cover property (@(posedge clk) old_skew_sel);
  c_redundant :
  cover property (@(posedge clk) out_vld && out_rdy && !out.keep);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind km_redundancy km_redundancy_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_vld         (ing_red_vld_i),
    .in_rdy         (red_ing_rdy_o),
    .in_desc        (ing_red_i),
    .out_vld        (red_buf_vld_o),
    .out_rdy        (buf_red_rdy_i),
    .out            (red_buf_o),
    .tbus_rsp       (red_host_tbus_o),
    .out_push       (r4_vld_q),
    .out_full       (out_full),
    .tbus_rd_busy   (u_vltab.rd_go_q),
    .lookup_vld     (u_vltab.lookup_vld_i),
    .state_ren      (state_ren),
    .state_raddr    (rs_desc_q.vl),
    .state_wen      (state_wen),
    .state_waddr    (state_waddr),
    .bank_transition(host_all_bank_i.transition),
    .old_lookup     (u_vltab.lookup_vld_i && u_vltab.transition_i),
    .old_skew_sel   (pipe_vld_q[3] && r3_old_skew_q),
    .sweep_ren      (sweep_ren),
    .sweep_due      (u_expiry.due_q),
    .last_set       (sweep_last_set),
    .state_zero_wen (state_zero_wen),
    .state_valid    (state_valid_q),
    .last_expired   (last_expired_q),
    .zero_expired   (zero_expired_q)
);
