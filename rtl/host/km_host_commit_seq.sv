// Commit sequencer of km_host_commit: reach tracker, arming, point of no return, swap at the
// target's cycle start, TRANSITION and the retired bank's release.
module km_host_commit_seq
  import km_pkg::*;
  import km_host_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // lead, cycle and transition fields only
    input  km_regs_t                     regs_i,
    input  km_time_t                     time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         bank_we_i,      // BANK write (disabled, unlocked)
    input  logic                         bank_wdata_i,
    input  logic                         settle_busy_i,
    input  logic                         old_busy_i,
    input  logic            [TCMP_W-1:0] cc_len_i,
    input  logic                         cc_len_diff_i,  // cycle length differs from COMMIT's
    // commit state
    input  logic                         arm_i,          // image passed, waiting to arm
    input  logic                         armed_i,
    input  logic                         trans_i,
    output logic                         target_en_o,    // arm (or move) to COMMIT_CYCLE
    output logic                         fail_late_o,
    output km_commit_code_e              late_code_o,
    output logic                         fail_cclen_o,
    output logic                         swap_hit_o,
    output logic                         transition_o,   // swap to cc_start + TRANSITION
    output logic                         trans_done_o,   // release the retired bank
    output logic                         active_o,
    output logic                         swap_o,
    output logic            [      31:0] target_o,
    output logic                         frozen_o
);

  // point of no return: LEAD + FREEZE_MARGIN ns before the target's start, ahead of the
  // scheduler's first new-bank staging (deadline and tracker a few cycles stale)
  localparam int FREEZE_MARGIN = 128;
  localparam int CLOSE_W = 2;  // cycles from closing to frozen: writes in flight show first

  typedef logic [TCMP_W-1:0] tcmp_t;

  logic                          fail_cclen;  // found in the arm step or while armed
  logic                          target_pulse;  // the armed target's cycle starts
  logic                          sync_miss;  // ... without sync: no swap
  km_commit_code_e               late_code;
  // reach tracker: first communication cycle starting at or after now + COMMIT_LEAD
  tcmp_t                         deadline_q;
  logic                          prev_cc_valid_q;
  logic            [       31:0] prev_cc_q;
  logic            [       31:0] prev_cc_inc_q;
  logic            [       31:0] prev_lead_q;
  logic                          lead_change_q;
  logic                          cc_jump;
  logic                          reach_init;
  logic                          reach_valid_q;
  logic                          reach_phase_q;
  logic                          reach_behind_q;
  logic                          reach_caught_q;
  logic            [       31:0] reach_cc_q;
  tcmp_t                         reach_start_q;
  tcmp_t                         reach_next_q;
  logic                          reach_ready;
  logic                          target_ok_q;
  // point of no return
  tcmp_t                         freeze_line_q;  // now + LEAD + FREEZE_MARGIN
  logic                          lead_short_q;  // COMMIT_LEAD below that: frozen from arming
  logic                          tstart_vld_q;
  tcmp_t                         tstart_q;  // start of the armed target
  logic                          freeze_time;  // now + LEAD + FREEZE_MARGIN reaches it
  logic                          freeze_due;
  logic                          closing_q;  // COMMIT_CYCLE, IC_DUR and CC_LOG2 refused
  logic            [CLOSE_W-1:0] close_cnt_q;
  logic                          freeze_ok;  // nothing taken before closing is still open
  logic                          freeze_q;  // no move, no failure: the swap lands on target
  logic                          nogo_sync;
  logic                          nogo_recheck;
  // arm, swap, transition
  logic            [       31:0] target_q;
  logic                          target_en;
  logic                          fail_late;
  logic                          recheck_q;
  logic                          recheck_due;
  logic                          swap_hit;
  logic                          direct_swap;
  logic                          swap_q;
  logic                          active_q;
  tcmp_t                         trans_cand_q;
  tcmp_t                         trans_end_q;
  logic                          trans_over_q;
  logic                          trans_done;

  assign fail_cclen = cc_len_diff_i && !swap_hit && !freeze_q && (arm_i || armed_i);
  // Without sync the cycle number may not be the network's: the target reached without it fails;
  // a new cycle origin when sync returns is a jump and re-checks the lead.

  // ---------------------------------------------------------------- reach tracker
  // Kept incrementally (start += cycle length, one step per two core cycles), so arming needs no
  // multiply: the target is COMMIT_LEAD ahead if it is at or after the first cycle that starts at
  // or after now + COMMIT_LEAD. Restarted on any jump of the cycle number.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_q      <= '0;
      trans_cand_q    <= '0;
      prev_cc_valid_q <= 1'b0;
      prev_cc_q       <= '0;
      prev_cc_inc_q   <= '0;
      prev_lead_q     <= '0;
      lead_change_q   <= 1'b0;
    end else begin
      prev_lead_q     <= regs_i.commit_lead;
      lead_change_q   <= regs_i.commit_lead != prev_lead_q;
      deadline_q      <= time_i.ns[TCMP_W-1:0] + tcmp_t'(regs_i.commit_lead);
      trans_cand_q    <= time_i.cc_start[TCMP_W-1:0] + tcmp_t'(regs_i.transition);
      prev_cc_valid_q <= time_i.cc_valid;
      prev_cc_q       <= time_i.cc_num;
      prev_cc_inc_q   <= time_i.cc_num + 32'd1;
    end
  end

  assign cc_jump = time_i.cc_valid &&
      (!prev_cc_valid_q || (time_i.cc_num != prev_cc_q && time_i.cc_num != prev_cc_inc_q));
  // the tracker only walks forward, so a smaller COMMIT_LEAD restarts it from the current cycle
  assign reach_init = time_i.cc_valid && (!reach_valid_q || cc_jump || lead_change_q);
  assign reach_ready = reach_valid_q && reach_caught_q && !reach_init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_valid_q  <= 1'b0;
      reach_phase_q  <= 1'b0;
      reach_behind_q <= 1'b0;
      reach_caught_q <= 1'b0;
      reach_cc_q     <= '0;
      reach_start_q  <= '0;
      reach_next_q   <= '0;
    end else if (!time_i.cc_valid) begin
      reach_valid_q  <= 1'b0;
      reach_caught_q <= 1'b0;
    end else if (reach_init) begin
      reach_valid_q  <= 1'b1;
      reach_phase_q  <= 1'b0;
      reach_caught_q <= 1'b0;
      reach_cc_q     <= time_i.cc_num;
      reach_start_q  <= time_i.cc_start[TCMP_W-1:0];
    end else begin
      reach_phase_q <= !reach_phase_q;
      if (!reach_phase_q) begin
        reach_behind_q <= !km_time_ge(km_ns_t'(reach_start_q), km_ns_t'(deadline_q));
        reach_caught_q <= km_time_ge(km_ns_t'(reach_start_q), km_ns_t'(deadline_q));
        reach_next_q   <= reach_start_q + cc_len_i;
      end else if (reach_behind_q) begin
        reach_start_q <= reach_next_q;
        reach_cc_q    <= reach_cc_q + 32'd1;
      end
    end
  end

  // registered: a cycle compare and the arm decision do not fit one stage together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) target_ok_q <= 1'b0;
    else target_ok_q <= km_cyc_ge(regs_i.commit_cycle, reach_cc_q);
  end

  // ---------------------------------------------------------------- point of no return
  // The new bank's first dispatches are staged from target - LEAD and cannot be taken back, so
  // the go or no-go is decided before that: from then on COMMIT_CYCLE, IC_DUR and CC_LOG2 writes
  // are refused and the swap lands on the target whatever sync does. The target's start is
  // taken from the reach tracker as it steps through the target (COMMIT_LEAD ahead).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freeze_line_q <= '0;
      lead_short_q  <= 1'b0;
    end else begin
      freeze_line_q <= time_i.ns[TCMP_W-1:0] + tcmp_t'(regs_i.lead) + tcmp_t'(FREEZE_MARGIN);
      lead_short_q  <= regs_i.commit_lead < 32'(regs_i.lead) + 32'(FREEZE_MARGIN);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tstart_vld_q <= 1'b0;
      tstart_q     <= '0;
    end else if (!armed_i || target_en || reach_init) begin
      tstart_vld_q <= 1'b0;
    end else if (reach_valid_q && !tstart_vld_q && reach_cc_q == target_q) begin
      tstart_vld_q <= 1'b1;
      tstart_q     <= reach_start_q;
    end
  end

  assign freeze_time = tstart_vld_q && km_time_ge(km_ns_t'(freeze_line_q), km_ns_t'(tstart_q));
  assign freeze_due = armed_i && !freeze_q && (lead_short_q || freeze_time);
  // closing refuses the writes; a write taken just before shows in recheck_q or cc_len_diff_i
  // within CLOSE_W cycles, and is decided first
  assign freeze_ok = closing_q && close_cnt_q == '1 && armed_i && !recheck_q &&
      !regs_i.commit_cycle_we && !cc_len_diff_i && !swap_hit;
  // no-go at the point: no sync, or a move still waiting for the buffer's pass
  assign nogo_sync = freeze_ok && !time_i.sync_ok;
  assign nogo_recheck = closing_q && close_cnt_q == '1 && recheck_q && settle_busy_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_q   <= 1'b0;
      close_cnt_q <= '0;
      freeze_q    <= 1'b0;
    end else begin
      closing_q <= freeze_due;
      if (!closing_q || freeze_q) close_cnt_q <= '0;
      else if (close_cnt_q != '1) close_cnt_q <= close_cnt_q + 1'b1;
      if (!armed_i) freeze_q <= 1'b0;
      else if (freeze_ok && !fail_late) freeze_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- arm, swap, transition
  // A COMMIT_CYCLE write or a cycle jump while armed re-checks the lead [S4].
  assign recheck_due = armed_i && (regs_i.commit_cycle_we || cc_jump);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) recheck_q <= 1'b0;
    else if (recheck_due || target_en || !armed_i) recheck_q <= recheck_due;
  end

  always_comb begin
    target_en = 1'b0;
    fail_late = 1'b0;
    late_code = KM_CMT_LATE;
    // target_ok_q lags a COMMIT_CYCLE write by one cycle: decide after it
    if ((sync_miss || nogo_sync) && !fail_cclen) begin
      fail_late = 1'b1;
      late_code = KM_CMT_SYNC_LOST;
    end else if (nogo_recheck && !fail_cclen) begin
      fail_late = 1'b1;
      late_code = KM_CMT_RECHECK;
    end else if (fail_cclen) begin
      fail_late = 1'b0;
    end else if ((arm_i || (armed_i && recheck_q)) && !swap_hit && !regs_i.commit_cycle_we) begin
      if (armed_i) late_code = KM_CMT_RECHECK;
      if (!time_i.cc_valid) begin
        fail_late = 1'b1;
        late_code = KM_CMT_NO_CYCLE;
      end else if (reach_ready && !settle_busy_i) begin
        // a new target is a new settle epoch: the buffer's last pass must be over
        target_en = target_ok_q;
        fail_late = !target_ok_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) target_q <= '0;
    else if (target_en) target_q <= regs_i.commit_cycle;
  end

  assign target_pulse = armed_i && !recheck_q && !cc_jump && time_i.cc_pulse &&
      time_i.cc_num == target_q;
  assign swap_hit = target_pulse && (time_i.sync_ok || freeze_q);
  assign sync_miss = target_pulse && !time_i.sync_ok && !freeze_q;
  assign direct_swap = bank_we_i && bank_wdata_i != active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else if (swap_hit) active_q <= !active_q;
    else if (direct_swap) active_q <= bank_wdata_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) swap_q <= 1'b0;
    else if (swap_q || swap_hit || direct_swap) swap_q <= swap_hit || direct_swap;
  end

  // TRANSITION counts from the boundary (cc_start of the target cycle)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) trans_end_q <= '0;
    else if (swap_q && trans_i) trans_end_q <= trans_cand_q;
  end

  // the end compare is registered; it restarts with the swap, before trans_end_q is loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) trans_over_q <= 1'b0;
    else trans_over_q <= !swap_hit && !swap_q && km_time_ge(time_i.ns, km_ns_t'(trans_end_q));
  end

  // the retired bank is released once no settle of its frames is pending and no scheduler
  // holds one of its entries
  assign trans_done   = trans_i && trans_over_q && !settle_busy_i && !old_busy_i;

  assign target_en_o  = target_en;
  assign fail_late_o  = fail_late;
  assign late_code_o  = late_code;
  assign fail_cclen_o = fail_cclen;
  assign swap_hit_o   = swap_hit;
  assign transition_o = trans_i && !trans_over_q;
  assign trans_done_o = trans_done;
  assign active_o     = active_q;
  assign swap_o       = swap_q;
  assign target_o     = target_q;
  assign frozen_o     = closing_q || freeze_q;

endmodule
