// Commit settle of the TT rings: TT frames not started by a commit's boundary follow the new
// bank (copied to its channels, or moved to RC); leftovers of started frames are flushed.
module km_buf_settle
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the channel enables are used
    input km_regs_t host_all_regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // active, armed and swap are used
    input km_bank_t host_all_bank_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // VL words of both banks, data the cycle after the grant
    output logic vl_rd_req_o,
    output km_vl_idx_t vl_rd_vl_o,
    input logic vl_rd_gnt_i,
    input logic [1:0][1:0][31:0] vl_rdata_i,  // [bank][KM_VLW_FLAGS / KM_VLW_SIZE]
    // TT pops: one that needs a settle waits until it is done
    input logic [NUM_CH-1:0] ttpop_vld_i,
    input logic [NUM_CH-1:0] ttpop_rdy_i,
    input km_tt_pop_t [NUM_CH-1:0] ttpop_i,
    output logic [NUM_CH-1:0] pop_hold_o,
    output logic [NUM_CH-1:0] pop_old_o,
    output km_epoch_t epoch_o,
    // a pass (after a swap, or undoing a failed or moved commit) runs: no new epoch, no release
    output logic settle_busy_o,
    // ring probes (answered with the row) and writes
    output logic [NUM_CH-1:0] stl_vld_o,
    input logic [NUM_CH-1:0] stl_rdy_i,
    output km_stl_req_t [NUM_CH-1:0] stl_o,
    input logic [NUM_CH-1:0] stl_rsp_vld_i,
    input km_ring_row_t [NUM_CH-1:0] stl_row_i,
    // VL being settled: its distributor pushes and disable flushes wait
    output logic lock_vld_o,
    output km_vl_idx_t lock_vl_o,
    input logic dist_tt_busy_i,
    input km_vl_idx_t dist_tt_vl_i,
    // refcount adds, and frames moved to RC for the shaper
    output logic add_vld_o,
    input logic add_rdy_i,
    output km_cell_t add_head_o,
    output logic [DELTA_W-1:0] add_delta_o,
    output logic rcd_vld_o,
    input logic rcd_rdy_i,
    output km_txdesc_t rcd_o
);
  localparam int NE = NUM_CH * TT_RING;  // ring entries of one VL over all channels
  localparam int HOLD_W = 7;  // 128 cycles after a swap: admitted frames reach their rings

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_VLRD,
    ST_VLWAIT,  // VL words registered
    ST_VLDAT,
    ST_PROBE,
    ST_DECIDE,
    ST_APP,
    ST_ACT,
    ST_ADD,
    ST_RCD,
    ST_WRITE
  } settle_state_e;

  // what a settle does: before the swap (copies for the armed bank), after it, or undo only
  typedef enum logic [1:0] {
    SM_PRE,
    SM_POST,
    SM_UNDO
  } settle_mode_e;

  settle_state_e              st_state_q;
  km_vl_idx_t                 st_vl_q;
  settle_mode_e               st_mode_q;
  logic                       st_post_q;  // after the swap: remove, move to RC
  logic                       st_undo_q;  // stale marks only: no copies
  logic                       st_pass_q;  // the pass's settle
  logic                       st_clear_q;  // the post-swap pass's settle: kept marks cleared
  logic                       st_void_q;  // a swap or an epoch step came during the settle
  km_epoch_t                  st_ep_q;  // epoch the settle decides in
  logic                       st_nbank_q;  // bank that decides
  logic                       st_busy;
  km_epoch_t                  epoch_q;
  logic                       armed_q;
  logic          [      31:0] target_prev_q;
  logic                       undo_now;  // the epoch ends without its swap
  logic                       pass_on_q;
  logic                       pass_post_q;  // the pass is the post-swap pass, not an undo
  logic                       pass_post_now;
  logic                       pass_restart_q;
  logic          [HOLD_W-1:0] pass_hold_q;
  logic                       pass_holding_q;
  km_vl_idx_t                 pass_vl_q;
  logic          [NUM_CH-1:0] served_q;
  logic          [NUM_CH-1:0] pop_pre;  // staged for the armed bank
  logic          [NUM_CH-1:0] pop_post;  // VL the pass has not settled yet
  logic                       pop_adv;
  settle_mode_e               pop_mode;
  logic          [NUM_CH-1:0] pop_need;
  logic          [NUM_CH-1:0] pop_start;
  logic          [NUM_CH-1:0] pop_first;
  logic                       pass_start;
  logic                       n_tt_q;
  logic                       n_rc_q;
  km_chmask_t                 n_mask_q;
  logic          [       1:0] n_prio_q;
  km_ring_row_t  [NUM_CH-1:0] rows_q;
  logic          [NUM_CH-1:0] row_got_q;
  logic          [NUM_CH-1:0] sent_q;  // probe or write accepted

  assign st_busy = (st_state_q != ST_IDLE);
  assign epoch_o = epoch_q;
  // a failure (armed falls with no swap) or a target move while armed
  assign undo_now = (armed_q && !host_all_bank_i.armed && !host_all_bank_i.swap) ||
      (armed_q && host_all_bank_i.armed && (host_all_bank_i.target_cc != target_prev_q));
  assign pass_post_now = host_all_bank_i.swap || (!undo_now && pass_post_q);
  assign settle_busy_o = pass_on_q || pass_restart_q || undo_now || host_all_bank_i.swap;
  assign lock_vld_o = st_busy;
  assign lock_vl_o = st_vl_q;
  assign vl_rd_req_o = (st_state_q == ST_VLRD);
  assign vl_rd_vl_o = st_vl_q;

  // ---------------------------------------------------------------- bank that decides
  // the buffer VL words come straight from the RAM: registered before the decode
  /* verilator lint_off UNUSEDSIGNAL */  // valid, class, level and mask are used
  km_vl_entry_t n_ent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][31:0] vl_words_q;  // [KM_VLW_FLAGS / KM_VLW_SIZE] of the deciding bank

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vl_words_q <= '0;
    else if (st_state_q == ST_VLWAIT) vl_words_q <= vl_rdata_i[st_nbank_q];
  end

  always_comb begin
    logic [VL_WORDS-1:0][31:0] words;
    words = '0;
    words[KM_VLW_FLAGS] = vl_words_q[0];
    words[KM_VLW_SIZE] = vl_words_q[1];
    n_ent = km_vl_decode(words);
  end

  // ---------------------------------------------------------------- pops: which need a settle
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      pop_pre[c] = host_all_bank_i.armed && ttpop_i[c].nb;
      // from the swap cycle itself: the pass restart is registered a cycle later
      pop_post[c] = host_all_bank_i.swap || undo_now || pass_restart_q ||
          (pass_on_q && (pass_holding_q || (ttpop_i[c].vl >= pass_vl_q)));
      pop_need[c] = ttpop_vld_i[c] && !served_q[c] && (pop_pre[c] || pop_post[c]);
      pop_hold_o[c] = pop_need[c] || (st_busy && ttpop_vld_i[c] && (ttpop_i[c].vl == st_vl_q));
      pop_old_o[c] = host_all_bank_i.armed && !ttpop_i[c].nb;
      // a frame of the VL half pushed by the distributor would look started
      pop_start[c] = pop_need[c] && !(dist_tt_busy_i && (dist_tt_vl_i == ttpop_i[c].vl));
    end
  end

  // pops are served round robin, so a held pop waits at most NUM_CH + 1 settles
  assign pop_adv = (st_state_q == ST_IDLE) && !pass_restart_q;

  km_buf_rr #(
      .N(NUM_CH)
  ) u_pop_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (pop_start),
      .adv  (pop_adv),
      .gnt  (pop_first)
  );

  always_comb begin
    if ((pop_first & pop_pre) != '0) pop_mode = SM_PRE;
    else if (pass_post_now) pop_mode = SM_POST;
    else pop_mode = SM_UNDO;
  end
  assign pass_start = pass_on_q && !pass_restart_q && !pass_holding_q &&
      !(dist_tt_busy_i && (dist_tt_vl_i == pass_vl_q));

  // ---------------------------------------------------------------- stage A: frames
  km_ring_ent_t [NE-1:0]             ent;
  logic         [NE-1:0]             ent_in;  // in the ring
  logic         [NE-1:0]             ent_vld;  // in the ring and not a stale copy
  logic         [NE-1:0]             stale_cp;  // copy of an epoch that ended without its swap
  logic         [NE-1:0]             stale_mk;  // moved or copy mark of another epoch
  logic         [NE-1:0]             marked;
  logic         [NE-1:0][    NE-1:0] same;
  logic         [NE-1:0]             primary;  // first entry of its frame
  logic         [NE-1:0][    NE-1:0] prim_of;  // one-hot primary entry of each entry
  logic         [NE-1:0][NUM_CH-1:0] in_row;  // channels holding the entry's frame
  logic         [NE-1:0]             unstarted;
  logic         [NE-1:0]             moved;
  logic         [NE-1:0]             ent_in_q;
  logic         [NE-1:0]             stale_cp_q;
  logic         [NE-1:0]             stale_mk_q;
  logic         [NE-1:0]             marked_q;
  logic         [NE-1:0]             primary_q;
  logic         [NE-1:0][    NE-1:0] prim_of_q;
  logic         [NE-1:0][NUM_CH-1:0] in_row_q;
  logic         [NE-1:0]             unstarted_q;
  logic         [NE-1:0]             moved_q;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < TT_RING; i++) begin
        ent[c*TT_RING+i] = rows_q[c].ent[1'(rows_q[c].rd+1'(i))];
        ent_in[c*TT_RING+i] = 2'(i) < rows_q[c].cnt;
      end
    end
    for (int e = 0; e < NE; e++) begin
      marked[e]   = ent[e].moved || ent[e].copy;
      stale_mk[e] = ent_in[e] && marked[e] && (ent[e].ep != st_ep_q);
      stale_cp[e] = ent_in[e] && ent[e].copy && (ent[e].ep != st_ep_q);
      ent_vld[e]  = ent_in[e] && !stale_cp[e];
    end
    for (int e = 0; e < NE; e++) begin
      for (int f = 0; f < NE; f++) begin
        same[e][f] = ent_vld[e] && ent_vld[f] && (ent[e].head == ent[f].head);
      end
    end
    for (int e = 0; e < NE; e++) begin
      primary[e] = ent_vld[e];
      prim_of[e] = '0;
      for (int f = NE - 1; f >= 0; f--) begin
        if (same[e][f]) prim_of[e] = NE'(1) << f;
        if ((f < e) && same[e][f]) primary[e] = 1'b0;
      end
      for (int c = 0; c < NUM_CH; c++) in_row[e][c] = |same[e][c*TT_RING+:TT_RING];
      // unstarted: still in the ring of every channel it was bound to
      unstarted[e] = (ent[e].mask & ~in_row[e]) == '0;
      moved[e] = ent[e].moved && (ent[e].ep == st_ep_q);
    end
  end

  // ---------------------------------------------------------------- stage B: copies
  logic         [    NE-1:0]              to_rc;
  logic         [    NE-1:0][ NUM_CH-1:0] want_app;
  logic         [    NE-1:0][ NUM_CH-1:0] app_ok;
  km_chmask_t                             tt_mask;
  km_stl_act_e  [NUM_CH-1:0][TT_RING-1:0] act0_d;  // before the silent-removal refinement
  km_ring_ent_t [NUM_CH-1:0][TT_RING-1:0] app_d;
  logic         [NUM_CH-1:0][        1:0] app_n_d;
  logic         [NUM_CH-1:0][        1:0] app_drop_d;
  logic         [NUM_CH-1:0][        1:0] kept_n;
  logic         [    NE-1:0]              to_rc_q;
  logic         [    NE-1:0][ NUM_CH-1:0] app_ok_q;
  km_stl_act_e  [NUM_CH-1:0][TT_RING-1:0] act0_q;

  always_comb begin
    tt_mask = n_tt_q ? n_mask_q : '0;
    for (int e = 0; e < NE; e++) begin
      to_rc[e] = st_post_q && !moved_q[e] && unstarted_q[e] && n_rc_q;
      want_app[e] = (!st_undo_q && primary_q[e] && !moved_q[e] && unstarted_q[e] && n_tt_q) ?
          (n_mask_q & ~in_row_q[e]) : '0;
    end
    // keep, or remove a stale copy, or what the new bank no longer sends (after the swap only)
    for (int c = 0; c < NUM_CH; c++) begin
      kept_n[c] = '0;
      for (int i = 0; i < TT_RING; i++) begin
        act0_d[c][i] = SA_KEEP;
        if (stale_cp_q[c*TT_RING+i]) act0_d[c][i] = SA_REL;
        else if (st_post_q && to_rc[c*TT_RING+i]) act0_d[c][i] = SA_DROP;
        else if (st_post_q && !tt_mask[c]) act0_d[c][i] = SA_REL_CNT;  // refined in stage C
        if (ent_in_q[c*TT_RING+i] && (act0_d[c][i] == SA_KEEP)) kept_n[c] = kept_n[c] + 1'b1;
      end
    end
    // copies for the new channels, in entry order while the ring has room
    app_d = '0;
    app_n_d = '0;
    app_drop_d = '0;
    app_ok = '0;
    for (int e = 0; e < NE; e++) begin
      for (int d = 0; d < NUM_CH; d++) begin
        if (want_app[e][d]) begin
          if ((kept_n[d] + app_n_d[d]) < 2'(TT_RING)) begin
            app_d[d][app_n_d[d][0]].head = ent[e].head;
            app_d[d][app_n_d[d][0]].len = ent[e].len;
            app_d[d][app_n_d[d][0]].mask = n_mask_q;
            // the post-swap pass is the VL's last settle of this commit: no marks left
            app_d[d][app_n_d[d][0]].moved = !st_clear_q;
            app_d[d][app_n_d[d][0]].copy = !st_clear_q;
            app_d[d][app_n_d[d][0]].ep = st_ep_q;
            app_n_d[d] = app_n_d[d] + 1'b1;
            app_ok[e][d] = 1'b1;
          end else begin
            app_drop_d[d] = app_drop_d[d] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- stage C: actions
  logic         [    NE-1:0]              set_mv;
  logic         [    NE-1:0]              rm_silent;  // removal is not a flush
  km_stl_act_e  [NUM_CH-1:0][TT_RING-1:0] act_d;
  logic         [NUM_CH-1:0]              wr_need_d;
  logic         [    NE-1:0][DELTA_W-1:0] delta_d;
  logic         [    NE-1:0]              add_d;
  km_stl_act_e  [NUM_CH-1:0][TT_RING-1:0] act_q;
  km_ring_ent_t [NUM_CH-1:0][TT_RING-1:0] app_q;
  logic         [NUM_CH-1:0][        1:0] app_n_q;
  logic         [NUM_CH-1:0][        1:0] app_drop_q;
  logic         [NUM_CH-1:0]              wr_need_q;
  logic         [    NE-1:0]              add_pend_q;
  logic         [    NE-1:0][DELTA_W-1:0] delta_q;
  logic         [    NE-1:0]              rc_pend_q;
  logic         [    NE-1:0]              add_first;
  logic         [    NE-1:0]              rc_first;

  // before the swap an unstarted frame whose mask the new bank changes belongs to it from its
  // first new-bank staging: marked moved, so old-bank pops leave it and the swap drops the
  // copies the new bank does not send without a flush count
  logic         [    NE-1:0]              rebind;
  always_comb begin
    for (int e = 0; e < NE; e++) begin
      rebind[e] = !st_post_q && !st_undo_q && primary_q[e] && !moved_q[e] && unstarted_q[e] &&
          n_tt_q && (ent[e].mask != n_mask_q);
    end
  end

  always_comb begin
    // a copied frame is marked moved, after the swap too: a later settle of the same commit
    // (the pass after a pop-triggered one) must not copy it again; a removal is silent while
    // the frame is still sent on some channel
    for (int e = 0; e < NE; e++) begin
      logic [NUM_CH-1:0] sent_on;
      logic              marks;
      sent_on = '0;
      marks   = 1'b0;
      for (int f = 0; f < NE; f++) begin
        if (prim_of_q[e][f]) begin
          sent_on = (in_row_q[f] & tt_mask) | app_ok_q[f];
          marks   = (app_ok_q[f] != '0) || rebind[f];
        end
      end
      set_mv[e] = marks;
      rm_silent[e] = moved_q[e] || (unstarted_q[e] && (sent_on != '0));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      wr_need_d[c] = (app_n_q[c] != '0) || (app_drop_q[c] != '0);
      for (int i = 0; i < TT_RING; i++) begin
        act_d[c][i] = act0_q[c][i];
        if ((act0_q[c][i] == SA_REL_CNT) && rm_silent[c*TT_RING+i]) act_d[c][i] = SA_REL;
        if (act0_q[c][i] == SA_KEEP) begin
          if (st_clear_q && marked_q[c*TT_RING+i]) act_d[c][i] = SA_KEEP_CLR;
          else if (!st_clear_q && set_mv[c*TT_RING+i]) act_d[c][i] = SA_KEEP_MV;
          else if (stale_mk_q[c*TT_RING+i]) act_d[c][i] = SA_KEEP_CLR;
        end
        if (ent_in_q[c*TT_RING+i] && (act_d[c][i] != SA_KEEP)) wr_need_d[c] = 1'b1;
      end
    end
    // references: new copies, or the RC channels less the ring copies an RC move removes
    for (int e = 0; e < NE; e++) begin
      logic [DELTA_W-1:0] n_app;
      logic [DELTA_W-1:0] n_rc;
      logic [DELTA_W-1:0] n_found;
      n_app = '0;
      n_rc = '0;
      n_found = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        n_app = n_app + DELTA_W'(app_ok_q[e][c]);
        n_rc = n_rc + DELTA_W'(n_mask_q[c]);
        n_found = n_found + DELTA_W'(in_row_q[e][c]);
      end
      delta_d[e] = to_rc_q[e] ? (n_rc - n_found) : n_app;
      add_d[e]   = primary_q[e] && (delta_d[e] != '0);
    end
  end

  assign add_first = add_pend_q & ~(add_pend_q - 1'b1);
  assign rc_first  = rc_pend_q & ~(rc_pend_q - 1'b1);

  // ---------------------------------------------------------------- requests
  always_comb begin
    add_vld_o = (st_state_q == ST_ADD) && (add_pend_q != '0);
    add_head_o = '0;
    add_delta_o = '0;
    rcd_vld_o = (st_state_q == ST_RCD) && (rc_pend_q != '0);
    rcd_o = '0;
    rcd_o.cls = KM_CLS_RC;
    rcd_o.vl = st_vl_q;
    rcd_o.mask = n_mask_q;
    rcd_o.prio = n_prio_q;
    for (int e = 0; e < NE; e++) begin
      if (add_first[e]) begin
        add_head_o  = add_head_o | ent[e].head;
        add_delta_o = add_delta_o | delta_q[e];
      end
      if (rc_first[e]) begin
        rcd_o.head = rcd_o.head | ent[e].head;
        rcd_o.len  = rcd_o.len | ent[e].len;
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      stl_o[c] = '0;
      stl_o[c].vl = st_vl_q;
      stl_o[c].probe = (st_state_q == ST_PROBE);
      stl_o[c].act = act_q[c];
      stl_o[c].app = app_q[c];
      stl_o[c].app_n = app_n_q[c];
      stl_o[c].app_drop = app_drop_q[c];
      stl_o[c].ep = st_ep_q;
      stl_vld_o[c] = !sent_q[c] &&
          ((st_state_q == ST_PROBE) || ((st_state_q == ST_WRITE) && wr_need_q[c]));
    end
  end

  // ---------------------------------------------------------------- sequence
  logic epoch_step;
  logic void_now;  // a settle decided now would be out of date

  assign epoch_step = (host_all_bank_i.armed && !armed_q) || undo_now;
  assign void_now   = epoch_step || host_all_bank_i.swap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_state_q <= ST_IDLE;
      st_vl_q <= '0;
      st_mode_q <= SM_PRE;
      st_post_q <= 1'b0;
      st_undo_q <= 1'b0;
      st_pass_q <= 1'b0;
      st_clear_q <= 1'b0;
      st_void_q <= 1'b0;
      st_ep_q <= '0;
      st_nbank_q <= 1'b0;
      epoch_q <= '0;
      armed_q <= 1'b0;
      target_prev_q <= '0;
      pass_on_q <= 1'b0;
      pass_post_q <= 1'b0;
      pass_restart_q <= 1'b0;
      pass_hold_q <= '0;
      pass_holding_q <= 1'b0;
      pass_vl_q <= '0;
      served_q <= '0;
      n_tt_q <= 1'b0;
      n_rc_q <= 1'b0;
      n_mask_q <= '0;
      n_prio_q <= '0;
      rows_q <= '0;
      row_got_q <= '0;
      sent_q <= '0;
      ent_in_q <= '0;
      stale_cp_q <= '0;
      stale_mk_q <= '0;
      marked_q <= '0;
      primary_q <= '0;
      prim_of_q <= '0;
      in_row_q <= '0;
      unstarted_q <= '0;
      moved_q <= '0;
      to_rc_q <= '0;
      app_ok_q <= '0;
      act0_q <= '0;
      act_q <= '0;
      app_q <= '0;
      app_n_q <= '0;
      app_drop_q <= '0;
      wr_need_q <= '0;
      add_pend_q <= '0;
      delta_q <= '0;
      rc_pend_q <= '0;
    end else begin
      armed_q <= host_all_bank_i.armed;
      target_prev_q <= host_all_bank_i.target_cc;
      if (epoch_step) epoch_q <= epoch_q + 1'b1;
      // a swap (re)starts the post-swap pass, an undo the undo pass
      if (host_all_bank_i.swap || undo_now) begin
        pass_restart_q <= 1'b1;
        pass_post_q <= pass_post_now;
      end
      if (st_busy && void_now) st_void_q <= 1'b1;
      if (pass_holding_q) begin
        pass_hold_q <= pass_hold_q + 1'b1;
        if (pass_hold_q == '1) pass_holding_q <= 1'b0;
      end
      served_q <= served_q & ~(ttpop_vld_i & ttpop_rdy_i);
      for (int c = 0; c < NUM_CH; c++) begin
        if (stl_rsp_vld_i[c]) begin
          rows_q[c] <= stl_row_i[c];
          row_got_q[c] <= 1'b1;
        end
      end
      unique case (st_state_q)
        ST_IDLE: begin
          row_got_q <= '0;
          sent_q <= '0;
          // a settle starting now already decides in the new epoch and bank
          st_void_q <= 1'b0;
          st_ep_q <= epoch_step ? epoch_q + 1'b1 : epoch_q;
          if (pass_restart_q) begin
            // the post-swap pass waits for frames admitted before the swap to reach their rings
            pass_restart_q <= host_all_bank_i.swap || undo_now;
            pass_on_q <= 1'b1;
            pass_holding_q <= pass_post_q;
            pass_hold_q <= '0;
            pass_vl_q <= '0;
          end else if (pop_start != '0) begin
            st_state_q <= ST_VLRD;
            st_pass_q  <= 1'b0;
            st_mode_q  <= pop_mode;
            st_post_q  <= pop_mode == SM_POST;
            st_undo_q  <= pop_mode == SM_UNDO;
            st_clear_q <= 1'b0;
            st_nbank_q <= (pop_mode == SM_PRE) ? !host_all_bank_i.active : host_all_bank_i.active;
            for (int c = 0; c < NUM_CH; c++) begin
              if (pop_first[c]) st_vl_q <= ttpop_i[c].vl;
            end
          end else if (pass_start) begin
            st_state_q <= ST_VLRD;
            st_pass_q  <= 1'b1;
            st_mode_q  <= pass_post_q ? SM_POST : SM_UNDO;
            st_post_q  <= pass_post_q;
            st_undo_q  <= !pass_post_q;
            st_clear_q <= pass_post_q;
            st_nbank_q <= host_all_bank_i.active;
            st_vl_q    <= pass_vl_q;
          end
        end
        ST_VLRD:   if (vl_rd_gnt_i) st_state_q <= ST_VLWAIT;
        ST_VLWAIT: st_state_q <= ST_VLDAT;
        ST_VLDAT: begin
          n_mask_q <= n_ent.mask & host_all_regs_i.ch_en;
          n_prio_q <= n_ent.prio;
          // tx_en gates admission only: frames already admitted still go
          n_tt_q <= n_ent.valid && (n_ent.cls == KM_CLS_TT) &&
              ((n_ent.mask & host_all_regs_i.ch_en) != '0);
          n_rc_q <= n_ent.valid && (n_ent.cls == KM_CLS_RC) &&
              ((n_ent.mask & host_all_regs_i.ch_en) != '0);
          st_state_q <= ST_PROBE;
        end
        ST_PROBE: begin
          sent_q <= sent_q | (stl_vld_o & stl_rdy_i);
          if (row_got_q == '1) begin
            sent_q <= '0;
            st_state_q <= ST_DECIDE;
          end
        end
        ST_DECIDE: begin
          ent_in_q <= ent_in;
          stale_cp_q <= stale_cp;
          stale_mk_q <= stale_mk;
          marked_q <= marked;
          primary_q <= primary;
          prim_of_q <= prim_of;
          in_row_q <= in_row;
          unstarted_q <= unstarted;
          moved_q <= moved;
          st_state_q <= ST_APP;
        end
        ST_APP: begin
          to_rc_q <= to_rc;
          app_ok_q <= app_ok;
          act0_q <= act0_d;
          app_q <= app_d;
          app_n_q <= app_n_d;
          app_drop_q <= app_drop_d;
          st_state_q <= ST_ACT;
        end
        ST_ACT: begin
          act_q <= act_d;
          wr_need_q <= wr_need_d;
          delta_q <= delta_d;
          add_pend_q <= add_d;
          rc_pend_q <= to_rc_q & primary_q;
          st_state_q <= ST_ADD;
        end
        // new references are counted before any new copy can be sent and released
        ST_ADD: begin
          if (add_rdy_i) add_pend_q <= add_pend_q & ~add_first;
          if ((add_pend_q == '0) || (((add_pend_q & ~add_first) == '0) && add_rdy_i))
            st_state_q <= ST_RCD;
        end
        ST_RCD: begin
          if (rcd_rdy_i) rc_pend_q <= rc_pend_q & ~rc_first;
          if ((rc_pend_q == '0) || (((rc_pend_q & ~rc_first) == '0) && rcd_rdy_i))
            st_state_q <= ST_WRITE;
        end
        ST_WRITE: begin
          sent_q <= sent_q | (stl_vld_o & stl_rdy_i);
          if (((sent_q | (stl_vld_o & stl_rdy_i)) | ~wr_need_q) == '1) begin
            st_state_q <= ST_IDLE;
            // pops of this VL that this settle answers, unless it is out of date
            if (!st_void_q && !void_now) begin
              for (int c = 0; c < NUM_CH; c++) begin
                if (ttpop_vld_i[c] && (ttpop_i[c].vl == st_vl_q) &&
                    ((st_mode_q == SM_PRE) ? pop_pre[c] : (pop_post[c] && !pop_pre[c])))
                  served_q[c] <= 1'b1;
              end
            end
            if (st_pass_q && !pass_restart_q && !void_now) begin
              if (pass_vl_q == km_vl_idx_t'(NUM_VL - 1)) pass_on_q <= 1'b0;
              else pass_vl_q <= pass_vl_q + 1'b1;
            end
          end
        end
        default:   st_state_q <= ST_IDLE;
      endcase
    end
  end
endmodule
