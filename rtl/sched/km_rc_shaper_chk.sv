// Assertions for km_rc_shaper (simulation and lint only), bound into every instance.
module km_rc_shaper_chk
  import km_pkg::*;
(
    input logic             clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic             buf_shp_desc_vld_i,
    input logic             shp_buf_desc_rdy_o,
    input km_txdesc_t       buf_shp_desc_i,
    input logic             shp_buf_rel_vld_o,
    input logic             buf_shp_rel_rdy_i,
    input km_txdesc_t       shp_buf_rel_o,
    input logic             shp_buf_rel_drop_o,
    input logic             out_push,
    input logic       [2:0] out_used_q,
    input logic       [2:0] credit_q,
    input logic             sd_release,
    input logic             init_q,
    input logic             phase_odd_q,
    // state RAM lanes (vlq, pace) and the two writers
    input logic             q_wen,
    input km_vl_idx_t       q_waddr,
    input logic             pace_wen,
    input km_vl_idx_t       pace_waddr,
    input logic             enq_wr,
    input logic             sweep_wr
);

  localparam int OUT_DEPTH = 4;

  // valid/ready: a released frame holds until accepted, and so must the upstream descriptor.
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    shp_buf_rel_vld_o && !buf_shp_rel_rdy_i |=>
      shp_buf_rel_vld_o && $stable(
      shp_buf_rel_o
  ) && $stable(
      shp_buf_rel_drop_o
  ))
  else $error("km_rc_shaper: release changed before it was accepted");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_shp_desc_vld_i && !shp_buf_desc_rdy_o |=> buf_shp_desc_vld_i && $stable(
      buf_shp_desc_i
  ))
  else $error("km_rc_shaper: incoming descriptor changed before it was accepted");

  // The output FIFO never overflows and the credits account for every entry.
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_used_q <= 3'(OUT_DEPTH) && !(out_push && out_used_q == 3'(OUT_DEPTH)))
  else $error("km_rc_shaper: output FIFO overflow");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q + out_used_q <= 3'(OUT_DEPTH))
  else $error("km_rc_shaper: credits exceed free entries");

  // Sweep decisions land on even cycles with a credit left, and nothing runs before the state
  // is cleared.
  a_sweep_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sd_release |-> !phase_odd_q)
  else $error("km_rc_shaper: sweep decision out of phase");

  a_sweep_credit :
  assert property (@(posedge clk) disable iff (!rst_n) sd_release |-> credit_q != '0)
  else $error("km_rc_shaper: sweep release without a credit");

  a_no_work_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_q |-> !shp_buf_desc_rdy_o && !sd_release)
  else $error("km_rc_shaper: work accepted before the state RAM was cleared");

  // The merged state RAM has one write address: both lanes written in a cycle share it, and the
  // enqueue (even cycles) and sweep (odd cycles) writes never meet.
  a_state_one_addr :
  assert property (@(posedge clk) disable iff (!rst_n) q_wen && pace_wen |-> q_waddr == pace_waddr)
  else $error("km_rc_shaper: vlq and pace written at two addresses in one cycle");

  a_enq_wr_phase :
  assert property (@(posedge clk) disable iff (!rst_n) enq_wr |-> !phase_odd_q && !sweep_wr)
  else $error("km_rc_shaper: enqueue write out of phase or with a sweep write");

  a_sweep_wr_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_wr |-> phase_odd_q)
  else $error("km_rc_shaper: sweep write out of phase");

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) shp_buf_rel_vld_o && shp_buf_rel_drop_o);
  c_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) credit_q == '0);

endmodule

bind km_rc_shaper km_rc_shaper_chk u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .buf_shp_desc_vld_i(buf_shp_desc_vld_i),
    .shp_buf_desc_rdy_o(shp_buf_desc_rdy_o),
    .buf_shp_desc_i    (buf_shp_desc_i),
    .shp_buf_rel_vld_o (shp_buf_rel_vld_o),
    .buf_shp_rel_rdy_i (buf_shp_rel_rdy_i),
    .shp_buf_rel_o     (shp_buf_rel_o),
    .shp_buf_rel_drop_o(shp_buf_rel_drop_o),
    .out_push          (out_push),
    .out_used_q        (out_used),
    .credit_q          (credit),
    .sd_release        (sd_release),
    .init_q            (init_q),
    .phase_odd_q       (phase_odd_q),
    .q_wen             (q_wen),
    .q_waddr           (q_waddr),
    .pace_wen          (pace_wen),
    .pace_waddr        (pace_waddr),
    .enq_wr            (ew_vld_q && !ew_drop_q),
    .sweep_wr          (sw_rel_q || sw_expire_q)
);
