// Per-channel egress scheduler: dispatch-table walk, TT staging and PCF slots, reservation,
// shuffling and preemption, arbitration, line projection and launch events.
module km_tt_sched
  import km_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // broadcast structs: a few fields used here
    input  km_regs_t                                       host_all_regs_i,
    input  km_bank_t                                       host_all_bank_i,
    input  km_rate_e                                       host_sch_rate_i,
    input  km_rate_e                                       host_sch_rate_next_i,     // armed bank's
    input  km_time_t                                       time_all_time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  km_tbus_req_t                                   host_all_tbus_i,
    output km_tbus_rsp_t                                   sch_host_tbus_o,
    // buffer: queue heads, TT staging, read commands
    input  km_qhead_t      [            4:0]               buf_sch_qhead_i,
    output logic                                           sch_buf_ttpop_vld_o,
    input  logic                                           buf_sch_ttpop_rdy_i,
    output km_tt_pop_t                                     sch_buf_ttpop_o,
    input  logic                                           buf_sch_ttpop_rsp_vld_i,
    input  km_tt_pop_rsp_t                                 buf_sch_ttpop_rsp_i,
    output logic                                           sch_buf_cmd_vld_o,
    input  logic                                           buf_sch_cmd_rdy_i,
    output km_rd_cmd_t                                     sch_buf_cmd_o,
    input  logic                                           buf_sch_beat_vld_i,
    output logic                                           sch_buf_beat_rdy_o,
    input  km_beat_t                                       buf_sch_beat_i,
    input  km_txmeta_t                                     buf_sch_meta_i,
    // PCF slots from the sync engine
    input  logic                                           sync_sch_slot_vld_i,
    output logic                                           sch_sync_slot_rdy_o,
    input  km_pcf_slot_t                                   sync_sch_slot_i,
    output km_ns_t                                         sch_sync_line_free_o,
    // transmit MAC
    output logic                                           sch_txm_beat_vld_o,
    input  logic                                           txm_sch_beat_rdy_i,
    output km_beat_t                                       sch_txm_beat_o,
    output km_txmeta_t                                     sch_txm_meta_o,
    output logic                                           sch_txm_abort_o,
    input  logic                                           txm_sch_paused_i,
    input  logic                                           txm_sch_held_sop_i,  // held /S/ formed
    input  logic                                           txm_sch_sop_lane4_i,  // ... on lane 4
    input  logic                                           txm_sch_ahead_ok_i,  // MAC near empty
    input  logic                                           txm_all_done_vld_i,
    /* verilator lint_off UNUSEDSIGNAL */  // length is for the buffer and stats
    input  km_txdone_t                                     txm_all_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // PHY interface
    input  logic           [FIFO_FILL_W-1:0]               phy_sch_fill_i,
    output logic           [NUM_ADAPTER-1:0][LAUNCH_W-1:0] sch_phy_launch_gray_o,
    output km_port_evt_t                                   sch_sta_evt_o,
    // a TT entry of the retired bank is still walked, staged or held
    output logic                                           sch_host_old_busy_o
);
  import km_sch_pkg::*;

  localparam int HELD_N = 4;  // held frames: staged TT and PCF slots
  localparam int HELD_CNT_W = $clog2(HELD_N + 1);
  localparam int PCF_LEN = PCF_BYTES - 4;

  typedef enum logic [1:0] {
    POP_IDLE,
    POP_REQ,   // request to the buffer, waiting for ready
    POP_WAIT   // waiting for the response
  } pop_state_e;

  tcmp_t    now;
  km_rate_e rate;
  logic     run_arb;
  logic     run_walk;

  assign now      = time_all_time_i.ns[TCMP_W-1:0];
  assign rate     = host_sch_rate_i;
  assign run_arb  = host_all_regs_i.en && host_all_regs_i.ch_en[CH];
  assign run_walk = run_arb && time_all_time_i.cc_valid;

  logic               decide;
  logic               tx_idle;  // a frame start may be decided
  logic               go_held;
  logic               go_drop;
  logic               go_lower;
  logic [LOWER_W-1:0] pick;
  logic [LOWER_W-1:0] drop_pick;
  logic               abort_go;  // preempt the lower frame on the line
  logic               done_lower;
  logic [LOWER_W-1:0] done_idx;
  logic               lower_hold;  // an aborted frame is not yet back at its queue's head

  assign done_lower = txm_all_done_vld_i && txm_all_done_i.src >= KM_SRC_RC0 &&
                      txm_all_done_i.src <= KM_SRC_BE;
  assign done_idx = LOWER_W'(txm_all_done_i.src - KM_SRC_RC0);

  // ---------------------------------------------------------------- dispatch walk
  logic       ent_vld;
  tcmp_t      ent_t;
  km_vl_idx_t ent_vl;
  km_ttmode_e ent_mode;
  logic       ent_bank;
  logic       ent_take;
  guard_t     ent_res;
  guard_t     ent_pre;
  logic       ent_grd_chg;

  km_sch_walk #(
      .CH(CH)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_all_regs_i(host_all_regs_i),
      .host_all_bank_i(host_all_bank_i),
      .time_all_time_i(time_all_time_i),
      .host_all_tbus_i(host_all_tbus_i),
      .sch_host_tbus_o(sch_host_tbus_o),
      .run_i          (run_walk),
      .take_i         (ent_take),
      .ent_vld_o      (ent_vld),
      .ent_t_o        (ent_t),
      .ent_vl_o       (ent_vl),
      .ent_mode_o     (ent_mode),
      .ent_bank_o     (ent_bank),
      .ent_res_o      (ent_res),
      .ent_pre_o      (ent_pre),
      .grd_chg_o      (ent_grd_chg)
  );

  // ---------------------------------------------------------------- staging
  tcmp_t                       now_lead_q;
  logic                        stage_due_q;  // registered: keeps the compare off the ready
  pop_state_e                  pop_state_q;
  tcmp_t                       pend_t_q;
  km_ttmode_e                  pend_mode_q;
  guard_t                      pend_res_q;
  guard_t                      pend_pre_q;
  km_vl_idx_t                  pend_vl_q;
  logic                        pend_nb_q;  // staged for the armed bank
  logic                        pend_bank_q;  // its entry's bank
  logic                        stage_nb;  // the walk's entry is of the armed bank
  logic                        pend_vld;
  logic                        stage_due;
  logic                        pop_issue;
  logic                        stage_skip;
  logic                        pop_done;
  logic       [  HELD_CNT_W:0] held_used;
  logic                        held_room;
  logic       [HELD_CNT_W-1:0] held_cnt;
  logic                        ins_vld_q;
  held_t                       ins_q;
  logic                        slot_fire;
  logic                        evt_tt_empty_q;

  assign pend_vld = pop_state_q != POP_IDLE;
  assign held_used  = (HELD_CNT_W + 1)'(held_cnt) + (HELD_CNT_W + 1)'(ins_vld_q) +
                      (HELD_CNT_W + 1)'(pend_vld);
  assign held_room = held_used < (HELD_CNT_W + 1)'(HELD_N);
  assign stage_due = stage_due_q && ent_vld;
  // Staging needs sync; a staged frame is launched whatever happens to sync later [T1].
  assign pop_issue = stage_due && time_all_time_i.sync_ok && !pend_vld && held_room;
  assign stage_skip = stage_due && !time_all_time_i.sync_ok;
  assign ent_take = pop_issue || stage_skip;
  assign pop_done = pend_vld && buf_sch_ttpop_rsp_vld_i;
  assign stage_nb = host_all_bank_i.armed && (ent_bank != host_all_bank_i.active);

  assign sch_buf_ttpop_vld_o = pop_state_q == POP_REQ;
  assign sch_buf_ttpop_o = '{vl: pend_vl_q, nb: pend_nb_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_lead_q  <= '0;
      stage_due_q <= 1'b0;
      pop_state_q <= POP_IDLE;
      pend_t_q    <= '0;
      pend_mode_q <= KM_TTM_RESERVE;
      pend_res_q  <= '0;
      pend_pre_q  <= '0;
      pend_vl_q   <= '0;
      pend_nb_q   <= 1'b0;
      pend_bank_q <= 1'b0;
    end else begin
      now_lead_q  <= now + tcmp_t'(host_all_regs_i.lead);
      stage_due_q <= ent_vld && !ent_take && t_ge(now_lead_q, ent_t);
      case (pop_state_q)
        POP_IDLE: begin
          if (pop_issue) begin
            pop_state_q <= POP_REQ;
            pend_t_q    <= ent_t;
            pend_mode_q <= ent_mode;
            pend_res_q  <= ent_res;
            pend_pre_q  <= ent_pre;
            pend_vl_q   <= ent_vl;
            pend_nb_q   <= stage_nb;
            pend_bank_q <= ent_bank;
          end
        end
        POP_REQ: begin
          if (pop_done) begin
            pop_state_q <= POP_IDLE;
          end else if (buf_sch_ttpop_rdy_i) begin
            pop_state_q <= POP_WAIT;
          end
        end
        default: begin
          if (pop_done) begin
            pop_state_q <= POP_IDLE;
          end
        end
      endcase
    end
  end

  // PCF slots enter only while no pop is in flight, so the insert register takes one per cycle,
  // and leave one entry for TT: a TT entry due before every held PCF can always be staged.
  assign sch_sync_slot_rdy_o = !pend_vld && !pop_issue &&
                               (held_used < (HELD_CNT_W + 1)'(HELD_N - 1));
  assign slot_fire = sync_sch_slot_vld_i && sch_sync_slot_rdy_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_vld_q      <= 1'b0;
      ins_q          <= '0;
      evt_tt_empty_q <= 1'b0;
    end else begin
      ins_vld_q      <= (pop_done && buf_sch_ttpop_rsp_i.hit) || slot_fire;
      evt_tt_empty_q <= pop_done && !buf_sch_ttpop_rsp_i.hit;
      if (pop_done) begin
        ins_q <= '{
            t: pend_t_q,
            res: pend_res_q,
            pre: pend_pre_q,
            is_pcf: 1'b0,
            mode: pend_mode_q,
            head: buf_sch_ttpop_rsp_i.head,
            len: buf_sch_ttpop_rsp_i.len,
            vl: pend_vl_q,
            bank: pend_bank_q,
            pcf: '0
        };
      end else if (slot_fire) begin
        ins_q <= '{
            t: sync_sch_slot_i.dispatch_ns[TCMP_W-1:0],
            res: '0,
            pre: '0,
            is_pcf: 1'b1,
            mode: KM_TTM_SHUFFLE,  // not guarded; leaves late with its wait in tc
            head: '0,
            len: km_len_t'(PCF_LEN),
            vl: '0,
            bank: 1'b0,
            pcf: sync_sch_slot_i.f
        };
      end
    end
  end


  // ---------------------------------------------------------------- held list
  logic held_vld;
  held_t held;
  km_rate_e held_rate;  // rate the held head is sent at
  guard_t held_res;
  guard_t held_pre;
  guard_t held_all;
  logic [HELD_N-1:0] held_pcf_vld;
  tcmp_t [HELD_N-1:0] held_pcf_t;
  logic [1:0] held_tt_bank;

  km_sch_held #(
      .HELD_N(HELD_N)
  ) u_held (
      .clk        (clk),
      .rst_n      (rst_n),
      .ins_vld_i  (ins_vld_q),
      .ins_i      (ins_q),
      .pop_i      (go_held),
      .cnt_o      (held_cnt),
      .head_vld_o (held_vld),
      .head_o     (held),
      .g_res_vld_o(held_res.vld),
      .g_res_t_o  (held_res.t),
      .g_pre_vld_o(held_pre.vld),
      .g_pre_t_o  (held_pre.t),
      .g_all_vld_o(held_all.vld),
      .g_all_t_o  (held_all.t),
      .pcf_vld_o  (held_pcf_vld),
      .pcf_t_o    (held_pcf_t),
      .tt_bank_o  (held_tt_bank)
  );

  // A TT entry of a bank that is neither active nor armed is of the retired bank. Its rate is
  // host_sch_rate_next_i (held.bank not active), which the next arming would change, so the
  // bank is not released before the entry has left. Registered: the commit reads it only in
  // TRANSITION, two cycles or more after the swap.
  logic old_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_busy_q <= 1'b0;
    end else begin
      old_busy_q <= !host_all_bank_i.armed &&
                    (held_tt_bank[!host_all_bank_i.active] ||
                     (pend_vld && pend_bank_q != host_all_bank_i.active) ||
                     (ins_vld_q && !ins_q.is_pcf && ins_q.bank != host_all_bank_i.active) ||
                     (ent_vld && ent_bank != host_all_bank_i.active));
    end
  end

  assign sch_host_old_busy_o = old_busy_q;

  // A TT frame goes at the rate of its entry's bank: of the armed bank, to the new adapter, so
  // it can wait there for its launch while the old adapter drains [T7]; once that bank is
  // active, at the active rate, even if the next commit has armed meanwhile.
  assign held_rate = (!held.is_pcf && held.bank != host_all_bank_i.active) ?
      host_sch_rate_next_i : rate;

  // ---------------------------------------------------------------- next IN (SM role)
  logic  [HELD_N:0] guard_pcf_vld;  // held PCFs and the next IN, in front of the guards
  tcmp_t [HELD_N:0] guard_pcf_t;
  logic             next_in_chg;

  km_sch_next_in #(
      .CH    (CH),
      .HELD_N(HELD_N)
  ) u_next_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_all_regs_i(host_all_regs_i),
      .time_all_time_i(time_all_time_i),
      .now_i          (now),
      .head_pcf_i     (held_vld && held.is_pcf),
      .head_t_i       (held.t),
      .pop_i          (go_held),
      .held_pcf_vld_i (held_pcf_vld),
      .held_pcf_t_i   (held_pcf_t),
      .pcf_vld_o      (guard_pcf_vld),
      .pcf_t_o        (guard_pcf_t),
      .chg_o          (next_in_chg)
  );

  // ---------------------------------------------------------------- commit boundary
  guard_t commit_bnd;

  km_sch_cmt u_cmt (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_all_regs_i(host_all_regs_i),
      .host_all_bank_i(host_all_bank_i),
      .time_all_time_i(time_all_time_i),
      .boundary_o     (commit_bnd)
  );

  // ---------------------------------------------------------------- guards and projection [T2]
  tcmp_t                   line_now;
  tcmp_t                   proj_start;
  guard_t                  guard_res;
  guard_t                  guard_pre;
  guard_t                  guard_all;
  logic                    rate_chg;
  logic   [ NUM_LOWER-1:0] cand_stable;
  tcmp_t  [ NUM_LOWER-1:0] end_t;
  tcmp_t  [ NUM_LOWER-1:0] end_pad_t;
  tcmp_t  [ NUM_LOWER-1:0] cut_end_t;
  logic   [ NUM_LOWER-1:0] fit;
  logic   [ NUM_LOWER-1:0] commit_fit;
  logic   [ NUM_LOWER-1:0] preempt_fit;
  logic   [ NUM_LOWER-1:0] restart;  // aborted: restarts under reservation [T8]
  logic                    held_blocked;
  logic                    held_due;
  logic                    held_nofit;
  tcmp_t                   line_tail;
  tcmp_t                   pcf_launch;
  logic   [PCF_WAIT_W-1:0] pcf_wait;

  km_sch_proj #(
      .HELD_N(HELD_N)
  ) u_proj (
      .clk           (clk),
      .rst_n         (rst_n),
      .rate_i        (rate),
      .held_rate_i   (held_rate),
      .now_i         (now),
      .path_lat_i    (host_all_regs_i.path_lat),
      .fill_i        (phy_sch_fill_i),
      .qhead_i       (buf_sch_qhead_i),
      .held_vld_i    (held_vld),
      .held_pcf_i    (held.is_pcf),
      .held_t_i      (held.t),
      .held_len_i    (held.len),
      .held_res_i    (held_res),
      .held_pre_i    (held_pre),
      .held_all_i    (held_all),
      .held_pcf_vld_i(guard_pcf_vld),
      .held_pcf_t_i  (guard_pcf_t),
      .pend_vld_i    (pend_vld),
      .pend_t_i      (pend_t_q),
      .pend_res_i    (pend_res_q),
      .pend_pre_i    (pend_pre_q),
      .ent_vld_i     (ent_vld),
      .ent_t_i       (ent_t),
      .ent_res_i     (ent_res),
      .ent_pre_i     (ent_pre),
      .restart_i     (restart),
      .commit_i      (commit_bnd),
      .held_start_i  (go_held),
      .lower_start_i (go_lower),
      .pick_i        (pick),
      .abort_i       (abort_go),
      .abort_free_t_i(line_tail),
      .line_now_o    (line_now),
      .proj_start_o  (proj_start),
      .guard_res_o   (guard_res),
      .guard_pre_o   (guard_pre),
      .guard_all_o   (guard_all),
      .rate_chg_o    (rate_chg),
      .stable_o      (cand_stable),
      .end_o         (end_t),
      .end_pad_o     (end_pad_t),
      .cut_end_o     (cut_end_t),
      .fit_o         (fit),
      .commit_fit_o  (commit_fit),
      .preempt_fit_o (preempt_fit),
      .held_blocked_o(held_blocked),
      .held_due_o    (held_due),
      .held_nofit_o  (held_nofit),
      .pcf_launch_o  (pcf_launch),
      .pcf_wait_o    (pcf_wait)
  );

  // ---------------------------------------------------------------- settle
  // Any change of a guard source, the held list, the line or the commit state restarts the
  // count, so decisions use projections and guards that include it.
  logic [SETTLE-1:0] dirty_q;
  logic              dirty;
  logic              settled;
  logic              ent_vld_d_q;
  logic              armed_d_q;
  logic              pop_hit;
  logic              ent_new;  // the walk's entry is new to held_blocked
  logic              ent_new_q;

  // The walk's and a missed pop's changes only move guards later, so a run of empty dispatch
  // slots does not hold decisions off; a newly fetched entry only blocks a held head for the
  // cycles until held_blocked has seen it (a PCF at the same time goes after it [T4]).
  assign pop_hit = pop_done && buf_sch_ttpop_rsp_i.hit;
  assign dirty = ins_vld_q || go_held || go_lower || go_drop || pop_hit || ent_grd_chg ||
                 rate_chg || abort_go || next_in_chg || (host_all_bank_i.armed != armed_d_q);
  assign settled = (dirty_q == '0) && !ins_vld_q && !pop_hit;
  assign ent_new = (ent_vld && !ent_vld_d_q) || ent_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q     <= '1;
      ent_vld_d_q <= 1'b0;
      armed_d_q   <= 1'b0;
      ent_new_q   <= 1'b0;
    end else begin
      ent_new_q   <= ent_vld && !ent_vld_d_q;
      dirty_q     <= {dirty_q[SETTLE-2:0], dirty};
      ent_vld_d_q <= ent_vld;
      armed_d_q   <= host_all_bank_i.armed;
    end
  end

  // ---------------------------------------------------------------- HOL timeout [T8]
  logic [NUM_LOWER-1:0] hol_exp;

  km_sch_hol u_hol (
      .clk         (clk),
      .rst_n       (rst_n),
      .run_i       (run_arb),
      .timeout_i   (host_all_regs_i.hol_timeout),
      .now_i       (now),
      .qhead_i     (buf_sch_qhead_i),
      .start_i     (go_lower || go_drop),
      .start_idx_i (pick),
      .abort_done_i(done_lower && txm_all_done_i.aborted),
      .abort_idx_i (done_idx),
      .expired_o   (hol_exp)
  );

  // ---------------------------------------------------------------- decision
  logic                 launch_room;
  logic                 held_ready;
  logic                 held_go;
  logic [NUM_LOWER-1:0] lower_ok;
  logic [NUM_LOWER-1:0] hol_drop_ok;
  logic [NUM_LOWER-1:0] qhead_vld;

  for (genvar c = 0; c < NUM_LOWER; c++) begin : g_qhead_vld
    assign qhead_vld[c] = buf_sch_qhead_i[c].vld;
  end

  assign held_ready = held_vld && !held_blocked && !ent_new && launch_room;
  // A held frame leaves only when due, so an idle line stays open for lower frames until
  // then; a RESERVE one also once no minimum lower frame fits before it. SHUFFLE, PREEMPT and
  // PCF heads, once due, go ahead of any lower frame not yet started.
  assign held_go = held_guards(held) ? (held_due || held_nofit) && (lower_ok == '0) : held_due;

  always_comb begin
    for (int c = 0; c < NUM_LOWER; c++) begin
      lower_ok[c] = run_arb && !lower_hold && buf_sch_qhead_i[c].vld && cand_stable[c] &&
                    fit[c] && commit_fit[c] && preempt_fit[c] && !hol_exp[c] &&
                    !(c == BE_IDX && txm_sch_paused_i);
      hol_drop_ok[c] = run_arb && buf_sch_qhead_i[c].vld && hol_exp[c];
    end
  end

  // RC0 > RC1 > RC2 > RC3 > BE, and the lowest expired index drops first.
  always_comb begin
    pick      = '0;
    drop_pick = '0;
    for (int c = NUM_LOWER - 1; c >= 0; c--) begin
      if (lower_ok[c]) begin
        pick = LOWER_W'(c);
      end
      if (hol_drop_ok[c]) begin
        drop_pick = LOWER_W'(c);
      end
    end
    if (go_drop) begin
      pick = drop_pick;
    end
  end

  // A lower frame is decided only while little is ahead of it, so it reaches the pins within the
  // decision-to-/S/ bound (units/mac.rst): the MAC holds at most AHEAD_MAX line bytes and has
  // started every frame, and the last held frame has left the PHY hold. Not part of lower_ok, so
  // a RESERVE head still waits for a lower frame that fits.
  logic held_hold;  // a held frame pushed may still wait for its launch in the PHY
  logic lower_room;

  assign lower_room = txm_sch_ahead_ok_i && !held_hold;

  assign decide = tx_idle && settled;
  assign go_held = decide && held_ready && held_go;
  assign go_drop = decide && !go_held && (hol_drop_ok != '0);
  assign go_lower = decide && !go_held && !go_drop && (lower_ok != '0) && lower_room;

  // ---------------------------------------------------------------- launch [T1]
  /* verilator lint_off UNUSEDSIGNAL */  // seen by the checker: one step per held frame
  logic  launch_step;
  logic  launch_early;
  /* verilator lint_on UNUSEDSIGNAL */
  tcmp_t launch_t;

  // a PCF leaves at max(dispatch, line free); TT frames keep their dispatch time
  assign launch_t = held.is_pcf ? pcf_launch : held.t;

  km_sch_launch #(
      .DEPTH(HELD_N)
  ) u_launch (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch_comp_i(host_all_regs_i.launch_comp),
      .now_i        (now),
      .push_i       (go_held),
      .push_t_i     (launch_t),
      .push_rate_i  (held_rate),
      .held_sop_i   (txm_sch_held_sop_i),
      .sop_lane4_i  (txm_sch_sop_lane4_i),
      .room_o       (launch_room),
      .hold_o       (held_hold),
      .step_o       (launch_step),
      .step_early_o (launch_early),
      .gray_o       (sch_phy_launch_gray_o)
  );

  // ---------------------------------------------------------------- frame start and stream
  logic tx_pcf;
  /* verilator lint_off UNUSEDSIGNAL */  // seen by the checker
  logic pcf_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lower_sop;
  logic evt_hol_drop_q;

  km_sch_tx u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_all_regs_i   (host_all_regs_i),
      .rate_i            (rate),
      .go_held_i         (go_held),
      .go_drop_i         (go_drop),
      .go_lower_i        (go_lower),
      .pick_i            (pick),
      .held_i            (held),
      .held_rate_i       (held_rate),
      .pcf_wait_i        (pcf_wait),
      .idle_o            (tx_idle),
      .tx_pcf_o          (tx_pcf),
      .pcf_busy_o        (pcf_busy),
      .lower_sop_o       (lower_sop),
      .sch_buf_cmd_vld_o (sch_buf_cmd_vld_o),
      .buf_sch_cmd_rdy_i (buf_sch_cmd_rdy_i),
      .sch_buf_cmd_o     (sch_buf_cmd_o),
      .buf_sch_beat_vld_i(buf_sch_beat_vld_i),
      .sch_buf_beat_rdy_o(sch_buf_beat_rdy_o),
      .buf_sch_beat_i    (buf_sch_beat_i),
      .buf_sch_meta_i    (buf_sch_meta_i),
      .sch_txm_beat_vld_o(sch_txm_beat_vld_o),
      .txm_sch_beat_rdy_i(txm_sch_beat_rdy_i),
      .sch_txm_beat_o    (sch_txm_beat_o),
      .sch_txm_meta_o    (sch_txm_meta_o)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_hol_drop_q <= 1'b0;
    end else begin
      evt_hol_drop_q <= go_drop;
    end
  end

  // ---------------------------------------------------------------- preemption [T8]
  km_sch_preempt u_preempt (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_i         (run_arb),
      .rate_i        (rate),
      .line_now_i    (line_now),
      .guard_pre_i   (guard_pre),
      .guard_res_i   (guard_res),
      .start_i       (go_lower),
      .start_idx_i   (pick),
      .start_end_i   (end_pad_t[pick]),         // a held frame after it starts on lane 0
      .hold_off_i    (go_lower || go_drop),
      .sop_i         (lower_sop),
      .sop_head_i    (buf_sch_meta_i.head),
      .done_vld_i    (done_lower),
      .done_idx_i    (done_idx),
      .done_head_i   (txm_all_done_i.head),
      .done_aborted_i(txm_all_done_i.aborted),
      .head_vld_i    (qhead_vld),
      .head_stable_i (cand_stable),
      .abort_go_o    (abort_go),
      .abort_o       (sch_txm_abort_o),
      .line_tail_o   (line_tail),
      .restart_o     (restart),
      .lower_hold_o  (lower_hold)
  );

  // ---------------------------------------------------------------- line free for the sync engine
  tcmp_t                lf_lo_q;
  logic                 lf_wrap_q;
  logic   [63-TCMP_W:0] lf_hi_q;
  km_ns_t               lf_q;

  // proj_start is never behind now, so a smaller low part means the high part moved on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_lo_q   <= '0;
      lf_wrap_q <= 1'b0;
      lf_hi_q   <= '0;
      lf_q      <= '0;
    end else begin
      lf_lo_q   <= proj_start;
      lf_wrap_q <= proj_start < now;
      lf_hi_q   <= time_all_time_i.ns[63:TCMP_W];
      lf_q      <= {lf_hi_q + (64 - TCMP_W)'(lf_wrap_q), lf_lo_q};
    end
  end

  assign sch_sync_line_free_o = lf_q;

  // ---------------------------------------------------------------- lateness and events
  logic evt_tt_late;
  logic evt_shuffle_late;
  logic line_from_abort_q;  // line_free was last set by an abort

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_from_abort_q <= 1'b0;
    end else if (abort_go) begin
      line_from_abort_q <= 1'b1;
    end else if (go_held || go_lower) begin
      line_from_abort_q <= 1'b0;
    end
  end

  km_sch_late u_late (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_i         (go_held && !held.is_pcf),
      .push_t_i       (held.t),
      .push_mode_i    (held.mode),
      .push_rate_i    (held_rate),
      .push_start_i   (proj_start),
      .push_start_ok_i(!line_from_abort_q),
      .done_vld_i     (txm_all_done_vld_i && txm_all_done_i.src == KM_SRC_TT),
      .done_start_i   (txm_all_done_i.start_ns[TCMP_W-1:0]),
      .tt_late_o      (evt_tt_late),
      .shuffle_late_o (evt_shuffle_late)
  );

  always_comb begin
    sch_sta_evt_o              = '0;
    sch_sta_evt_o.hol_drop     = evt_hol_drop_q;
    sch_sta_evt_o.tt_empty     = evt_tt_empty_q;
    sch_sta_evt_o.tt_late      = evt_tt_late;
    sch_sta_evt_o.shuffle_late = evt_shuffle_late;
  end

endmodule
