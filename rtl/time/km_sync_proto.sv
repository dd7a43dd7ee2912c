// Synchronization protocol: SM startup (coldstart, CS/CA with CSO and CAO), SM/SC integration,
// selection and correction, the rate loop, clique detection, status and the state interrupt.
module km_sync_proto
  import km_pkg::*;
  import km_sync_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  km_regs_t               regs_i,
    input  logic            [31:0] win_i,          // clamped integration window
    input  logic            [31:0] win_max_i,      // its bound
    input  km_time_t               time_i,
    input  logic                   eval_vld_i,
    input  sync_eval_t             eval_i,
    output km_tctl_t               tctl_o,
    output logic                   tx_in_req_o,    // send IN PCFs for this integration cycle
    output sync_tx_req_e           tx_uns_req_o,   // unscheduled CS or CA
    output km_sync_status_t        status_o,
    output logic                   state_change_o
);

  localparam int CORR_FRAC_W = 16;
  localparam int STABLE_CYCLES = 4;  // in-schedule cycle ends from SYNC to STABLE
  localparam int GOOD_W = $clog2(STABLE_CYCLES + 1);
  localparam int SKIP_CYCLES = 2;  // ic pulses after an origin before clique detection judges
  localparam int SKIP_W = $clog2(SKIP_CYCLES + 1);

  // ---------------------------------------------------------------- events
  logic           restart;  // disabled or role changed: back to the role's first state
  logic           rx_cs;
  logic           rx_ca;
  logic           in_sync;
  logic           timer_due;
  logic           judge;  // a cycle end that clique detection judges
  logic           clique_async;
  logic           clique_sync;

  km_sync_state_e state_q;
  km_sync_state_e state_nxt;
  km_sync_state_e state_init;
  km_role_e       role_q;
  logic           en_q;

  always_comb begin
    unique case (regs_i.role)
      KM_ROLE_SM: state_init = KM_SS_LISTEN;
      KM_ROLE_SC: state_init = KM_SS_INTEGRATE;
      default:    state_init = KM_SS_FREE;
    endcase
  end

  assign restart = !regs_i.en || (regs_i.role != role_q) || !en_q;
  assign rx_cs   = eval_vld_i && (eval_i.pcf.pcf_type == PCF_CS);
  assign rx_ca   = eval_vld_i && (eval_i.pcf.pcf_type == PCF_CA);
  assign in_sync = (state_q == KM_SS_SYNC) || (state_q == KM_SS_STABLE);

  // ---------------------------------------------------------------- integration window
  logic integrating;
  logic integ_busy;
  logic integ_done;
  logic integ_open;
  logic full_win_q;  // after a clique restart the next window is the bound
  logic integ_org_vld;
  logic [31:0] integ_org_ic;
  km_ns_t integ_org_start;

  assign integrating = !restart && ((state_q == KM_SS_INTEGRATE) || (state_q == KM_SS_LISTEN)
      || (state_q == KM_SS_CS_WAIT) || (state_q == KM_SS_CA_WAIT));

  km_sync_integ u_integ (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_i        (time_i),
      .ic_dur_i      (regs_i.ic_dur),
      .expected_pit_i(regs_i.expected_pit),
      .win_i         (win_i),
      .win_max_i     (win_max_i),
      .full_i        (full_win_q),
      .open_ok_i     (integrating),
      .restart_i     (restart),
      .eval_vld_i    (eval_vld_i),
      .eval_i        (eval_i),
      .busy_o        (integ_busy),
      .done_o        (integ_done),
      .open_o        (integ_open),
      .org_vld_o     (integ_org_vld),
      .org_ic_o      (integ_org_ic),
      .org_start_o   (integ_org_start)
  );

  // ---------------------------------------------------------------- selection and correction
  logic               sel_corr_vld;
  logic signed [31:0] sel_corr_ns;
  logic        [31:0] sel_corr_memb;
  logic               cycle_end_vld;
  logic        [ 5:0] sync_count;
  logic        [ 5:0] async_count;

  km_sync_select u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_i         (time_i),
      .expected_pit_i (regs_i.expected_pit),
      .precision_i    (regs_i.precision),
      .memb_ignore_i  (regs_i.memb_ignore),
      .active_i       (in_sync && !restart),
      .eval_vld_i     (eval_vld_i),
      .eval_i         (eval_i),
      .corr_vld_o     (sel_corr_vld),
      .corr_ns_o      (sel_corr_ns),
      .corr_memb_o    (sel_corr_memb),
      .cycle_end_vld_o(cycle_end_vld),
      .sync_count_o   (sync_count),
      .async_count_o  (async_count)
  );

  // clique detection at each judged cycle end; a zero async threshold switches that test off
  assign clique_async = judge && (regs_i.async_threshold != '0)
      && (async_count >= regs_i.async_threshold);
  assign clique_sync = judge && (sync_count < regs_i.sync_threshold);

  // ---------------------------------------------------------------- protocol timer
  // One deadline at a time (listen, CSO, CA wait, CAO): base + offset, 64-bit add in halves;
  // the compare is valid from the cycle after the new deadline is visible.
  typedef enum logic [2:0] {
    TMR_NONE,
    TMR_NOW_COLDSTART,  // listen: now + coldstart_timeout
    TMR_NOW_CS_SENT,    // own CS: now + lead + max_tx_delay + cs_offset until its echo
    TMR_PERM_CSO,       // earliest CS: permanence point + cs_offset
    TMR_NOW_CA_SENT,    // CA sent: now + listen_timeout for an echo
    TMR_PERM_CAO        // first CA: permanence point + ca_offset (the cycle origin)
  } tmr_load_e;

  tmr_load_e        tmr_load;
  logic      [31:0] cs_sent_off_q;  // lead + max_tx_delay + cs_offset
  logic      [31:0] lead_tx_q;
  logic             tmr_s1_q;
  logic             tmr_s2_q;
  logic             tmr_s3_q;
  km_ns_t           tmr_base_q;
  logic      [31:0] tmr_off_q;
  logic      [31:0] tmr_lo_q;
  logic             tmr_carry_q;
  km_ns_t           tmr_end_q;
  logic             tmr_vld_q;
  logic             tmr_ge_q;
  logic             cs_seen_q;
  logic             ca_seen_q;

  assign timer_due = tmr_vld_q && tmr_ge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_tx_q     <= '0;
      cs_sent_off_q <= '0;
      tmr_s1_q      <= 1'b0;
      tmr_s2_q      <= 1'b0;
      tmr_s3_q      <= 1'b0;
      tmr_base_q    <= '0;
      tmr_off_q     <= '0;
      tmr_lo_q      <= '0;
      tmr_carry_q   <= 1'b0;
      tmr_end_q     <= '0;
      tmr_vld_q     <= 1'b0;
      tmr_ge_q      <= 1'b0;
    end else begin
      // registers are static between host writes: precompute the sum
      lead_tx_q     <= 32'(regs_i.lead) + regs_i.max_tx_delay;
      cs_sent_off_q <= lead_tx_q + regs_i.cs_offset;
      tmr_s1_q      <= tmr_load != TMR_NONE;
      tmr_s2_q      <= tmr_s1_q;
      tmr_s3_q      <= tmr_s2_q;
      unique case (tmr_load)
        TMR_NOW_COLDSTART: begin
          tmr_base_q <= time_i.ns;
          tmr_off_q  <= regs_i.coldstart_timeout;
        end
        TMR_NOW_CS_SENT: begin
          tmr_base_q <= time_i.ns;
          tmr_off_q  <= cs_sent_off_q;
        end
        TMR_PERM_CSO: begin
          tmr_base_q <= eval_i.pcf.perm_ns;
          tmr_off_q  <= regs_i.cs_offset;
        end
        TMR_NOW_CA_SENT: begin
          tmr_base_q <= time_i.ns;
          tmr_off_q  <= regs_i.listen_timeout;
        end
        TMR_PERM_CAO: begin
          tmr_base_q <= eval_i.pcf.perm_ns;
          tmr_off_q  <= regs_i.ca_offset;
        end
        default: ;
      endcase
      if (tmr_s1_q) {tmr_carry_q, tmr_lo_q} <= 33'(tmr_base_q[31:0]) + 33'(tmr_off_q);
      if (tmr_s2_q) tmr_end_q <= {tmr_base_q[63:32] + 32'(tmr_carry_q), tmr_lo_q};
      tmr_ge_q <= km_time_ge(time_i.ns, tmr_end_q);
      // a newer load in flight keeps the timer invalid until its own deadline is visible
      if (restart || tmr_load != TMR_NONE || state_nxt != state_q) tmr_vld_q <= 1'b0;
      else if (tmr_s3_q && !tmr_s2_q && !tmr_s1_q) tmr_vld_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- state machine
  logic              integrate;
  logic              ca_start;  // CAO over after a CA: cycle 0 starts at its deadline
  logic              cs_req;
  logic              ca_req;
  logic [GOOD_W-1:0] good_cycles_q;
  logic              to_stable;

  assign to_stable = (state_q == KM_SS_SYNC) && judge && !clique_async && !clique_sync
      && (good_cycles_q == GOOD_W'(STABLE_CYCLES - 1));

  always_comb begin
    state_nxt = state_q;
    tmr_load  = TMR_NONE;
    integrate = 1'b0;
    ca_start  = 1'b0;
    cs_req    = 1'b0;
    ca_req    = 1'b0;
    if (restart) begin
      state_nxt = state_init;
      if (regs_i.role == KM_ROLE_SM) tmr_load = TMR_NOW_COLDSTART;
    end else begin
      unique case (state_q)
        KM_SS_INTEGRATE: begin
          if (integ_done) integrate = 1'b1;
        end
        // an open integration window takes precedence: CS, CA and timeouts wait on it
        KM_SS_LISTEN: begin
          if (integ_done) begin
            integrate = 1'b1;
          end else if (integ_busy) begin
            state_nxt = state_q;
          end else if (rx_cs) begin
            // a foreign CS: answer with CA at CSO after it, with the sender
            state_nxt = KM_SS_CS_WAIT;
            tmr_load  = TMR_PERM_CSO;
          end else if (rx_ca) begin
            tmr_load = TMR_NOW_COLDSTART;  // not silence
          end else if (timer_due) begin
            state_nxt = KM_SS_CS_WAIT;
            tmr_load  = TMR_NOW_CS_SENT;
            cs_req    = 1'b1;
          end
        end
        KM_SS_CS_WAIT: begin
          if (integ_done) begin
            integrate = 1'b1;
          end else if (integ_busy) begin
            state_nxt = state_q;
          end else if (rx_cs && !cs_seen_q) begin
            tmr_load = TMR_PERM_CSO;  // the earliest CS, own echo or foreign [S9]
          end else if (timer_due) begin
            state_nxt = KM_SS_CA_WAIT;
            tmr_load  = TMR_NOW_CA_SENT;
            ca_req    = 1'b1;
          end
        end
        KM_SS_CA_WAIT: begin
          if (integ_done) begin
            integrate = 1'b1;
          end else if (integ_busy) begin
            state_nxt = state_q;
          end else if (rx_ca && !ca_seen_q) begin
            tmr_load = TMR_PERM_CAO;
          end else if (timer_due && ca_seen_q) begin
            ca_start = 1'b1;
          end else if (timer_due) begin
            state_nxt = KM_SS_LISTEN;  // no CA echo: start over
            tmr_load  = TMR_NOW_COLDSTART;
          end
        end
        KM_SS_SYNC, KM_SS_STABLE: begin
          if (clique_async || (clique_sync && (state_q == KM_SS_SYNC))) begin
            state_nxt = state_init;
            if (regs_i.role == KM_ROLE_SM) tmr_load = TMR_NOW_COLDSTART;
          end else if (clique_sync) begin
            state_nxt = KM_SS_SYNC;  // STABLE rides over one cycle below threshold
          end else if (to_stable) begin
            state_nxt = KM_SS_STABLE;
          end
        end
        default: ;
      endcase
      if (integrate || ca_start) state_nxt = KM_SS_SYNC;
    end
  end

  // ---------------------------------------------------------------- state, counters, requests
  logic                      state_change_q;
  logic                      clear_q;
  logic         [SKIP_W-1:0] skip_q;
  logic                      judge_pend_q;
  logic         [      15:0] clique_events_q;
  logic         [      15:0] integrations_q;
  logic                      org_ca_q;
  sync_tx_req_e              uns_req_q;
  logic                      in_req_q;
  logic                      org_vld;

  // judge the cycle end that a pulse opens if two pulses (origin, integrated cycle) have passed
  assign judge = cycle_end_vld && judge_pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= KM_SS_FREE;
      role_q          <= KM_ROLE_FREE;
      en_q            <= 1'b0;
      state_change_q  <= 1'b0;
      clear_q         <= 1'b0;
      cs_seen_q       <= 1'b0;
      ca_seen_q       <= 1'b0;
      good_cycles_q   <= '0;
      skip_q          <= '0;
      judge_pend_q    <= 1'b0;
      clique_events_q <= '0;
      integrations_q  <= '0;
      full_win_q      <= 1'b0;
      uns_req_q       <= SYNC_TX_NONE;
      in_req_q        <= 1'b0;
    end else begin
      state_q        <= state_nxt;
      state_change_q <= state_nxt != state_q;
      role_q         <= regs_i.role;
      en_q           <= regs_i.en;
      // leaving SYNC or STABLE for startup or integration: cycles invalid
      clear_q        <= in_sync && (state_nxt != KM_SS_SYNC) && (state_nxt != KM_SS_STABLE);
      if (tmr_load == TMR_PERM_CSO) cs_seen_q <= 1'b1;
      else if (state_nxt != KM_SS_CS_WAIT) cs_seen_q <= 1'b0;
      if (tmr_load == TMR_PERM_CAO) ca_seen_q <= 1'b1;
      else if (state_nxt != KM_SS_CA_WAIT) ca_seen_q <= 1'b0;
      if (state_nxt != KM_SS_SYNC && state_nxt != KM_SS_STABLE) good_cycles_q <= '0;
      else if (state_nxt == KM_SS_SYNC && state_q == KM_SS_STABLE) good_cycles_q <= '0;
      else if (judge && !clique_sync && good_cycles_q != GOOD_W'(STABLE_CYCLES)) begin
        good_cycles_q <= good_cycles_q + 1'b1;
      end
      if (org_vld) skip_q <= '0;
      else if (time_i.ic_pulse && skip_q != SKIP_W'(SKIP_CYCLES)) skip_q <= skip_q + 1'b1;
      if (time_i.ic_pulse) judge_pend_q <= in_sync && !restart && (skip_q == SKIP_W'(SKIP_CYCLES));
      else if (cycle_end_vld) judge_pend_q <= 1'b0;
      if (!restart && (clique_async || clique_sync)) clique_events_q <= clique_events_q + 1'b1;
      if (integrate || ca_start) integrations_q <= integrations_q + 1'b1;
      if (restart || integrate || ca_start) full_win_q <= 1'b0;
      else if (in_sync && clique_async)
        full_win_q <= 1'b1;  // another timeline seen: look at a whole cycle
      uns_req_q <= cs_req ? SYNC_TX_CS : (ca_req ? SYNC_TX_CA : SYNC_TX_NONE);
      // SM sends IN on every integration cycle once synchronized
      in_req_q  <= in_sync && !restart && (regs_i.role == KM_ROLE_SM) && time_i.ic_pulse;
    end
  end

  // registered so that the interrupt source is a clean one-cycle pulse, low in reset
  assign state_change_o = state_change_q;
  assign tx_uns_req_o   = uns_req_q;
  assign tx_in_req_o    = in_req_q;

  // ---------------------------------------------------------------- origin [S6]
  // integrate: from km_sync_integ; CA start: ic 0 at the CAO deadline
  logic   org_ca_vld_q;
  km_ns_t org_ca_start_q;

  assign org_vld = integ_org_vld || org_ca_vld_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      org_ca_q       <= 1'b0;
      org_ca_vld_q   <= 1'b0;
      org_ca_start_q <= '0;
    end else begin
      org_ca_q     <= ca_start;
      org_ca_vld_q <= org_ca_q && !restart;
      if (org_ca_q) org_ca_start_q <= tmr_end_q;
    end
  end

  // ---------------------------------------------------------------- correction and rate
  logic               corr_vld_q;
  logic signed [31:0] corr_ns_q;
  logic               rate_vld;
  logic signed [23:0] rate_adj;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_vld_q <= 1'b0;
      corr_ns_q  <= '0;
    end else begin
      // overwrites the time base's sync pending term [S3]
      corr_vld_q <= sel_corr_vld && in_sync && !restart;
      if (sel_corr_vld) corr_ns_q <= sel_corr_ns;
    end
  end

  km_sync_rate u_rate (
      .clk       (clk),
      .rst_n     (rst_n),
      .kp_shift_i(regs_i.pi_kp_shift),
      .ki_shift_i(regs_i.pi_ki_shift),
      .clear_i   (restart),
      .corr_vld_i(corr_vld_q),
      .corr_ns_i (corr_ns_q),
      .rate_vld_o(rate_vld),
      .rate_adj_o(rate_adj)
  );

  always_comb begin
    tctl_o              = '0;
    tctl_o.rate_vld     = rate_vld;
    tctl_o.rate_adj     = rate_adj;
    tctl_o.corr_vld     = corr_vld_q;
    tctl_o.corr         = 40'(corr_ns_q) <<< CORR_FRAC_W;
    tctl_o.origin_vld   = org_vld;
    tctl_o.origin_ic    = integ_org_vld ? integ_org_ic : '0;
    tctl_o.origin_start = integ_org_vld ? integ_org_start : org_ca_start_q;
    tctl_o.origin_clear = clear_q;
    tctl_o.sync_ok      = in_sync;
  end

  // ---------------------------------------------------------------- status
  logic        [31:0] membership_q;
  logic signed [31:0] last_corr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      membership_q <= '0;
      last_corr_q  <= '0;
    end else if (sel_corr_vld && in_sync) begin
      membership_q <= sel_corr_memb;
      last_corr_q  <= sel_corr_ns;
    end
  end

  assign status_o = '{
          state: state_q,
          membership: membership_q,
          last_corr: last_corr_q,
          clique_events: clique_events_q,
          integrations: integrations_q,
          cfg_err: '0
      };

  // fields of the broadcast structs not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, time_i, eval_i.position};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
