// Receive rate mux, clk_core: forwards whole frames, one at a time, from the open adapters (the
// port rate's; during TRANSITION also the previous rate's) with their SFD pulses and rate tags.
module km_phy_rx_mux
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  km_rate_e                    rate_i,
    input  logic                        transition_i,  // TRANSITION after a swap is running
    input  logic      [NUM_ADAPTER-1:0] vld_i,
    output logic      [NUM_ADAPTER-1:0] hold_o,        // keep the word: a start waits its turn
    input  km_xgmii_t [NUM_ADAPTER-1:0] word_i,
    input  logic      [NUM_ADAPTER-1:0] sfd_tgl_i,     // synchronized to clk
    input  logic      [NUM_ADAPTER-1:0] dead_i,        // PHY clock stopped
    input  logic      [NUM_ADAPTER-1:0] wait_full_i,   // FIFO too full for a start to wait on
    output logic                        vld_o,
    output km_xgmii_t                   word_o,
    output km_rate_e                    rate_o,
    output logic                        sfd_o,
    output logic      [NUM_ADAPTER-1:0] open_o,        // adapters whose frames are taken
    output logic      [NUM_ADAPTER-1:0] drop_o         // a frame start dropped here
);

  // SFD pulses minus start words per adapter: a pulse may come before or after its start word
  localparam int PEND_W = 3;
  localparam int OWE_W = 2;
  localparam int DEBT_W = 3;

  typedef logic signed [PEND_W-1:0] pend_t;
  typedef logic [OWE_W-1:0] owe_t;

  // Frame watchdog: a forwarded frame that outlasts twice the longest frame at its rate (a stuck
  // rx_dv) is ended with an error, so the mux cannot hang.
  localparam int FRAME_BYTES = MAX_FRAME + PREAMBLE_BYTES;
  localparam int WDOG_MARGIN = 2;
  localparam int CORE_PERIOD_PS = 2000;
  localparam int BYTE_PS_10G = 800;
  localparam int BYTE_PS_1G = 8000;
  localparam int BYTE_PS_100M = 80000;
  localparam int WDOG_MAX = WDOG_MARGIN * FRAME_BYTES * BYTE_PS_100M / CORE_PERIOD_PS;
  localparam int WDOG_W = $clog2(WDOG_MAX + 1);

  function automatic logic [WDOG_W-1:0] wdog_cycles(int byte_ps);
    return WDOG_W'(WDOG_MARGIN * FRAME_BYTES * byte_ps / CORE_PERIOD_PS);
  endfunction

  // indexed by km_rate_e
  localparam logic [NUM_ADAPTER-1:0][WDOG_W-1:0] WDOG_LIMIT = {
    wdog_cycles(BYTE_PS_100M), wdog_cycles(BYTE_PS_1G), wdog_cycles(BYTE_PS_10G)
  };

  // closing word of a cut frame: /E/ on lane 0, /T/ on lane 1 (km_rx_mac flags phy_err)
  localparam km_xgmii_t ERROR_END_W = '{
      hold: 1'b0,
      c: 8'hFF,
      d: {{(LANES - 2) {XGMII_IDLE}}, XGMII_TERM, XGMII_ERROR}
  };
  // start word standing in for a frame dropped after its SFD pulse went out
  localparam km_xgmii_t START_W = '{
      hold: 1'b0,
      c: 8'h01,
      d: {ETH_SFD, {(LANES - 2) {ETH_PREAMBLE}}, XGMII_START}
  };

  logic      [NUM_ADAPTER-1:0] sfd_prev_q;
  logic      [NUM_ADAPTER-1:0] sfd_pulse;
  logic      [NUM_ADAPTER-1:0] start;
  logic      [NUM_ADAPTER-1:0] term;
  logic      [NUM_ADAPTER-1:0] open_q;
  logic      [NUM_ADAPTER-1:0] open_nxt;
  logic      [NUM_ADAPTER-1:0] want_open;
  pend_t     [NUM_ADAPTER-1:0] pend_q;
  pend_t     [NUM_ADAPTER-1:0] pend_nxt;
  pend_t     [NUM_ADAPTER-1:0] p_pulse;  // with this cycle's pulse
  pend_t     [NUM_ADAPTER-1:0] p_mid;  // with this cycle's start, before a stop
  logic      [NUM_ADAPTER-1:0] drop_open;
  logic      [NUM_ADAPTER-1:0] quiet;
  // late events of frames already settled: pulses to swallow, start words to drop
  owe_t      [NUM_ADAPTER-1:0] skip_pulse_q;
  owe_t      [NUM_ADAPTER-1:0] skip_pulse_nxt;
  owe_t      [NUM_ADAPTER-1:0] skip_start_q;
  owe_t      [NUM_ADAPTER-1:0] skip_start_nxt;
  // frames whose pulse went out but whose words were dropped: owed a start and an error end
  owe_t      [NUM_ADAPTER-1:0] synth_q;
  owe_t      [NUM_ADAPTER-1:0] synth_nxt;
  logic      [NUM_ADAPTER-1:0] gone_q;  // settled for a stopped clock
  logic      [NUM_ADAPTER-1:0] swallow;
  logic      [NUM_ADAPTER-1:0] skip_start_now;
  logic      [NUM_ADAPTER-1:0] pulse_cnt;
  logic      [NUM_ADAPTER-1:0] fwd_pulse;
  logic      [NUM_ADAPTER-1:0] cand;
  logic      [NUM_ADAPTER-1:0] taken;
  logic      [NUM_ADAPTER-1:0] start_cnt;
  logic      [NUM_ADAPTER-1:0] death;
  logic      [NUM_ADAPTER-1:0] synth_take;
  owe_t      [NUM_ADAPTER-1:0] synth_pulse_n;
  km_rate_e                    want;
  km_rate_e                    last_q;
  km_rate_e                    old_q;
  km_rate_e                    old_now;
  km_rate_e                    cur_q;
  km_rate_e                    cur_nxt;
  logic                        own_q;
  logic                        own_nxt;
  logic                        own_cut;
  logic                        own_take;
  logic                        syn_end_q;
  km_rate_e                    syn_adp_q;
  logic                        syn_start;
  km_rate_e                    syn_pick;
  logic                        free;
  logic                        pick_vld;
  km_rate_e                    pick;
  logic                        take_vld;
  km_rate_e                    take_adp;
  logic      [     WDOG_W-1:0] wdog_q;
  logic                        wdog_expired;
  logic      [     DEBT_W-1:0] debt_q;
  logic      [     DEBT_W-1:0] debt_sum;
  logic                        out_vld_nxt;
  km_xgmii_t                   out_word_nxt;
  km_rate_e                    out_rate_nxt;
  logic                        vld_q;
  km_xgmii_t                   word_q;
  km_rate_e                    rate_q;
  logic                        sfd_q;

  assign sfd_pulse = sfd_tgl_i ^ sfd_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_prev_q <= '0;
    end else begin
      sfd_prev_q <= sfd_tgl_i;
    end
  end

  // ---------------------------------------------------------------- open adapters
  // an illegal rate keeps the last one
  assign want = (rate_i inside {KM_RATE_10G, KM_RATE_1G, KM_RATE_100M}) ? rate_i : last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= KM_RATE_10G;
      old_q  <= KM_RATE_10G;
    end else if (want != last_q) begin
      last_q <= want;
      old_q  <= last_q;
    end
  end

  // the swap raises transition_i in the cycle the rate changes: take the old rate from last_q then
  assign old_now = (want != last_q) ? last_q : old_q;

  always_comb begin
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      want_open[a] = (km_rate_e'(a) == want) || (transition_i && km_rate_e'(a) == old_now);
    end
  end

  // ---------------------------------------------------------------- per-adapter events
  always_comb begin
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      start[a]          = vld_i[a] && km_phy_has_start(word_i[a].c, word_i[a].d);
      term[a]           = vld_i[a] && km_phy_has_term(word_i[a].c, word_i[a].d);
      swallow[a]        = sfd_pulse[a] && (skip_pulse_q[a] != '0);
      skip_start_now[a] = start[a] && (skip_start_q[a] != '0);
      pulse_cnt[a]      = sfd_pulse[a] && !swallow[a];
      fwd_pulse[a]      = pulse_cnt[a] && open_q[a];
      cand[a]           = start[a] && !skip_start_now[a] && open_q[a] && !dead_i[a];
    end
  end

  // ---------------------------------------------------------------- frame ownership
  assign wdog_expired = (wdog_q == WDOG_LIMIT[cur_q]);
  assign own_cut = own_q && (dead_i[cur_q] || wdog_expired);
  assign own_take = own_q && !own_cut && vld_i[cur_q];

  always_comb begin
    syn_start = 1'b0;
    syn_pick  = KM_RATE_10G;
    for (int a = NUM_ADAPTER - 1; a >= 0; a--) begin
      if (synth_q[a] != '0) begin
        syn_start = !own_q && !syn_end_q;
        syn_pick  = km_rate_e'(a);
      end
    end
  end

  assign free = !own_q && !syn_end_q && !syn_start;

  always_comb begin
    pick_vld = 1'b0;
    pick     = KM_RATE_10G;
    for (int a = NUM_ADAPTER - 1; a >= 0; a--) begin
      if (cand[a]) begin
        pick_vld = 1'b1;
        pick     = km_rate_e'(a);
      end
    end
  end

  assign take_vld = own_take || (free && pick_vld);
  assign take_adp = own_q ? cur_q : pick;

  always_comb begin
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      taken[a] = take_vld && (take_adp == km_rate_e'(a));
      synth_take[a] = syn_start && (syn_pick == km_rate_e'(a));
      hold_o[a] = cand[a] && !taken[a] && !wait_full_i[a] && !(own_q && cur_q == km_rate_e'(a));
      start_cnt[a] = start[a] && !hold_o[a] && !skip_start_now[a];
    end
  end

  // ---------------------------------------------------------------- pairing of pulses and starts
  // A start word dropped from an open adapter owes the MAC a frame if its pulse went out, else
  // its late pulse is swallowed. A stopped clock settles what is outstanding at once.
  always_comb begin
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      p_pulse[a]        = pend_q[a] + pend_t'({1'b0, pulse_cnt[a]});
      drop_open[a]      = start_cnt[a] && open_q[a] && !taken[a];
      p_mid[a]          = p_pulse[a] - pend_t'({1'b0, start_cnt[a]});
      skip_pulse_nxt[a] = skip_pulse_q[a] - owe_t'(swallow[a]);
      skip_start_nxt[a] = skip_start_q[a] - owe_t'(skip_start_now[a]);
      synth_nxt[a]      = synth_q[a] - owe_t'(synth_take[a]);
      synth_pulse_n[a]  = '0;
      if (drop_open[a]) begin
        if (p_pulse[a] > 0) begin
          synth_nxt[a] = synth_nxt[a] + 1'b1;
        end else begin
          skip_pulse_nxt[a] = skip_pulse_nxt[a] + 1'b1;
          p_mid[a] = p_mid[a] + pend_t'(1);
        end
      end
      death[a] = dead_i[a] && !gone_q[a] && (open_q[a] || (own_q && cur_q == km_rate_e'(a)));
      pend_nxt[a] = p_mid[a];
      if (death[a]) begin
        pend_nxt[a] = '0;
        if (p_mid[a] < 0) begin
          synth_pulse_n[a]  = owe_t'(-p_mid[a]);
          skip_pulse_nxt[a] = skip_pulse_nxt[a] + owe_t'(-p_mid[a]);
        end else if (p_mid[a] > 0) begin
          skip_start_nxt[a] = skip_start_nxt[a] + owe_t'(p_mid[a]);
          if (open_q[a]) begin
            synth_nxt[a] = synth_nxt[a] + owe_t'(p_mid[a]);
          end
        end
      end
    end
  end

  // the open set changes only while an adapter has nothing outstanding, so pulses and starts
  // keep their pairing
  always_comb begin
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      quiet[a] = (pend_nxt[a] == '0) && !hold_o[a] && !(own_nxt && cur_nxt == km_rate_e'(a));
      open_nxt[a] = quiet[a] ? want_open[a] : open_q[a];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= NUM_ADAPTER'(1) << int'(KM_RATE_10G);
      pend_q       <= '0;
      skip_pulse_q <= '0;
      skip_start_q <= '0;
      synth_q      <= '0;
      gone_q       <= '0;
    end else begin
      open_q       <= open_nxt;
      pend_q       <= pend_nxt;
      skip_pulse_q <= skip_pulse_nxt;
      skip_start_q <= skip_start_nxt;
      synth_q      <= synth_nxt;
      gone_q       <= dead_i & (gone_q | death);
    end
  end

  // ---------------------------------------------------------------- output word
  always_comb begin
    own_nxt      = own_q;
    cur_nxt      = cur_q;
    out_vld_nxt  = 1'b1;
    out_word_nxt = word_i[take_adp];
    out_rate_nxt = take_adp;
    if (own_cut) begin
      own_nxt      = 1'b0;
      out_word_nxt = ERROR_END_W;
      out_rate_nxt = cur_q;
    end else if (own_take) begin
      own_nxt = !(term[cur_q] && !start[cur_q]);
    end else if (own_q) begin
      out_vld_nxt = 1'b0;
    end else if (syn_end_q) begin
      out_word_nxt = ERROR_END_W;
      out_rate_nxt = syn_adp_q;
    end else if (syn_start) begin
      out_word_nxt = START_W;
      out_rate_nxt = syn_pick;
    end else if (pick_vld) begin
      own_nxt = !(term[pick] && !start[pick]);
      cur_nxt = pick;
    end else begin
      out_vld_nxt = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q     <= 1'b0;
      cur_q     <= KM_RATE_10G;
      syn_end_q <= 1'b0;
      syn_adp_q <= KM_RATE_10G;
    end else begin
      own_q     <= own_nxt;
      cur_q     <= cur_nxt;
      syn_end_q <= syn_start;
      if (syn_start) begin
        syn_adp_q <= syn_pick;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdog_q <= '0;
    end else if (!own_nxt || (take_vld && start[take_adp])) begin
      wdog_q <= '0;
    end else if (!wdog_expired) begin
      wdog_q <= wdog_q + 1'b1;
    end
  end

  // SFD pulses go out as they come; same-cycle pulses queue one cycle each
  always_comb begin
    debt_sum = debt_q;
    for (int a = 0; a < NUM_ADAPTER; a++) begin
      debt_sum = debt_sum + DEBT_W'(fwd_pulse[a]) + DEBT_W'(synth_pulse_n[a]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q <= '0;
      sfd_q  <= 1'b0;
    end else begin
      debt_q <= (debt_sum != '0) ? debt_sum - 1'b1 : debt_sum;
      sfd_q  <= (debt_sum != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q  <= 1'b0;
      rate_q <= KM_RATE_10G;
    end else begin
      vld_q <= out_vld_nxt;
      if (out_vld_nxt) begin
        rate_q <= out_rate_nxt;
      end
    end
  end

  // datapath: qualified by vld_q
  always_ff @(posedge clk) begin
    if (out_vld_nxt) begin
      word_q <= out_word_nxt;
    end
  end

  // a start word consumed and not forwarded: a closed adapter's, or one that could not wait
  logic [NUM_ADAPTER-1:0] drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else begin
      drop_q <= start_cnt & ~taken;
    end
  end

  assign open_o = open_q;
  assign drop_o = drop_q;
  assign vld_o  = vld_q;
  assign word_o = word_q;
  assign rate_o = rate_q;
  assign sfd_o  = sfd_q;

endmodule
