// Bound checker for km_rx_mac: output framing, flags at eop, stamp queue, one beat per cycle
// from the checker, PAUSE pulse beside its event, an oversize frame reported once it ends.
module km_rx_mac_chk
  import km_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         rxm_ing_vld_o,
    /* verilator lint_off UNUSEDSIGNAL */  // whole structs, some fields checked
    input km_rxmac_t    rxm_ing_o,
    input logic         rxm_txm_pause_vld_o,
    input km_port_evt_t rxm_sta_evt_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         stamp_ovf_i,
    input logic         stamp_unf_i,
    input logic         emit_final_i,
    input logic         emit_norm_i,
    input logic         flush_i,
    input logic         fin_load_i,
    input logic         report_i,             // the verdict in flush carries the frame's event
    input logic         shift_i,
    input km_rate_e     rate_i
);

  localparam int MAX_BEATS = (MAX_STORED + BEAT_BYTES - 1) / BEAT_BYTES;

  // disable iff on multi-cycle properties becomes a sampled reset in the linter: checker only
  /* verilator lint_off SYNCASYNCNET */

  logic in_frame_q;
  int   beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      beats_q <= 0;
    end else if (rxm_ing_vld_o) begin
      in_frame_q <= !rxm_ing_o.beat.eop;
      beats_q <= rxm_ing_o.beat.eop ? 0 : beats_q + 1;
    end
  end

  a_sop_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxm_ing_vld_o |-> (rxm_ing_o.beat.sop == !in_frame_q));

  a_empty_at_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxm_ing_vld_o && !rxm_ing_o.beat.eop |-> rxm_ing_o.beat.empty == '0);

  a_flags_at_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxm_ing_vld_o && !rxm_ing_o.beat.eop
                   |-> !(rxm_ing_o.fcs_err || rxm_ing_o.runt || rxm_ing_o.oversize
                         || rxm_ing_o.phy_err));

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_ing_vld_o |-> beats_q < MAX_BEATS);

  a_stamp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !stamp_ovf_i);

  a_stamp_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !stamp_unf_i);

  // the held beat leaves either as a frame's last beat or when the next word arrives, never both
  a_one_emit :
  assert property (@(posedge clk) disable iff (!rst_n) !(emit_final_i && emit_norm_i));

  // every verdict is reported the cycle after it is written
  a_fin_reported :
  assert property (@(posedge clk) disable iff (!rst_n) fin_load_i |=> flush_i);

  a_pause_with_event :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxm_txm_pause_vld_o == rxm_sta_evt_o.pause_rx);

  a_octets_with_rx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !rxm_sta_evt_o.rx |-> rxm_sta_evt_o.rx_octets == '0);

  // an oversize frame's eop leaves at the cut, its event once the frame ends on the line, before
  // the next frame's
  logic report_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) report_owed_q <= 1'b0;
    else if (flush_i) report_owed_q <= !report_i;
  end

  a_cut_reported_once :
  assert property (@(posedge clk) disable iff (!rst_n) flush_i && !report_i |-> !report_owed_q);

  // octets are the whole frame's: past MAX_FRAME only for an oversize frame (or a PHY error
  // seen before its cut)
  a_oversize_octets :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxm_sta_evt_o.oversize |-> rxm_sta_evt_o.rx_octets > km_len_t'(MAX_FRAME));

  a_long_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxm_sta_evt_o.rx && rxm_sta_evt_o.rx_octets > km_len_t'(MAX_FRAME)
                   |-> rxm_sta_evt_o.oversize || rxm_sta_evt_o.phy_err);

  a_one_error :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rxm_sta_evt_o.phy_err, rxm_sta_evt_o.runt, rxm_sta_evt_o.oversize, rxm_sta_evt_o.fcs_err}
  ));

  a_shift_10g_only :
  assert property (@(posedge clk) disable iff (!rst_n) shift_i |-> rate_i == KM_RATE_10G);

  c_pause :
  cover property (@(posedge clk) disable iff (!rst_n) rxm_txm_pause_vld_o);
  c_shift :
  cover property (@(posedge clk) disable iff (!rst_n) shift_i);
  c_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) rxm_ing_vld_o && rxm_ing_o.oversize);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind km_rx_mac km_rx_mac_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rxm_ing_vld_o      (rxm_ing_vld_o),
    .rxm_ing_o          (rxm_ing_o),
    .rxm_txm_pause_vld_o(rxm_txm_pause_vld_o),
    .rxm_sta_evt_o      (rxm_sta_evt_o),
    .stamp_ovf_i        (stamp_ovf),
    .stamp_unf_i        (stamp_unf),
    .emit_final_i       (emit_final),
    .emit_norm_i        (emit_norm),
    .flush_i            (flush_q),
    .fin_load_i         (fin_load),
    .report_i           (fin_q.report),
    .shift_i            (u_align.shift_q),
    .rate_i             (u_align.prev_rate_q)
);
