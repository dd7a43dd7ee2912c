// Assertions for km_host_commit: swaps only at the armed target's cycle start, the shadow held
// while locked, one CRC step per image word and a whole image before arming, read handshake,
// and past the point of no return neither a move nor a failure but a jump; TRANSITION timed
// from the target's cycle start, and the release after it.
module km_host_commit_chk
  import km_pkg::*;
  import km_host_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // a few fields of each struct are checked
    input km_regs_t regs_i,
    input km_time_t time_i,
    input km_bank_t bank_o,
    input km_tb_rd_t tb_o,
    input logic [31:0] word_s0,  // count words are small
    /* verilator lint_on UNUSEDSIGNAL */
    input km_rate_e [NUM_CH-1:0] rate_shadow_i,
    input logic direct_swap,
    input logic shadow_locked_o,
    input logic tb_vld_o,
    input logic tb_rdy_i,
    input logic tb_done_i,
    input logic outstanding_q,
    input logic start,
    input logic word_done,
    input logic word_vld_s0,
    input km_img_kind_e kind_s0,
    input logic [31:0] crc_q,
    input logic arm_now,  // image passed: leaving the drain for arming
    input logic freeze_q,
    input logic target_en,
    input logic [31:0] target_q,
    input logic target_pulse,
    input logic swap_hit,
    input logic recheck_due,
    input logic cc_jump,
    input logic fail_cclen,
    input logic fail_late,
    input km_commit_code_e late_code,
    input logic settle_busy_i,
    input logic old_busy_i,
    input logic trans_done
);

  localparam int WORDS_W = 24;
  // count and rate words plus VL words 0-4 of every VL; table entries add to it
  localparam int FIXED_WORDS = 2 * NUM_CH + (KM_VLW_SKEW + 1) * NUM_VL + NUM_CH;
  localparam int DISP_ENTRY_WORDS = 4;
  localparam int ACC_ENTRY_WORDS = 4;
  // TRANSITION's end: registered candidate and compare, a few core cycles of local time
  localparam int TRANS_END_SLACK_NS = 16;

  logic [WORDS_W-1:0] words_q;
  logic               image_word;  // the wrap pass re-reads acceptance words outside the image

  assign image_word = word_vld_s0 && !(kind_s0 inside {KM_IMG_WRAP_OPEN, KM_IMG_WRAP_CLOSE});
  logic [WORDS_W-1:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q    <= '0;
      expected_q <= '0;
    end else if (start) begin
      words_q    <= '0;
      expected_q <= WORDS_W'(FIXED_WORDS);
    end else if (image_word) begin
      words_q <= words_q + WORDS_W'(1);
      if (kind_s0 == KM_IMG_DISP_CNT) begin
        expected_q <= expected_q + WORDS_W'(DISP_ENTRY_WORDS) * WORDS_W'(word_s0);
      end
      if (kind_s0 == KM_IMG_ACC_CNT) begin
        expected_q <= expected_q + WORDS_W'(ACC_ENTRY_WORDS) * WORDS_W'(word_s0);
      end
    end
  end

  // swap: a commit swap needs the armed target's cc_pulse; a direct one an unlocked, idle block
  a_swap_on_target :
  assert property (@(posedge clk) disable iff (!rst_n) bank_o.swap && !$past(
      direct_swap
  ) |-> $past(
      bank_o.armed && time_i.cc_pulse && time_i.cc_num == bank_o.target_cc
  ));

  a_direct_swap_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    direct_swap |-> !shadow_locked_o && !regs_i.en);

  a_swap_marks_change :
  assert property (@(posedge clk) disable iff (!rst_n) bank_o.swap == (bank_o.active != $past(
      bank_o.active
  )));

  a_armed_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bank_o.armed || bank_o.transition) |-> shadow_locked_o);

  a_armed_xor_transition :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_o.armed && bank_o.transition));

  a_commit_not_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n) regs_i.commit_we |-> !shadow_locked_o);

  // the shadow port rates are part of the image: no write while locked
  a_rate_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_locked_o && $past(
      shadow_locked_o
  ) && !bank_o.swap |-> $stable(
      rate_shadow_i
  ));

  // one CRC step per image word, and the whole image before arming
  a_crc_only_on_word :
  assert property (@(posedge clk) disable iff (!rst_n) !image_word && !start |=> $stable(crc_q));

  a_word_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) word_done |=> word_vld_s0);

  a_whole_image :
  assert property (@(posedge clk) disable iff (!rst_n) arm_now |-> words_q == expected_q);

  // image reads: valid/ready with the request held, one read in flight
  a_tb_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_vld_o && !tb_rdy_i |=> tb_vld_o && $stable(
      tb_o
  ));

  a_tb_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) tb_vld_o |-> !outstanding_q);

  a_tb_answer_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) tb_done_i |-> outstanding_q);

  // point of no return: the target stays, no failure but the re-check of a cycle jump, and the
  // target's cycle start swaps whatever sync does
  a_frozen_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_q && recheck_due |-> cc_jump);

  a_frozen_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    freeze_q && target_en |-> regs_i.commit_cycle == target_q);

  a_frozen_no_cclen :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_q |-> !fail_cclen);

  a_frozen_fail_jump :
  assert property (@(posedge clk) disable iff (!rst_n)
    freeze_q && fail_late |-> late_code inside {KM_CMT_RECHECK, KM_CMT_NO_CYCLE});

  a_frozen_swap :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_q && target_pulse |-> swap_hit);

  // a new settle epoch (arming or a move) only between the buffer's passes
  a_epoch_between_passes :
  assert property (@(posedge clk) disable iff (!rst_n) target_en |-> !settle_busy_i);

  // TRANSITION: from the commit swap until cc_start + TRANSITION; the release only after it,
  // with no settle pass and no retired-bank entry pending
  km_ns_t trans_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) trans_end_q <= '0;
    else if (swap_hit) trans_end_q <= time_i.cc_start + km_ns_t'(regs_i.transition);
  end

  a_transition_from_swap :
  assert property (@(posedge clk) disable iff (!rst_n) bank_o.transition && !$past(
      bank_o.transition
  ) |-> bank_o.swap && !$past(
      direct_swap
  ));

  a_transition_ends :
  assert property (@(posedge clk) disable iff (!rst_n) bank_o.transition |-> !km_time_ge(
      time_i.ns, trans_end_q + km_ns_t'(TRANS_END_SLACK_NS)
  ));

  a_transition_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      bank_o.transition
  ) && !bank_o.transition |-> km_time_ge(
      time_i.ns, trans_end_q
  ));

  a_release_after_transition :
  assert property (@(posedge clk) disable iff (!rst_n)
    trans_done |-> !bank_o.transition && !settle_busy_i && !old_busy_i);

endmodule

bind km_host_commit km_host_commit_chk u_km_host_commit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_i         (regs_i),
    .time_i         (time_i),
    .bank_o         (bank_o),
    .tb_o           (tb_o),
    .rate_shadow_i  (rate_shadow_i),
    .direct_swap    (u_seq.direct_swap),
    .shadow_locked_o(shadow_locked_o),
    .tb_vld_o       (tb_vld_o),
    .tb_rdy_i       (tb_rdy_i),
    .tb_done_i      (tb_done_i),
    .outstanding_q  (outstanding_q),
    .start          (start),
    .word_done      (word_done),
    .word_vld_s0    (word_vld_s0),
    .word_s0        (word_s0),
    .kind_s0        (kind_s0),
    .crc_q          (crc_q),
    .arm_now        (state_q == ST_DRAIN && state_nxt == ST_ARM),
    .freeze_q       (u_seq.freeze_q),
    .target_en      (target_en),
    .target_q       (u_seq.target_q),
    .target_pulse   (u_seq.target_pulse),
    .swap_hit       (swap_hit),
    .recheck_due    (u_seq.recheck_due),
    .cc_jump        (u_seq.cc_jump),
    .fail_cclen     (fail_cclen),
    .fail_late      (fail_late),
    .late_code      (late_code),
    .settle_busy_i  (settle_busy_i),
    .old_busy_i     (old_busy_i),
    .trans_done     (trans_done)
);
