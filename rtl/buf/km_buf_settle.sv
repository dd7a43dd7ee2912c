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
    output logic epoch_o,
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
    ST_VLDAT,
    ST_PROBE,
    ST_DECIDE,
    ST_ACT,
    ST_ADD,
    ST_RCD,
    ST_WRITE
  } settle_state_e;

  settle_state_e              st_state_q;
  km_vl_idx_t                 st_vl_q;
  logic                       st_post_q;  // after the swap: remove, move to RC
  logic                       st_pass_q;  // the post-swap pass's settle
  logic                       st_nbank_q;  // bank that decides
  logic                       st_busy;
  logic                       epoch_q;  // flips at each arming
  logic                       armed_q;
  logic                       pass_on_q;
  logic                       pass_restart_q;
  logic          [HOLD_W-1:0] pass_hold_q;
  logic                       pass_holding_q;
  km_vl_idx_t                 pass_vl_q;
  logic          [NUM_CH-1:0] served_q;
  logic          [NUM_CH-1:0] pop_pre;  // staged for the armed bank
  logic          [NUM_CH-1:0] pop_post;  // VL the pass has not settled yet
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
  assign lock_vld_o = st_busy;
  assign lock_vl_o = st_vl_q;
  assign vl_rd_req_o = (st_state_q == ST_VLRD);
  assign vl_rd_vl_o = st_vl_q;

  // ---------------------------------------------------------------- bank that decides
  /* verilator lint_off UNUSEDSIGNAL */  // valid, class, level and mask are used
  km_vl_entry_t n_ent;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [VL_WORDS-1:0][31:0] words;
    words = '0;
    words[KM_VLW_FLAGS] = vl_rdata_i[st_nbank_q][0];
    words[KM_VLW_SIZE] = vl_rdata_i[st_nbank_q][1];
    n_ent = km_vl_decode(words);
  end

  // ---------------------------------------------------------------- pops: which need a settle
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      pop_pre[c] = host_all_bank_i.armed && ttpop_i[c].nb;
      pop_post[c] = pass_restart_q ||
          (pass_on_q && (pass_holding_q || (ttpop_i[c].vl >= pass_vl_q)));
      pop_need[c] = ttpop_vld_i[c] && !served_q[c] && (pop_pre[c] || pop_post[c]);
      pop_hold_o[c] = pop_need[c] || (st_busy && ttpop_vld_i[c] && (ttpop_i[c].vl == st_vl_q));
      pop_old_o[c] = host_all_bank_i.armed && !ttpop_i[c].nb;
      // a frame of the VL half pushed by the distributor would look started
      pop_start[c] = pop_need[c] && !(dist_tt_busy_i && (dist_tt_vl_i == ttpop_i[c].vl));
    end
    pop_first = pop_start & ~(pop_start - 1'b1);
  end
  assign pass_start = pass_on_q && !pass_restart_q && !pass_holding_q &&
      !(dist_tt_busy_i && (dist_tt_vl_i == pass_vl_q));

  // ---------------------------------------------------------------- stage A: frames
  km_ring_ent_t [NE-1:0]             ent;
  logic         [NE-1:0]             ent_vld;
  logic         [NE-1:0][    NE-1:0] same;
  logic         [NE-1:0]             primary;  // first entry of its frame
  logic         [NE-1:0][    NE-1:0] prim_of;  // one-hot primary entry of each entry
  logic         [NE-1:0][NUM_CH-1:0] in_row;  // channels holding the entry's frame
  logic         [NE-1:0]             unstarted;
  logic         [NE-1:0]             moved;
  logic         [NE-1:0]             primary_q;
  logic         [NE-1:0][    NE-1:0] prim_of_q;
  logic         [NE-1:0][NUM_CH-1:0] in_row_q;
  logic         [NE-1:0]             unstarted_q;
  logic         [NE-1:0]             moved_q;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < TT_RING; i++) begin
        ent[c*TT_RING+i] = rows_q[c].ent[1'(rows_q[c].rd+1'(i))];
        ent_vld[c*TT_RING+i] = 2'(i) < rows_q[c].cnt;
      end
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
      moved[e] = ent[e].moved && (ent[e].mv_ep == epoch_q);
    end
  end

  // ---------------------------------------------------------------- stage B: actions
  logic         [    NE-1:0]              to_rc;
  logic         [    NE-1:0]              set_mv;
  logic         [    NE-1:0][ NUM_CH-1:0] want_app;
  logic         [    NE-1:0][ NUM_CH-1:0] app_ok;
  logic         [    NE-1:0]              rm_silent;  // removal is not a flush
  km_chmask_t                             tt_mask;
  km_stl_act_e  [NUM_CH-1:0][TT_RING-1:0] act_d;
  km_ring_ent_t [NUM_CH-1:0][TT_RING-1:0] app_d;
  logic         [NUM_CH-1:0][        1:0] app_n_d;
  logic         [NUM_CH-1:0][        1:0] app_drop_d;
  logic         [NUM_CH-1:0][        1:0] kept_n;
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

  always_comb begin
    tt_mask = n_tt_q ? n_mask_q : '0;
    for (int e = 0; e < NE; e++) begin
      to_rc[e] = st_post_q && !moved_q[e] && unstarted_q[e] && n_rc_q;
      want_app[e] = (primary_q[e] && !moved_q[e] && unstarted_q[e] && n_tt_q) ?
          (n_mask_q & ~in_row_q[e]) : '0;
    end
    // keep, or remove what the new bank no longer sends (after the swap only)
    for (int c = 0; c < NUM_CH; c++) begin
      kept_n[c] = '0;
      for (int i = 0; i < TT_RING; i++) begin
        act_d[c][i] = SA_KEEP;
        if (st_post_q && to_rc[c*TT_RING+i]) act_d[c][i] = SA_DROP;
        else if (st_post_q && !tt_mask[c]) act_d[c][i] = SA_REL_CNT;  // refined below
        if ((2'(i) < rows_q[c].cnt) && (act_d[c][i] == SA_KEEP)) kept_n[c] = kept_n[c] + 1'b1;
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
            app_d[d][app_n_d[d][0]].moved = 1'b1;
            app_d[d][app_n_d[d][0]].mv_ep = epoch_q;
            app_n_d[d] = app_n_d[d] + 1'b1;
            app_ok[e][d] = 1'b1;
          end else begin
            app_drop_d[d] = app_drop_d[d] + 1'b1;
          end
        end
      end
    end
    // a copied frame is marked moved, after the swap too: a later settle of the same commit
    // (the pass after a pop-triggered one) must not copy it again; a removal is silent while
    // the frame is still sent on some channel
    for (int e = 0; e < NE; e++) begin
      logic [NUM_CH-1:0] sent_on;
      logic [NUM_CH-1:0] copied;
      sent_on = '0;
      copied  = '0;
      for (int f = 0; f < NE; f++) begin
        if (prim_of_q[e][f]) begin
          sent_on = (in_row_q[f] & tt_mask) | app_ok[f];
          copied  = app_ok[f];
        end
      end
      set_mv[e] = copied != '0;
      rm_silent[e] = moved_q[e] || (unstarted_q[e] && (sent_on != '0));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      wr_need_d[c] = (app_n_d[c] != '0) || (app_drop_d[c] != '0);
      for (int i = 0; i < TT_RING; i++) begin
        if ((act_d[c][i] == SA_REL_CNT) && rm_silent[c*TT_RING+i]) act_d[c][i] = SA_REL;
        if ((act_d[c][i] == SA_KEEP) && set_mv[c*TT_RING+i]) act_d[c][i] = SA_KEEP_MV;
        if ((2'(i) < rows_q[c].cnt) && (act_d[c][i] != SA_KEEP)) wr_need_d[c] = 1'b1;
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
        n_app = n_app + DELTA_W'(app_ok[e][c]);
        n_rc = n_rc + DELTA_W'(n_mask_q[c]);
        n_found = n_found + DELTA_W'(in_row_q[e][c]);
      end
      delta_d[e] = to_rc[e] ? (n_rc - n_found) : n_app;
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
      stl_vld_o[c] = !sent_q[c] &&
          ((st_state_q == ST_PROBE) || ((st_state_q == ST_WRITE) && wr_need_q[c]));
    end
  end

  // ---------------------------------------------------------------- sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_state_q <= ST_IDLE;
      st_vl_q <= '0;
      st_post_q <= 1'b0;
      st_pass_q <= 1'b0;
      st_nbank_q <= 1'b0;
      epoch_q <= 1'b0;
      armed_q <= 1'b0;
      pass_on_q <= 1'b0;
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
      primary_q <= '0;
      prim_of_q <= '0;
      in_row_q <= '0;
      unstarted_q <= '0;
      moved_q <= '0;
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
      if (host_all_bank_i.armed && !armed_q) epoch_q <= !epoch_q;
      if (host_all_bank_i.swap) pass_restart_q <= 1'b1;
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
          if (pass_restart_q) begin
            // a swap (re)starts the pass, after the hold
            pass_restart_q <= host_all_bank_i.swap;
            pass_on_q <= 1'b1;
            pass_holding_q <= 1'b1;
            pass_hold_q <= '0;
            pass_vl_q <= '0;
          end else if (pop_start != '0) begin
            st_state_q <= ST_VLRD;
            st_pass_q <= 1'b0;
            st_post_q <= !(|(pop_first & pop_pre));
            st_nbank_q <= (|(pop_first & pop_pre)) ? !host_all_bank_i.active :
                host_all_bank_i.active;
            for (int c = 0; c < NUM_CH; c++) begin
              if (pop_first[c]) st_vl_q <= ttpop_i[c].vl;
            end
          end else if (pass_start) begin
            st_state_q <= ST_VLRD;
            st_pass_q  <= 1'b1;
            st_post_q  <= 1'b1;
            st_nbank_q <= host_all_bank_i.active;
            st_vl_q    <= pass_vl_q;
          end
        end
        ST_VLRD: if (vl_rd_gnt_i) st_state_q <= ST_VLDAT;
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
          primary_q <= primary;
          prim_of_q <= prim_of;
          in_row_q <= in_row;
          unstarted_q <= unstarted;
          moved_q <= moved;
          st_state_q <= ST_ACT;
        end
        ST_ACT: begin
          act_q <= act_d;
          app_q <= app_d;
          app_n_q <= app_n_d;
          app_drop_q <= app_drop_d;
          wr_need_q <= wr_need_d;
          delta_q <= delta_d;
          add_pend_q <= add_d;
          rc_pend_q <= to_rc & primary_q;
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
            // pops of this VL that this settle answers
            for (int c = 0; c < NUM_CH; c++) begin
              if (ttpop_vld_i[c] && (ttpop_i[c].vl == st_vl_q) &&
                  (st_post_q ? pop_post[c] : pop_pre[c]))
                served_q[c] <= 1'b1;
            end
            if (st_pass_q && !pass_restart_q) begin
              if (pass_vl_q == km_vl_idx_t'(NUM_VL - 1)) pass_on_q <= 1'b0;
              else pass_vl_q <= pass_vl_q + 1'b1;
            end
          end
        end
        default: st_state_q <= ST_IDLE;
      endcase
    end
  end
endmodule
