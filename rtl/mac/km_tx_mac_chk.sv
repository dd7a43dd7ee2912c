// Bound checker for km_tx_mac: handshakes, framing invariants, done accounting, skid, record
// queue and packer bounds, PAUSE timer.
module km_tx_mac_chk
  import km_pkg::*;
  import km_mac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sch_txm_beat_vld_i,
    input logic txm_sch_beat_rdy_o,
    input km_beat_t sch_txm_beat_i,
    input km_txmeta_t sch_txm_meta_i,
    input logic sch_txm_abort_i,
    input logic txm_sch_paused_o,
    input logic txm_sch_held_sop_o,
    input logic txm_sch_sop_lane4_o,
    input logic rxm_txm_pause_vld_i,
    input km_pause_t rxm_txm_pause_i,
    input logic txm_all_done_vld_o,
    input logic txm_phy_vld_o,
    input logic phy_txm_rdy_i,
    input km_xgmii_t txm_phy_xgmii_o,
    input km_rate_e txm_phy_rate_o,
    input logic cut_held_i,  // an abort cuts a held frame
    input logic abort_pend_i,
    input logic [2:0] abort_ahead_i,  // target frame number - frames ended
    input logic [2:0] in_flight_i,  // sops accepted - frames ended
    input logic [1:0] skid_cnt_i,
    input logic skid_push_i,
    input logic skid_pop_i,
    input logic [1:0] rec_cnt_i,
    input logic rec_push_i,
    input logic rec_pop_i,
    input logic [PACK_FILL_W-1:0] pack_fill_i,
    input logic pack_insert_i,
    input logic [PACK_FILL_W-1:0] pack_end_i,
    // GAP chunk after a port-rate change
    input km_rate_e port_rate_i,
    input logic fr_idle_i,  // framer waiting for a sop
    input logic [LANE_W-1:0] lane_i,  // framer's lane: idle lanes of the last word when idle
    input logic head_sop_i,  // a sop at the skid head, not discarded
    input km_rate_e head_rate_i,
    input logic slot_free_i,
    input logic gap_load_i,  // a chunk loaded while idle that is not a PRE
    input logic chunk_take_i,
    input km_txchunk_t chunk_i,
    input km_txlane_t [LANES-1:0] pack_win_i,  // the word the packer is filling
    input km_rate_e pack_rate_i,
    input logic pack_emit_i,
    input logic pack_out_free_i
);

  // disable iff on multi-cycle properties becomes a sampled reset in the linter: checker only
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [LANES-1:0] START_LANES_10G = (1 << 0) | (1 << HALF_LANES);  // lanes 0 and 4
  localparam int MAX_OUTSTANDING = 4;  // frames between sop accepted and done: skid, framer, line

  logic [LANES-1:0] start_lane;
  logic [LANES-1:0] term_lane;
  logic word_acc;
  logic sop_acc;
  logic line_in_frame_q;
  km_rate_e line_rate_q;
  int outstanding_q;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      start_lane[i] = txm_phy_xgmii_o.c[i] && (txm_phy_xgmii_o.d[8*i+:8] == XGMII_START);
      term_lane[i]  = txm_phy_xgmii_o.c[i] && (txm_phy_xgmii_o.d[8*i+:8] == XGMII_TERM);
    end
  end

  assign word_acc = txm_phy_vld_o && phy_txm_rdy_i;
  assign sop_acc  = sch_txm_beat_vld_i && txm_sch_beat_rdy_o && sch_txm_beat_i.sop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_in_frame_q <= 1'b0;
      line_rate_q <= KM_RATE_10G;
      outstanding_q <= 0;
    end else begin
      if (word_acc && (|start_lane)) begin
        line_in_frame_q <= 1'b1;
        line_rate_q <= txm_phy_rate_o;
      end else if (word_acc && (|term_lane)) begin
        line_in_frame_q <= 1'b0;
      end
      outstanding_q <= outstanding_q + (sop_acc ? 1 : 0) - (txm_all_done_vld_o ? 1 : 0);
    end
  end

  // ---------------------------------------------------------------- handshakes
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txm_phy_vld_o && !phy_txm_rdy_i |=> txm_phy_vld_o
                   && $stable(
      txm_phy_xgmii_o
  ) && $stable(
      txm_phy_rate_o
  ));

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_txm_beat_vld_i && !txm_sch_beat_rdy_o |=> sch_txm_beat_vld_i
                   && $stable(
      sch_txm_beat_i
  ) && $stable(
      sch_txm_meta_i
  ));

  a_in_empty_at_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_txm_beat_vld_i && !sch_txm_beat_i.eop |-> sch_txm_beat_i.empty == '0);

  // ---------------------------------------------------------------- framing
  // a held word carries its frame's /S/: lane 0, or lane 4 at 10G
  a_hold_on_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txm_phy_vld_o && txm_phy_xgmii_o.hold |-> start_lane[0]
                   || ((txm_phy_rate_o == KM_RATE_10G) && start_lane[HALF_LANES]));

  a_lane4_with_held_sop :
  assert property (@(posedge clk) disable iff (!rst_n) txm_sch_sop_lane4_o |-> txm_sch_held_sop_o);

  a_start_lane_10g :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txm_phy_vld_o && (txm_phy_rate_o == KM_RATE_10G)
                   |-> (start_lane & ~START_LANES_10G) == '0);

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) txm_phy_vld_o |-> $onehot0(start_lane));

  a_one_term :
  assert property (@(posedge clk) disable iff (!rst_n) txm_phy_vld_o |-> $onehot0(term_lane));

  // the IFG never lets /S/ and /T/ share a word
  a_start_term_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txm_phy_vld_o |-> !((|start_lane) && (|term_lane)));

  a_start_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txm_phy_vld_o && (|start_lane) |-> !line_in_frame_q);

  a_rate_stable_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txm_phy_vld_o && line_in_frame_q |-> txm_phy_rate_o == line_rate_q);

  // ---------------------------------------------------------------- done and abort
  a_done_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txm_all_done_vld_o |-> (outstanding_q > 0) || sop_acc);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= MAX_OUTSTANDING);

  // a pending abort always aims at a frame between its sop and the end of its framing
  a_abort_target_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_pend_i |-> (abort_ahead_i != '0) && (abort_ahead_i <= in_flight_i));

  a_no_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n) !cut_held_i);

  // ---------------------------------------------------------------- queues and packer
  a_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   skid_push_i |-> (skid_cnt_i < 2'd2) || skid_pop_i);

  a_skid_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) skid_pop_i |-> skid_cnt_i != '0);

  a_rec_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_push_i |-> (rec_cnt_i < 2'd2) || rec_pop_i);

  a_rec_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop_i |-> rec_cnt_i != '0);

  a_pack_fill :
  assert property (@(posedge clk) disable iff (!rst_n) pack_fill_i <= PACK_FILL_W'(LANES));

  a_pack_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pack_insert_i |-> pack_end_i <= PACK_FILL_W'(PACK_LANES));

  // ---------------------------------------------------------------- GAP chunk
  logic gap_vld_q;  // the chunk register holds a GAP chunk
  logic gap_take;
  logic gap_lanes_idle;
  logic gap_word_q;  // the output register holds the GAP word

  assign gap_take = gap_vld_q && chunk_take_i;

  // a GAP completes its word (asserted below), so the packer emits it as it takes the chunk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_vld_q  <= 1'b0;
      gap_word_q <= 1'b0;
    end else begin
      if (slot_free_i) gap_vld_q <= gap_load_i;
      if (pack_out_free_i) gap_word_q <= pack_emit_i && gap_take;
    end
  end

  // the lanes the GAP writes and the lanes of its word already in the packer are all idle
  always_comb begin
    gap_lanes_idle = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      if ((NBYTES_W'(i) < chunk_i.n) && (chunk_i.lane[i] != TXLANE_IDLE)) gap_lanes_idle = 1'b0;
    end
    for (int i = 0; i < LANES; i++) begin
      if ((PACK_FILL_W'(i) < pack_fill_i) && (pack_win_i[i] != TXLANE_IDLE)) gap_lanes_idle = 1'b0;
    end
  end

  // once the port rate differs from the rate of a partly idle last word, an idle framer loads a
  // GAP chunk of that rate in its next free slot, unless the skid head is a sop of that rate
  a_gap_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fr_idle_i && (lane_i != '0) && (pack_rate_i != port_rate_i) && slot_free_i
                   && !(head_sop_i && (head_rate_i == pack_rate_i))
                   |=> gap_vld_q && (lane_i == '0) && (chunk_i.rate == $past(
      pack_rate_i
  )));

  // a GAP taken fills a partly idle word to exactly 8 lanes with idles, at the packer's rate
  a_gap_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gap_take |-> (chunk_i.kind == CK_IDLE) && (chunk_i.skip == '0)
                   && (pack_fill_i != '0)
                   && ((pack_fill_i + PACK_FILL_W'(chunk_i.n)) == PACK_FILL_W'(LANES))
                   && (chunk_i.rate == pack_rate_i) && gap_lanes_idle);

  c_gap_flush :
  cover property (@(posedge clk) disable iff (!rst_n) gap_take);
  // the decision gate waits for the old adapter to take the GAP word
  c_gap_wait :
  cover property (@(posedge clk) disable iff (!rst_n) gap_word_q && !phy_txm_rdy_i);
  // the GAP waits behind a full idle word (/T/ on lanes 5 to 7): two old word times
  c_gap_wait_two :
  cover property (@(posedge clk) disable iff (!rst_n)
                  gap_vld_q && txm_phy_vld_o && !phy_txm_rdy_i && !(|term_lane));

  // ---------------------------------------------------------------- PAUSE
  a_pause_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxm_txm_pause_vld_i && (rxm_txm_pause_i.quanta == '0) |=> !txm_sch_paused_o);

  a_pause_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxm_txm_pause_vld_i && (rxm_txm_pause_i.quanta != '0) |=> txm_sch_paused_o);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) sch_txm_abort_i);
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) word_acc && txm_phy_xgmii_o.hold);
  c_hold_lane4 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  word_acc && txm_phy_xgmii_o.hold && start_lane[HALF_LANES]);
  c_start_lane4 :
  cover property (@(posedge clk) disable iff (!rst_n) word_acc && start_lane[4]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind km_tx_mac km_tx_mac_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_txm_beat_vld_i (sch_txm_beat_vld_i),
    .txm_sch_beat_rdy_o (txm_sch_beat_rdy_o),
    .sch_txm_beat_i     (sch_txm_beat_i),
    .sch_txm_meta_i     (sch_txm_meta_i),
    .sch_txm_abort_i    (sch_txm_abort_i),
    .txm_sch_paused_o   (txm_sch_paused_o),
    .txm_sch_held_sop_o (txm_sch_held_sop_o),
    .txm_sch_sop_lane4_o(txm_sch_sop_lane4_o),
    .rxm_txm_pause_vld_i(rxm_txm_pause_vld_i),
    .rxm_txm_pause_i    (rxm_txm_pause_i),
    .txm_all_done_vld_o (txm_all_done_vld_o),
    .txm_phy_vld_o      (txm_phy_vld_o),
    .phy_txm_rdy_i      (phy_txm_rdy_i),
    .txm_phy_xgmii_o    (txm_phy_xgmii_o),
    .txm_phy_rate_o     (txm_phy_rate_o),
    .cut_held_i         (abort_fire && meta_q.hold),
    .abort_pend_i       (abort_pend_q),
    .abort_ahead_i      (abort_target_q - fin_cnt_q),
    .in_flight_i        (in_cnt_q - fin_cnt_q),
    .skid_cnt_i         (skid_cnt_q),
    .skid_push_i        (skid_push),
    .skid_pop_i         (skid_pop),
    .rec_cnt_i          (u_done.rec_cnt_q),
    .rec_push_i         (rec_push),
    .rec_pop_i          (u_done.rec_pop),
    .pack_fill_i        (u_pack.fill_q),
    .pack_insert_i      (u_pack.insert),
    .pack_end_i         (u_pack.fill_end),
    .port_rate_i        (host_txm_rate_i),
    .fr_idle_i          (fr_state_q == FR_IDLE),
    .lane_i             (lane_q),
    .head_sop_i         (head_vld && !discard_q && head_beat.sop),
    .head_rate_i        (head_meta.rate),
    .slot_free_i        (slot_free),
    .gap_load_i         (chunk_load && (fr_state_q == FR_IDLE) && !meta_load),
    .chunk_take_i       (chunk_take),
    .chunk_i            (chunk_q),
    .pack_win_i         (u_pack.win_q[LANES-1:0]),
    .pack_rate_i        (u_pack.rate_q),
    .pack_emit_i        (u_pack.emit),
    .pack_out_free_i    (u_pack.out_free)
);
