// Properties of the arm, swap and transition steps of km_host_commit, shared by the SymbiYosys
// proof and the Verilator random run. Written from the commit table of the host spec.
module km_host_commit_fv
  import km_pkg::*;
  import km_host_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // commit, cycle and transition fields only
    input km_regs_t                       regs_i,
    input km_time_t                       time_i,
    input km_commit_status_t              status_o,
    input km_irq_src_t                    irq_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           bank_we_i,
    input logic                           bank_wdata_i,
    input logic                           settle_busy_i,
    input logic                           old_busy_i,     // a scheduler holds a retired-bank entry
    input km_bank_t                       bank_o,
    input logic                           shadow_locked_o,
    // commit state, for the induction lemmas
    input logic                           swap_q,
    input logic                           recheck_q,
    input logic              [TCMP_W-1:0] trans_end_q,
    input logic                           trans_over_q,
    input logic                           trans_state   // sequencer between swap and release
);

  localparam int AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_SET = AGE_W'(2);  // the end compare is valid from here on

  typedef logic [TCMP_W-1:0] tcmp_t;

  // ---------------------------------------------------------------- reference
  logic              hit;  // armed target's cycle start with sync or past the point of no return
  logic              direct;  // BANK write changing the active bank
  logic              hit_q;
  logic              direct_q;
  logic              armed_q;
  logic              active_q;
  logic              trans_q;
  logic              done_q;
  logic              settle_q;  // settle_busy_i in the previous cycle
  logic              checking_q;
  tcmp_t             exp_end_q;  // cc_start of the target cycle + TRANSITION, taken at the hit
  logic              over_q;  // local time reached exp_end_q in the previous cycle
  logic              post;  // from a commit swap to the release of the retired bank
  logic              post_q;
  logic  [AGE_W-1:0] age_q;  // cycles since the swap, saturating
  logic              time_over;  // TRANSITION over: cc_start + TRANSITION passed
  logic              release_now;  // TRANSITION over, no settle pass, no old-bank entry held
  logic              release_q;
  logic              time_over_q;
  logic              trans_fell;
  logic              jump;  // cc_num not the previous one + 1, or a new cycle origin
  logic              cc_valid_q;
  logic  [     31:0] cc_num_q;
  logic              moved_q;  // armed, and a COMMIT_CYCLE write or a jump since arming
  logic              plain_hit;  // target cycle start with sync, armed without moves or jumps
  logic              plain_hit_q;

  assign hit = bank_o.armed && time_i.cc_pulse && (time_i.cc_num == bank_o.target_cc) &&
      (time_i.sync_ok || status_o.frozen);
  assign direct = bank_we_i && (bank_wdata_i != bank_o.active);
  // the host spec: transition from the swap until cc_start + TRANSITION (end compare registered,
  // valid from the third cycle); DONE once TRANSITION is over and nothing holds the old bank
  assign post = (bank_o.swap && hit_q) || post_q;
  assign time_over = post && (age_q == AGE_SET) && over_q;
  assign release_now = time_over && !settle_busy_i && !old_busy_i;
  assign trans_fell = trans_q && !bank_o.transition;
  assign jump = time_i.cc_valid && (!cc_valid_q || ((time_i.cc_num != cc_num_q) &&
      (time_i.cc_num != cc_num_q + 32'd1)));
  assign plain_hit = bank_o.armed && !moved_q && !jump && time_i.cc_pulse &&
      (time_i.cc_num == bank_o.target_cc) && time_i.sync_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q       <= 1'b0;
      direct_q    <= 1'b0;
      armed_q     <= 1'b0;
      active_q    <= 1'b0;
      trans_q     <= 1'b0;
      done_q      <= 1'b0;
      settle_q    <= 1'b0;
      checking_q  <= 1'b0;
      post_q      <= 1'b0;
      release_q   <= 1'b0;
      time_over_q <= 1'b0;
      exp_end_q   <= '0;
      over_q      <= 1'b0;
      age_q       <= '0;
      cc_valid_q  <= 1'b0;
      cc_num_q    <= '0;
      moved_q     <= 1'b0;
      plain_hit_q <= 1'b0;
    end else begin
      hit_q      <= hit;
      direct_q   <= direct;
      armed_q    <= bank_o.armed;
      active_q   <= bank_o.active;
      trans_q    <= bank_o.transition;
      done_q     <= status_o.done;
      settle_q   <= settle_busy_i;
      checking_q <= status_o.checking;
      post_q     <= post && !release_now;
      release_q  <= release_now;
      time_over_q <= time_over;
      if (hit) exp_end_q <= time_i.cc_start[TCMP_W-1:0] + tcmp_t'(regs_i.transition);
      over_q <= km_time_ge(time_i.ns, km_ns_t'(exp_end_q));
      cc_valid_q <= time_i.cc_valid;
      cc_num_q <= time_i.cc_num;
      plain_hit_q <= plain_hit;
      if (!bank_o.armed) moved_q <= 1'b0;
      else if (regs_i.commit_cycle_we || jump) moved_q <= 1'b1;
      if (!post) age_q <= '0;
      else if (age_q != AGE_SET) age_q <= age_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------- environment
  // km_host_regs refuses BANK writes unless disabled and unlocked, and COMMIT while locked.
  m_bank_write :
  assume property (@(posedge clk) disable iff (!rst_n)
      !bank_we_i || (!shadow_locked_o && !regs_i.en));
  m_commit_unlocked :
  assume property (@(posedge clk) disable iff (!rst_n) !regs_i.commit_we || !shadow_locked_o);

  // ---------------------------------------------------------------- properties
  // swap for one cycle, the one after the armed target's cycle start (with sync or frozen), or
  // after a BANK write that changes the bank; active flips exactly then
  a_swap_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_o.swap || hit_q || direct_q);
  a_swap_flips :
  assert property (@(posedge clk) disable iff (!rst_n) bank_o.swap == (bank_o.active != active_q));
  a_hit_swaps :  // armed without a move or jump: the target's cycle start with sync swaps
  assert property (@(posedge clk) disable iff (!rst_n)
      !plain_hit_q || (bank_o.swap && !bank_o.armed && bank_o.transition));
  a_direct_swap :  // a BANK write changing the bank takes effect in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      !direct_q || (bank_o.swap && (bank_o.active != active_q)));
  // a commit swap ends the arming and starts the transition in the same cycle
  a_swap_to_transition :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_o.swap && !direct_q) || (armed_q && !bank_o.armed && bank_o.transition && !trans_q));
  // local time is free here: a transition rises again only where it moved back before the end
  a_transition_from_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_o.transition && !trans_q) || (bank_o.swap && hit_q) ||
      (post_q && time_over_q && !time_over));
  a_arm_after_checks :  // from the checks, the buffer's pass over: arming is a new settle epoch
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_o.armed && !armed_q) || (checking_q && !settle_q));
  a_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_o.armed || post) || shadow_locked_o);
  a_armed_xor_transition :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_o.armed && post));
  // transition (the units' view and COMMIT_STATUS) exactly from the swap until cc_start +
  // TRANSITION has passed, whether or not a settle pass or an old-bank entry still holds DONE
  a_transition_window :
  assert property (@(posedge clk) disable iff (!rst_n) bank_o.transition == (post && !time_over));
  a_status_transition :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_o.in_transition == bank_o.transition);
  // DONE, unlock and COMMIT_DONE in the cycle after TRANSITION is over with nothing pending
  a_done_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_q == (status_o.done && !done_q));
  a_unlock_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) !release_q || !shadow_locked_o);
  a_done_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq_o.commit_done == release_q);

  // Induction lemmas: the end time and its compare follow the reference once loaded, and the
  // sequencer is between swap and release exactly in the reference's phase.
  l_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!post || (age_q == '0) || (trans_end_q == exp_end_q))
      && (!post || ((age_q == AGE_SET) ? (trans_over_q == over_q) : !trans_over_q))
      && (!post || (age_q != '0) || swap_q) && (trans_state == post)
      && !(shadow_locked_o && status_o.done) && (!bank_o.armed || moved_q || !recheck_q));

  // ---------------------------------------------------------------- covers
  c_commit_swap :
  cover property (@(posedge clk) rst_n && bank_o.swap && !direct_q);
  c_direct_swap :
  cover property (@(posedge clk) rst_n && bank_o.swap && direct_q);
  c_done :
  cover property (@(posedge clk) rst_n && release_q);
  c_settle_holds_end :  // TRANSITION over, the buffer still settling
  cover property (@(posedge clk) rst_n && time_over && settle_busy_i);
  c_old_busy_holds_end :  // TRANSITION over, settled, a scheduler still holding an old entry
  cover property (@(posedge clk) rst_n && time_over && !settle_busy_i && old_busy_i);

endmodule
