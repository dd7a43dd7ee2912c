// Bound checker for km_buf_mgr: valid/ready stability on every stream at the unit boundary, and
// the commit settle: nothing touches the locked VL's rings, its requests hold until taken.
module km_buf_mgr_chk
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input logic                       clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic         [        2:0] host_buf_tx_vld_i,
    input logic         [        2:0] buf_host_tx_rdy_o,
    input km_avst_tx_t  [        2:0] host_buf_tx_i,
    input logic                       sta_buf_diag_vld_i,
    input logic                       buf_sta_diag_rdy_o,
    input km_avst_tx_t                sta_buf_diag_i,
    input logic                       buf_shp_desc_vld_o,
    input logic                       shp_buf_desc_rdy_i,
    input km_txdesc_t                 buf_shp_desc_o,
    input logic                       shp_buf_rel_vld_i,
    input logic                       buf_shp_rel_rdy_o,
    input km_txdesc_t                 shp_buf_rel_i,
    input logic         [ NUM_CH-1:0] sch_buf_ttpop_vld_i,
    input logic         [ NUM_CH-1:0] buf_sch_ttpop_rdy_o,
    input km_tt_pop_t   [ NUM_CH-1:0] sch_buf_ttpop_i,
    input logic         [ NUM_CH-1:0] sch_buf_cmd_vld_i,
    input logic         [ NUM_CH-1:0] buf_sch_cmd_rdy_o,
    input km_rd_cmd_t   [ NUM_CH-1:0] sch_buf_cmd_i,
    input logic         [ NUM_CH-1:0] buf_sch_beat_vld_o,
    input logic         [ NUM_CH-1:0] sch_buf_beat_rdy_i,
    input km_beat_t     [ NUM_CH-1:0] buf_sch_beat_o,
    input km_txmeta_t   [ NUM_CH-1:0] buf_sch_meta_o,
    input logic                       red_buf_vld_i,
    input logic                       buf_red_rdy_o,
    input km_rxdeliv_t                red_buf_i,
    input logic         [        2:0] buf_host_rx_vld_o,
    input logic         [        2:0] host_buf_rx_rdy_i,
    input km_avst_rx_t  [        2:0] buf_host_rx_o,
    input logic         [ NUM_CH-1:0] pop_hold,
    input logic                       lock_vld,
    input km_vl_idx_t                 lock_vl,
    input logic         [ NUM_CH-1:0] push_vld,
    input logic         [ NUM_CH-1:0] push_rdy,
    /* verilator lint_off UNUSEDSIGNAL */  // class and VL are checked
    input km_txq_push_t               push,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [ NUM_CH-1:0] stl_vld,
    input logic         [ NUM_CH-1:0] stl_rdy,
    input km_stl_req_t  [ NUM_CH-1:0] stl_req,
    input logic                       add_vld,
    input logic                       add_rdy,
    input km_cell_t                   add_head,
    input logic         [DELTA_W-1:0] add_delta,
    input logic                       rcd_vld,
    input logic                       rcd_rdy,
    input km_txdesc_t                 rcd,
    /* verilator lint_off UNUSEDSIGNAL */  // vld and tbl are checked
    input km_tbus_req_t               host_all_tbus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       vltab_init_done
);
  // the host holds the table bus until the VL words are clear, so no answer comes late
  a_no_tbus_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_all_tbus_i.vld != '0) && (host_all_tbus_i.tbl == KM_TBL_VL) |-> vltab_init_done);

  // commit settle
  for (genvar c = 0; c < NUM_CH; c++) begin : g_settle
    a_hold_pop :
    assert property (@(posedge clk) disable iff (!rst_n) pop_hold[c] |-> !buf_sch_ttpop_rdy_o[c]);
    a_lock_pop :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_buf_ttpop_vld_i[c] && buf_sch_ttpop_rdy_o[c] |->
        !(lock_vld && (sch_buf_ttpop_i[c].vl == lock_vl)));
    a_lock_push :
    assert property (@(posedge clk) disable iff (!rst_n)
      push_vld[c] && push_rdy[c] && (push.cls == KM_CLS_TT) |->
        !(lock_vld && (push.vl == lock_vl)));
    a_stl :
    assert property (@(posedge clk) disable iff (!rst_n)
      stl_vld[c] && !stl_rdy[c] |=> stl_vld[c] && $stable(
        stl_req[c]
    ));
  end
  a_add :
  assert property (@(posedge clk) disable iff (!rst_n) add_vld && !add_rdy |=> add_vld && $stable(
      {add_head, add_delta}
  ));
  a_rcd :
  assert property (@(posedge clk) disable iff (!rst_n) rcd_vld && !rcd_rdy |=> rcd_vld && $stable(
      rcd
  ));

  // outputs of this unit
  a_shp_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_shp_desc_vld_o && !shp_buf_desc_rdy_i |=> buf_shp_desc_vld_o && $stable(
      buf_shp_desc_o
  ));

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      buf_sch_beat_vld_o[c] && !sch_buf_beat_rdy_i[c] |=>
        buf_sch_beat_vld_o[c] && $stable(
        buf_sch_beat_o[c]
    ));
    a_meta :
    assert property (@(posedge clk) disable iff (!rst_n)
      buf_sch_beat_vld_o[c] && buf_sch_beat_o[c].sop && !sch_buf_beat_rdy_i[c] |=>
        $stable(
        buf_sch_meta_o[c]
    ));
    // inputs: the scheduler holds its requests
    a_ttpop_in :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_buf_ttpop_vld_i[c] && !buf_sch_ttpop_rdy_o[c] |=>
        sch_buf_ttpop_vld_i[c] && $stable(
        sch_buf_ttpop_i[c]
    ));
    a_cmd_in :
    assert property (@(posedge clk) disable iff (!rst_n)
      sch_buf_cmd_vld_i[c] && !buf_sch_cmd_rdy_o[c] |=>
        sch_buf_cmd_vld_i[c] && $stable(
        sch_buf_cmd_i[c]
    ));
  end

  for (genvar k = 0; k < 3; k++) begin : g_host
    a_host_rx :
    assert property (@(posedge clk) disable iff (!rst_n)
      buf_host_rx_vld_o[k] && !host_buf_rx_rdy_i[k] |=>
        buf_host_rx_vld_o[k] && $stable(
        buf_host_rx_o[k]
    ));
    a_host_tx_in :
    assert property (@(posedge clk) disable iff (!rst_n)
      host_buf_tx_vld_i[k] && !buf_host_tx_rdy_o[k] |=>
        host_buf_tx_vld_i[k] && $stable(
        host_buf_tx_i[k]
    ));
  end

  a_diag_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    sta_buf_diag_vld_i && !buf_sta_diag_rdy_o |=> sta_buf_diag_vld_i && $stable(
      sta_buf_diag_i
  ));
  a_shp_rel_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    shp_buf_rel_vld_i && !buf_shp_rel_rdy_o |=> shp_buf_rel_vld_i && $stable(
      shp_buf_rel_i
  ));
  a_red_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    red_buf_vld_i && !buf_red_rdy_o |=> red_buf_vld_i && $stable(
      red_buf_i
  ));
endmodule

bind km_buf_mgr km_buf_mgr_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .host_buf_tx_vld_i(host_buf_tx_vld_i),
    .buf_host_tx_rdy_o(buf_host_tx_rdy_o),
    .host_buf_tx_i(host_buf_tx_i),
    .sta_buf_diag_vld_i(sta_buf_diag_vld_i),
    .buf_sta_diag_rdy_o(buf_sta_diag_rdy_o),
    .sta_buf_diag_i(sta_buf_diag_i),
    .buf_shp_desc_vld_o(buf_shp_desc_vld_o),
    .shp_buf_desc_rdy_i(shp_buf_desc_rdy_i),
    .buf_shp_desc_o(buf_shp_desc_o),
    .shp_buf_rel_vld_i(shp_buf_rel_vld_i),
    .buf_shp_rel_rdy_o(buf_shp_rel_rdy_o),
    .shp_buf_rel_i(shp_buf_rel_i),
    .sch_buf_ttpop_vld_i(sch_buf_ttpop_vld_i),
    .buf_sch_ttpop_rdy_o(buf_sch_ttpop_rdy_o),
    .sch_buf_ttpop_i(sch_buf_ttpop_i),
    .sch_buf_cmd_vld_i(sch_buf_cmd_vld_i),
    .buf_sch_cmd_rdy_o(buf_sch_cmd_rdy_o),
    .sch_buf_cmd_i(sch_buf_cmd_i),
    .buf_sch_beat_vld_o(buf_sch_beat_vld_o),
    .sch_buf_beat_rdy_i(sch_buf_beat_rdy_i),
    .buf_sch_beat_o(buf_sch_beat_o),
    .buf_sch_meta_o(buf_sch_meta_o),
    .red_buf_vld_i(red_buf_vld_i),
    .buf_red_rdy_o(buf_red_rdy_o),
    .red_buf_i(red_buf_i),
    .buf_host_rx_vld_o(buf_host_rx_vld_o),
    .host_buf_rx_rdy_i(host_buf_rx_rdy_i),
    .buf_host_rx_o(buf_host_rx_o),
    .pop_hold(pop_hold),
    .lock_vld(lock_vld),
    .lock_vl(lock_vl),
    .push_vld(push_vld),
    .push_rdy(push_rdy),
    .push(push),
    .stl_vld(stl_vld),
    .stl_rdy(stl_rdy),
    .stl_req(stl_req),
    .add_vld(add_vld),
    .add_rdy(add_rdy),
    .add_head(add_head),
    .add_delta(add_delta),
    .rcd_vld(rcd_vld),
    .rcd_rdy(rcd_rdy),
    .rcd(rcd),
    .host_all_tbus_i(host_all_tbus_i),
    .vltab_init_done(vltab_init_done)
);
