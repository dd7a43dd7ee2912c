// Assertions for km_tt_sched (simulation and lint only), bound into every instance.
module km_tt_sched_chk
  import km_pkg::*;
  import km_sch_pkg::*;
(
    input logic                              clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                              sch_buf_ttpop_vld_o,
    input logic                              buf_sch_ttpop_rdy_i,
    input km_tt_pop_t                        sch_buf_ttpop_o,
    input logic                              sch_buf_cmd_vld_o,
    input logic                              buf_sch_cmd_rdy_i,
    input km_rd_cmd_t                        sch_buf_cmd_o,
    input logic                              sch_txm_beat_vld_o,
    input logic                              txm_sch_beat_rdy_i,
    input km_beat_t                          sch_txm_beat_o,
    input logic                              sch_txm_abort_o,
    input logic                              go_held,
    input logic                              go_lower,
    input logic                              go_drop,
    input logic                              launch_step,
    input logic                              launch_early,
    input logic                              txm_sch_held_sop_i,
    input logic       [ NUM_LOWER-1:0]       restart,
    input guard_t                            guard_res,
    input guard_t                            guard_pre,
    input guard_t                            guard_all,
    input logic                              pcf_busy,
    input logic                              tx_pcf,
    input km_rate_e                          rate,
    input km_rate_e                          rate_next,
    input km_rate_e                          held_rate,
    /* verilator lint_off UNUSEDSIGNAL */  // bank: active and armed; meta: src and rate
    input km_bank_t                          bank,
    input logic                              ent_bank,
    input logic                              pop_issue,
    input logic                              pop_done,
    input logic                              pop_hit,
    input km_txmeta_t                        sch_txm_meta_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input tcmp_t                             held_dispatch,
    input tcmp_t                             proj_start,
    input guard_t                            commit_bnd,
    input tcmp_t      [ NUM_LOWER-1:0]       end_all,
    input tcmp_t      [ NUM_LOWER-1:0]       cut_end,
    input logic       [   LOWER_W-1:0]       pick,
    input tcmp_t                             now,
    input logic       [  NUM_RATE-1:0][15:0] launch_comp,
    input logic                              held_is_pcf,
    input logic                              held_bank,
    input logic       [          63:0]       held_tc,
    input tcmp_t                             launch_t,
    input logic       [PCF_WAIT_W-1:0]       pcf_wait,
    input logic                              sch_host_old_busy_o,
    input km_qhead_t  [ NUM_LOWER-1:0]       qhead,
    input logic                              run,
    input logic                              done_lower,
    input logic                              done_aborted,
    input km_cell_t                          done_head,
    input logic       [   LOWER_W-1:0]       done_idx,
    input logic                              lower_sop,
    input km_cell_t                          sop_head,
    input logic                              txm_sch_ahead_ok_i,
    input logic                              launch_pending        // a held frame not yet stepped
);

  localparam int CNT_W = 16;
  localparam int HELD_N = 4;
  // line time of a minimum frame per rate: 10G, 1G, 100M
  localparam logic [NUM_RATE-1:0][15:0] MIN_DUR_NS = {16'd6720, 16'd672, 16'd68};

  // valid/ready: requests hold until accepted; the MAC stream only breaks off for an abort.
  a_ttpop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_buf_ttpop_vld_o && !buf_sch_ttpop_rdy_i |=>
      sch_buf_ttpop_vld_o && $stable(
      sch_buf_ttpop_o
  ))
  else $error("km_tt_sched: TT pop request changed before it was accepted");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_buf_cmd_vld_o && !buf_sch_cmd_rdy_i |=> sch_buf_cmd_vld_o && $stable(
      sch_buf_cmd_o
  ))
  else $error("km_tt_sched: read command changed before it was accepted");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_txm_beat_vld_o && !txm_sch_beat_rdy_i |=>
      (sch_txm_beat_vld_o && $stable(
      sch_txm_beat_o
  )) || sch_txm_abort_o)
  else $error("km_tt_sched: beat to the MAC changed before it was accepted");

  // One frame start per decision.
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({go_held, go_lower, go_drop}))
  else $error("km_tt_sched: two frame starts in one cycle");

  // A held frame is not pushed while a minimum frame could still fit before its dispatch: the
  // line stays open for lower frames until then. A frame for the other adapter across a rate
  // change is due by its own rate's margin, so the larger minimum frame bounds it. Checked on
  // the projection the due and no-fit flags came from, two cycles before the push: the fill
  // term may fall by up to a word from one cycle to the next.
  tcmp_t held_min_dur;

  assign held_min_dur = (MIN_DUR_NS[rate] > MIN_DUR_NS[held_rate]) ?
      tcmp_t'(MIN_DUR_NS[rate]) : tcmp_t'(MIN_DUR_NS[held_rate]);

  a_held_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) go_held |-> t_ge(
      $past(proj_start, 2) + held_min_dur, held_dispatch
  ))
  else $error("km_tt_sched: held frame pushed too early");

  // While a commit is armed no lower frame runs past the target cycle's start, as seen when
  // the fit was computed.
  guard_t                 commit_bnd_prev_q;
  tcmp_t  [NUM_LOWER-1:0] end_prev_q;
  logic   [NUM_LOWER-1:0] restart_prev_q;
  tcmp_t  [NUM_LOWER-1:0] cut_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_bnd_prev_q <= '0;
      end_prev_q        <= '0;
      restart_prev_q    <= '0;
      cut_prev_q        <= '0;
    end else begin
      commit_bnd_prev_q <= commit_bnd;
      end_prev_q        <= end_all;
      restart_prev_q    <= restart;
      cut_prev_q        <= cut_end;
    end
  end

  // or it can be cut in time for a PREEMPT guard at or before the reservation guard
  logic cut_in_time;
  assign cut_in_time = guard_pre.vld && t_ge(
      guard_res.t, guard_pre.t
  ) && t_ge(
      guard_pre.t, cut_prev_q[pick]
  );

  // No lower frame starts inside a reservation guard (all guards for a restarted frame), with
  // the projection and the guard the fit was computed from (the adjusted guard is registered
  // beside the fit): an idle line's projection moves on by the cycle in between, which the
  // projection's latency allowance covers. Guards may move later between decisions.
  a_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
    go_lower |-> (restart_prev_q[pick] ? (!guard_all.vld || t_ge(
      guard_all.t, end_prev_q[pick]
  )) : (!guard_res.vld || cut_in_time || t_ge(
      guard_res.t, end_prev_q[pick]
  ))))
  else $error("km_tt_sched: lower frame started inside a reservation guard");

  a_commit_guard :
  assert property (@(posedge clk) disable iff (!rst_n) go_lower && commit_bnd_prev_q.vld |-> t_ge(
      commit_bnd_prev_q.t, end_prev_q[pick]
  ))
  else $error("km_tt_sched: lower frame runs past an armed commit boundary");

  // Exactly one launch step per held frame: steps never run ahead of held pushes and no more
  // than the launch queue's depth are outstanding.
  logic [CNT_W-1:0] pushed_q;
  logic [CNT_W-1:0] launched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q   <= '0;
      launched_q <= '0;
    end else begin
      pushed_q   <= pushed_q + CNT_W'(go_held);
      launched_q <= launched_q + CNT_W'(launch_step);
    end
  end

  a_launch_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pushed_q - launched_q) <= CNT_W'(HELD_N) && !(launch_step && pushed_q == launched_q))
  else $error("km_tt_sched: launch steps and held frames disagree");

  // The MAC reports held starts in push order, never one the scheduler has not pushed.
  logic [CNT_W-1:0] held_sops_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_sops_q <= '0;
    end else begin
      held_sops_q <= held_sops_q + CNT_W'(txm_sch_held_sop_i);
    end
  end

  a_held_sop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    txm_sch_held_sop_i |-> held_sops_q != pushed_q)
  else $error("km_tt_sched: the MAC reports a held start the scheduler has not pushed");

  // ---------------------------------------------------------------- PCF launch and tc
  localparam int CORE_NS = 4;  // the Gray change shows two core cycles after the launch compare
  localparam int TC_FRAC_W = 16;
  localparam int TC_BYTE = 30;  // frame byte of the most significant tc byte: header 14 + 16
  localparam int PTR_W = $clog2(HELD_N);

  // A PCF leaves at max(dispatch, line free), and its wait is what the serializer adds to tc.
  a_pcf_launch :
  assert property (@(posedge clk) disable iff (!rst_n) go_held && held_is_pcf |-> t_ge(
      launch_t, held_dispatch
  ) && (launch_t - held_dispatch) == tcmp_t'(pcf_wait) && pcf_wait != '1)
  else $error("km_tt_sched: PCF launch before its dispatch, or wait and launch disagree");

  // The launch event of a PCF is still ahead when it is pushed, so the PHY hold, not the line,
  // sets its start.
  a_pcf_launch_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) go_held && held_is_pcf |-> !t_ge(
      now, launch_t - tcmp_t'(launch_comp[rate]) - tcmp_t'(CORE_NS)
  ))
  else $error("km_tt_sched: PCF pushed after its launch event was due");

  // Launch steps come in push order; a PCF's step comes in the cycle after the first one its
  // time is reached (the compare is registered). A lane-4 /S/ brings it forward by up to 3 ns:
  // the MAC may report the lane after the earlier time has passed.
  localparam int LANE4_NS = 3;
  tcmp_t [HELD_N-1:0] step_t_q;
  logic  [HELD_N-1:0] step_pcf_q;
  tcmp_t              now_prev_q;
  tcmp_t              now_prev2_q;
  tcmp_t              step_t;
  tcmp_t              step_t_lo;

  assign step_t    = step_t_q[launched_q[PTR_W-1:0]];
  assign step_t_lo = step_t - (launch_early ? tcmp_t'(LANE4_NS) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_t_q <= '0;
      step_pcf_q <= '0;
      now_prev_q <= '0;
      now_prev2_q <= '0;
    end else begin
      now_prev_q  <= now;
      now_prev2_q <= now_prev_q;
      if (go_held) begin
        step_t_q[pushed_q[PTR_W-1:0]]   <= launch_t - tcmp_t'(launch_comp[held_rate]) -
                                           tcmp_t'(CORE_NS);
        step_pcf_q[pushed_q[PTR_W-1:0]] <= held_is_pcf;
      end
    end
  end

  a_pcf_step_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_step && step_pcf_q[launched_q[PTR_W-1:0]] |-> t_ge(
      now_prev_q, step_t_lo
  ) && !t_ge(
      now_prev2_q, step_t
  ))
  else $error("km_tt_sched: PCF launch step not at launch - launch_comp");

  // The tc bytes on the MAC stream are the slot's tc plus (launch - dispatch) x 2^16.
  logic [63:0] tc_want_q;
  logic [63:0] tc_seen_q;
  logic [ 2:0] pcf_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_want_q  <= '0;
      tc_seen_q  <= '0;
      pcf_beat_q <= '0;
    end else begin
      if (go_held && held_is_pcf) begin
        tc_want_q <= held_tc + (64'(launch_t - held_dispatch) << TC_FRAC_W);
      end
      if (tx_pcf && sch_txm_beat_vld_o && txm_sch_beat_rdy_i) begin
        pcf_beat_q <= sch_txm_beat_o.eop ? '0 : pcf_beat_q + 3'd1;
        for (int j = 0; j < 8; j++) begin
          if (8 * int'(pcf_beat_q) + j >= TC_BYTE && 8 * int'(pcf_beat_q) + j < TC_BYTE + 8) begin
            tc_seen_q[8*(7-(8*int'(pcf_beat_q)+j-TC_BYTE))+:8] <= sch_txm_beat_o.data[8*j+:8];
          end
        end
      end
    end
  end

  a_pcf_tc :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      tx_pcf && sch_txm_beat_vld_o && txm_sch_beat_rdy_i && sch_txm_beat_o.eop
  ) |-> tc_seen_q == tc_want_q)
  else $error("km_tt_sched: PCF tc %h, want %h", tc_seen_q, tc_want_q);

  c_pcf_late :
  cover property (@(posedge clk) disable iff (!rst_n) go_held && held_is_pcf && pcf_wait != '0);

  a_pcf_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tx_pcf |-> pcf_busy)
  else $error("km_tt_sched: PCF state without a PCF frame");

  // ---------------------------------------------------------------- rate of a staged TT frame
  // A TT frame goes to the MAC at the port rate of the bank it was staged from: the armed
  // bank's for an entry of the commit target, else the active one's [T7]. Staged frames start
  // in staging order; the rate is the one at their decision.
  localparam int RQ_N = 8;
  localparam int RQ_W = $clog2(RQ_N);

  logic                stage_bank_q;  // the staged entry's bank
  logic     [RQ_N-1:0] rq_bank_q;
  logic     [  RQ_W:0] rq_wr_q;
  logic     [  RQ_W:0] rq_rd_q;
  km_rate_e            want_rate_q;
  logic                tt_start;
  logic                tt_sop;

  assign tt_start = go_held && !held_is_pcf;
  assign tt_sop = sch_txm_beat_vld_o && txm_sch_beat_rdy_i && sch_txm_beat_o.sop &&
                  sch_txm_meta_o.src == KM_SRC_TT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_bank_q <= 1'b0;
      rq_bank_q    <= '0;
      rq_wr_q      <= '0;
      rq_rd_q      <= '0;
      want_rate_q  <= KM_RATE_10G;
    end else begin
      if (pop_issue) begin
        stage_bank_q <= ent_bank;
      end
      if (pop_done && pop_hit) begin
        rq_bank_q[rq_wr_q[RQ_W-1:0]] <= stage_bank_q;
        rq_wr_q <= rq_wr_q + (RQ_W + 1)'(1);
      end
      if (tt_start) begin
        rq_rd_q     <= rq_rd_q + (RQ_W + 1)'(1);
        // its bank's rate: the armed one's until that bank is active
        want_rate_q <= (rq_bank_q[rq_rd_q[RQ_W-1:0]] != bank.active) ? rate_next : rate;
      end
    end
  end

  a_tt_staged :
  assert property (@(posedge clk) disable iff (!rst_n) tt_start |-> rq_wr_q != rq_rd_q)
  else $error("km_tt_sched: TT frame started that was never staged");

  a_tt_rate :
  assert property (@(posedge clk) disable iff (!rst_n) tt_sop |-> sch_txm_meta_o.rate == want_rate_q)
  else
    $error(
        "km_tt_sched: TT frame at rate %0d, its bank's rate is %0d",
        sch_txm_meta_o.rate,
        want_rate_q
    );

  a_tt_rate_room :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_wr_q - rq_rd_q) <= (RQ_W + 1)'(RQ_N))
  else $error("km_tt_sched: more staged TT frames than the checker tracks");

  // a retired bank is released only after its last TT frame has left the held list: after
  // TRANSITION, old_busy (which the release waits for) stays high from the swap until then
  logic old_free_q;  // since the swap, a cycle after TRANSITION with old_busy low

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) old_free_q <= 1'b0;
    else if (bank.armed || bank.swap) old_free_q <= 1'b0;
    else if (!bank.transition && !sch_host_old_busy_o) old_free_q <= 1'b1;
  end

  a_old_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    go_held && !held_is_pcf && held_bank != bank.active |->
      bank.armed || (!old_free_q && (bank.transition || sch_host_old_busy_o)))
  else $error("km_tt_sched: TT frame of the retired bank sent after its release");

  c_tt_rate_next :
  cover property (@(posedge clk) disable iff (!rst_n) tt_sop && sch_txm_meta_o.rate != rate);

  // A lower start is judged on a head shown unchanged for SETTLE cycles and in the decision
  // cycle: the buffer's hides and head changes never meet a decision made on an older head.
  km_qhead_t [SETTLE-1:0][NUM_LOWER-1:0] qhead_hist_q;
  logic                                  head_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) qhead_hist_q <= '0;
    else qhead_hist_q <= {qhead_hist_q[SETTLE-2:0], qhead};
  end

  always_comb begin
    head_kept = qhead[pick].vld;
    for (int k = 0; k < SETTLE; k++) begin
      if (qhead_hist_q[k][pick] != qhead[pick]) head_kept = 1'b0;
    end
  end

  a_lower_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) go_lower |-> head_kept)
  else $error("km_tt_sched: lower frame decided on a head shown for less than SETTLE cycles");

  // An aborted frame is the next frame of its queue on the line, unless it is dropped (HOL)
  // or the channel stops meanwhile.
  logic     [NUM_LOWER-1:0] requeued_q;
  km_cell_t [NUM_LOWER-1:0] requeued_head_q;
  logic     [  LOWER_W-1:0] start_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requeued_q      <= '0;
      requeued_head_q <= '0;
      start_idx_q     <= '0;
    end else begin
      if (go_lower) start_idx_q <= pick;
      for (int c = 0; c < NUM_LOWER; c++) begin
        if (!run || (go_drop && (pick == LOWER_W'(c))) ||
            (lower_sop && (start_idx_q == LOWER_W'(c)))) begin
          requeued_q[c] <= 1'b0;
        end
        if (done_lower && done_aborted && (done_idx == LOWER_W'(c)) && run) begin
          requeued_q[c] <= 1'b1;
          requeued_head_q[c] <= done_head;
        end
      end
    end
  end

  a_requeued_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    lower_sop && requeued_q[start_idx_q] |-> sop_head == requeued_head_q[start_idx_q])
  else $error("km_tt_sched: a lower frame went ahead of the aborted frame of its queue");

  // A lower frame is decided only with little ahead of it (units/mac.rst, PAUSE and priority
  // reaction): the MAC's bound, and the last held frame out of the PHY hold, its launch time plus
  // the launch error T / 2 + 1 ns.
  localparam logic [NUM_RATE-1:0][7:0] RELEASE_NS = {8'd21, 8'd5, 8'd5};  // 100M, 1G, 10G

  logic  release_vld_q;
  tcmp_t release_t_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_vld_q <= 1'b0;
      release_t_q   <= '0;
    end else if (go_held) begin
      release_vld_q <= 1'b1;
      release_t_q   <= launch_t + tcmp_t'(RELEASE_NS[held_rate]);
    end
  end

  a_lower_mac_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) go_lower |-> txm_sch_ahead_ok_i)
  else $error("km_tt_sched: lower frame decided while the MAC holds more than its bound");

  a_lower_launched :
  assert property (@(posedge clk) disable iff (!rst_n) go_lower |-> !launch_pending)
  else $error("km_tt_sched: lower frame decided while a held frame waits for its launch step");

  a_lower_released :
  assert property (@(posedge clk) disable iff (!rst_n) go_lower && release_vld_q |-> t_ge(
      now, release_t_q
  ))
  else $error("km_tt_sched: lower frame decided before the last held frame left the PHY hold");

  c_lower_gated :
  cover property (@(posedge clk) disable iff (!rst_n) go_lower && $past(!txm_sch_ahead_ok_i));

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) sch_txm_abort_o);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) go_drop);

endmodule

bind km_tt_sched km_tt_sched_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_buf_ttpop_vld_o(sch_buf_ttpop_vld_o),
    .buf_sch_ttpop_rdy_i(buf_sch_ttpop_rdy_i),
    .sch_buf_ttpop_o    (sch_buf_ttpop_o),
    .sch_buf_cmd_vld_o  (sch_buf_cmd_vld_o),
    .buf_sch_cmd_rdy_i  (buf_sch_cmd_rdy_i),
    .sch_buf_cmd_o      (sch_buf_cmd_o),
    .sch_txm_beat_vld_o (sch_txm_beat_vld_o),
    .txm_sch_beat_rdy_i (txm_sch_beat_rdy_i),
    .sch_txm_beat_o     (sch_txm_beat_o),
    .sch_txm_abort_o    (sch_txm_abort_o),
    .go_held            (go_held),
    .go_lower           (go_lower),
    .go_drop            (go_drop),
    .launch_step        (launch_step),
    .launch_early       (launch_early),
    .txm_sch_held_sop_i (txm_sch_held_sop_i),
    .restart            (restart),
    .guard_res          (guard_res),
    .guard_pre          (guard_pre),
    .guard_all          (guard_all),
    .pcf_busy           (pcf_busy),
    .tx_pcf             (tx_pcf),
    .rate               (rate),
    .rate_next          (host_sch_rate_next_i),
    .held_rate          (held_rate),
    .bank               (host_all_bank_i),
    .ent_bank           (ent_bank),
    .pop_issue          (pop_issue),
    .pop_done           (pop_done),
    .pop_hit            (buf_sch_ttpop_rsp_i.hit),
    .sch_txm_meta_o     (sch_txm_meta_o),
    .held_dispatch      (held.t),
    .proj_start         (proj_start),
    .commit_bnd         (commit_bnd),
    .end_all            (end_t),
    .cut_end            (cut_end_t),
    .pick               (pick),
    .now                (now),
    .launch_comp        (host_all_regs_i.launch_comp),
    .held_is_pcf        (held.is_pcf),
    .held_bank          (held.bank),
    .held_tc            (held.pcf.tc),
    .launch_t           (launch_t),
    .pcf_wait           (pcf_wait),
    .sch_host_old_busy_o(sch_host_old_busy_o),
    .qhead              (buf_sch_qhead_i),
    .run                (run_arb),
    .done_lower         (done_lower),
    .done_aborted       (txm_all_done_i.aborted),
    .done_head          (txm_all_done_i.head),
    .done_idx           (done_idx),
    .lower_sop          (lower_sop),
    .sop_head           (buf_sch_meta_i.head),
    .txm_sch_ahead_ok_i (txm_sch_ahead_ok_i),
    .launch_pending     (u_launch.not_empty)
);
