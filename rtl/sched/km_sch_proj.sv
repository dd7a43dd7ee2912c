// Guards and line projection of km_tt_sched [T2]: earliest dispatch per guard kind, projected
// start and end of every candidate frame, fit against the guards and a pending commit boundary,
// and the launch time and line wait of a PCF at the held head.
module km_sch_proj
  import km_pkg::*;
  import km_sch_pkg::*;
#(
    parameter int HELD_N = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  km_rate_e                          rate_i,
    input  km_rate_e                          held_rate_i,     // the held head's own rate
    input  tcmp_t                             now_i,
    input  logic      [   NUM_RATE-1:0][15:0] path_lat_i,
    input  logic      [FIFO_FILL_W-1:0]       fill_i,
    input  km_qhead_t [  NUM_LOWER-1:0]       qhead_i,
    // held list head and summaries, the pending pop, the walk's next entry
    input  logic                              held_vld_i,
    input  logic                              held_pcf_i,
    input  tcmp_t                             held_t_i,
    input  km_len_t                           held_len_i,
    input  guard_t                            held_res_i,
    input  guard_t                            held_pre_i,
    input  guard_t                            held_all_i,
    input  logic      [       HELD_N:0]       held_pcf_vld_i,  // held PCFs and the next IN
    input  tcmp_t     [       HELD_N:0]       held_pcf_t_i,
    input  logic                              pend_vld_i,
    input  tcmp_t                             pend_t_i,
    input  guard_t                            pend_res_i,      // its free-by times
    input  guard_t                            pend_pre_i,
    input  logic                              ent_vld_i,
    input  tcmp_t                             ent_t_i,
    input  guard_t                            ent_res_i,       // kept between entries
    input  guard_t                            ent_pre_i,
    input  logic      [  NUM_LOWER-1:0]       restart_i,       // aborted before [T8]
    input  guard_t                            commit_i,        // armed commit boundary
    // frame starts and aborts move line_free
    input  logic                              held_start_i,
    input  logic                              lower_start_i,
    input  logic      [    LOWER_W-1:0]       pick_i,
    input  logic                              abort_i,
    input  tcmp_t                             abort_free_t_i,
    output tcmp_t                             line_now_o,
    output tcmp_t                             proj_start_o,
    output guard_t                            guard_res_o,
    output guard_t                            guard_pre_o,
    output guard_t                            guard_all_o,
    output logic                              rate_chg_o,
    output logic      [  NUM_LOWER-1:0]       stable_o,
    output tcmp_t     [  NUM_LOWER-1:0]       end_o,
    output tcmp_t     [  NUM_LOWER-1:0]       end_pad_o,       // with the lane pad
    output tcmp_t     [  NUM_LOWER-1:0]       cut_end_o,       // cut in time by then
    output logic      [  NUM_LOWER-1:0]       fit_o,
    output logic      [  NUM_LOWER-1:0]       commit_fit_o,
    output logic      [  NUM_LOWER-1:0]       preempt_fit_o,
    // held head
    output logic                              held_blocked_o,  // earlier TT not yet held
    output logic                              held_due_o,
    output logic                              held_nofit_o,    // no minimum frame fits
    output tcmp_t                             pcf_launch_o,    // max(dispatch, line free)
    output logic      [ PCF_WAIT_W-1:0]       pcf_wait_o       // launch - dispatch
);

  localparam int STAB_W = 3;
  // Decision to first word at the MAC (buffer read) plus the age of the projected line time.
  localparam int SCHED_LAT_NS = 48;
  // Held frames start this close to dispatch: one word for the fill sampling plus 40 ns for the
  // pipes and a settle wait, so the frame is still in the PHY before its launch.
  localparam logic [NUM_RATE-1:0][LAT_W-1:0] HELD_MARGIN_NS = {
    LAT_W'(680), LAT_W'(104), LAT_W'(47)  // 100M, 1G, 10G
  };
  // From a lower frame's decision until its abort trigger can act: read command, first beat at
  // the MAC and the trigger pipe.
  localparam int CUT_START_NS = 32;
  // Line time of a minimum frame: 8 + 60 + 4 + 12 bytes, rounded up as km_sch_dur does.
  localparam logic [NUM_RATE-1:0][LAT_W-1:0] MIN_DUR_NS = {LAT_W'(6720), LAT_W'(672), LAT_W'(68)};

  // The port rate comes late (bank select, fanned out to every channel), so a per-rate constant
  // is added for every rate and the sum picked after the carry chains. AND-OR, not a mux:
  // synthesis folds a mux of sums with a shared operand back into one adder.
  function automatic tcmp_t rate_pick(tcmp_t [NUM_RATE-1:0] sum, km_rate_e rate);
    tcmp_t picked;
    picked = '0;
    for (int r = 0; r < NUM_RATE; r++) begin
      picked = picked | (sum[r] & {TCMP_W{rate == km_rate_e'(r)}});
    end
    return picked;
  endfunction

  // ---------------------------------------------------------------- guards
  // Earliest free-by time per guard kind (any: earliest dispatch) over the held list, the
  // pending pop and the walk's entry, as two registered minimum steps.
  guard_t gres_s1_q;
  guard_t gpre_s1_q;
  guard_t gall_s1_q;
  guard_t gres_q;
  guard_t gpre_q;
  guard_t gall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gres_s1_q <= '0;
      gpre_s1_q <= '0;
      gall_s1_q <= '0;
      gres_q    <= '0;
      gpre_q    <= '0;
      gall_q    <= '0;
    end else begin
      gres_s1_q <= guard_min(held_res_i, '{pend_vld_i && pend_res_i.vld, pend_res_i.t});
      gpre_s1_q <= guard_min(held_pre_i, '{pend_vld_i && pend_pre_i.vld, pend_pre_i.t});
      gall_s1_q <= guard_min(held_all_i, '{pend_vld_i, pend_t_i});
      gres_q    <= guard_min(gres_s1_q, ent_res_i);
      gpre_q    <= guard_min(gpre_s1_q, ent_pre_i);
      gall_q    <= guard_min(gall_s1_q, '{ent_vld_i, ent_t_i});
    end
  end

  // A PCF is not guarded, so a lower frame may push it late, and it may then push a later TT
  // frame late. Each guard therefore comes forward by the line time (with the lane pad of the
  // frame after it) of every held PCF before it, and of the next IN not yet handed over: count
  // them here, subtract in the fit compare.
  localparam int PCF_N = HELD_N + 1;
  localparam int PCF_CNT_W = $clog2(PCF_N + 1);

  guard_t                 gres_d_q;
  guard_t                 gpre_d_q;
  guard_t                 gall_d_q;
  logic   [PCF_CNT_W-1:0] nres_q;
  logic   [PCF_CNT_W-1:0] npre_q;
  logic   [PCF_CNT_W-1:0] nall_q;
  tcmp_t                  res_adj_t;  // the guards brought forward, at the port rate
  tcmp_t                  pre_adj_t;
  tcmp_t                  all_adj_t;
  guard_t                 gres_adj_q;
  guard_t                 gpre_adj_q;
  guard_t                 gall_adj_q;

  // PCFs strictly before t: on equal times TT goes first [T4]
  function automatic logic [PCF_CNT_W-1:0] pcf_before(tcmp_t t, logic [PCF_N-1:0] vld,
                                                      tcmp_t [PCF_N-1:0] pcf_t);
    logic [PCF_CNT_W-1:0] n;
    n = '0;
    for (int i = 0; i < PCF_N; i++) begin
      n = n + PCF_CNT_W'(vld[i] && !t_ge(pcf_t[i], t));
    end
    return n;
  endfunction

  // n x (PCF line time + lane pad) per rate, a constant table
  typedef logic [PCF_N:0][NUM_RATE-1:0][LAT_W-1:0] span_table_t;

  function automatic span_table_t span_table();
    span_table_t table_v;
    for (int n = 0; n <= PCF_N; n++) begin
      for (int r = 0; r < NUM_RATE; r++) begin
        table_v[n][r] = LAT_W'(n * (int'(MIN_DUR_NS[r]) + int'(LANE_PAD_NS[r])));
      end
    end
    return table_v;
  endfunction

  localparam span_table_t PCF_SPAN_NS = span_table();

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gres_d_q   <= '0;
      gpre_d_q   <= '0;
      gall_d_q   <= '0;
      nres_q     <= '0;
      npre_q     <= '0;
      nall_q     <= '0;
      gres_adj_q <= '0;
      gpre_adj_q <= '0;
      gall_adj_q <= '0;
    end else begin
      gres_d_q   <= gres_q;
      gpre_d_q   <= gpre_q;
      gall_d_q   <= gall_q;
      nres_q     <= pcf_before(gres_q.t, held_pcf_vld_i, held_pcf_t_i);
      npre_q     <= pcf_before(gpre_q.t, held_pcf_vld_i, held_pcf_t_i);
      nall_q     <= pcf_before(gall_q.t, held_pcf_vld_i, held_pcf_t_i);
      gres_adj_q <= '{gres_d_q.vld, res_adj_t};
      gpre_adj_q <= '{gpre_d_q.vld, pre_adj_t};
      gall_adj_q <= '{gall_d_q.vld, all_adj_t};
    end
  end

  tcmp_t [NUM_RATE-1:0] res_adj_rate;
  tcmp_t [NUM_RATE-1:0] pre_adj_rate;
  tcmp_t [NUM_RATE-1:0] all_adj_rate;

  for (genvar r = 0; r < NUM_RATE; r++) begin : g_adj_rate
    assign res_adj_rate[r] = gres_d_q.t - tcmp_t'(PCF_SPAN_NS[nres_q][r]);
    assign pre_adj_rate[r] = gpre_d_q.t - tcmp_t'(PCF_SPAN_NS[npre_q][r]);
    assign all_adj_rate[r] = gall_d_q.t - tcmp_t'(PCF_SPAN_NS[nall_q][r]);
  end

  assign res_adj_t   = rate_pick(res_adj_rate, rate_i);
  assign pre_adj_t   = rate_pick(pre_adj_rate, rate_i);
  assign all_adj_t   = rate_pick(all_adj_rate, rate_i);

  // adjusted guards for the preemption trigger and the checker, one cycle after the fits
  assign guard_res_o = gres_adj_q;
  assign guard_pre_o = gpre_adj_q;
  assign guard_all_o = gall_adj_q;

  // ---------------------------------------------------------------- line now and line free
  // line_now: when a frame decided now would start on the line, after the PHY FIFO fill,
  // the path latency and our own latency. Word time in 1/16 ns: 6.4 -> 103 (rounded up),
  // 64 -> 1024, 640 -> 10240.
  logic  [LAT_W-1:0] fill_q16_q;
  logic  [LAT_W-1:0] lat_q;
  tcmp_t             line_now_q;
  tcmp_t             line_free_q;
  logic              line_free_vld_q;  // a frame's end not yet passed by now
  tcmp_t             line_free_pad_q;  // line_free + lane pad: a held frame after it on lane 0
  logic              line_free_pad_vld_q;  // line_free_vld beside it, one cycle later
  tcmp_t             proj_start_q;
  logic  [LAT_W-1:0] fill_w;
  tcmp_t             held_end_q;
  tcmp_t             pcf_end_q;
  tcmp_t             held_end_sel;

  assign held_end_sel = held_pcf_i ? pcf_end_q : held_end_q;

  tcmp_t [NUM_RATE-1:0] line_free_pad_rate;

  for (genvar r = 0; r < NUM_RATE; r++) begin : g_line_free_pad
    assign line_free_pad_rate[r] = line_free_q + tcmp_t'(LANE_PAD_NS[r]);
  end

  assign fill_w = LAT_W'(fill_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q16_q   <= '0;
      lat_q        <= '0;
      line_now_q   <= '0;
      proj_start_q <= '0;
    end else begin
      case (rate_i)
        KM_RATE_1G: fill_q16_q <= fill_w << 10;
        KM_RATE_100M: fill_q16_q <= (fill_w << 13) + (fill_w << 11);
        default:
        fill_q16_q <= (fill_w << 6) + (fill_w << 5) + (fill_w << 2) + (fill_w << 1) + fill_w;
      endcase
      lat_q <= ((fill_q16_q + LAT_W'(15)) >> 4) + LAT_W'(path_lat_i[rate_i]) +
               (LANE_PAD_NS[rate_i] + LAT_W'(SCHED_LAT_NS));
      line_now_q <= now_i + tcmp_t'(lat_q);
      proj_start_q <= (line_free_vld_q && t_ge(line_free_q, line_now_q)) ? line_free_q : line_now_q;
    end
  end

  // A started frame moves line_free to its end, an aborted one to the end of its abort tail.
  // Only starts and aborts set it: line_now is no bound on it, as the fill term saw-tooths with
  // the word rounding and leaves out what the MAC has not yet taken (the IFG among it). Once
  // now has passed it, line_now (now + pad + 48 ns and more) is later than line_free + pad,
  // so it is dropped before it ages past the wrap-safe range.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_free_q         <= '0;
      line_free_vld_q     <= 1'b0;
      line_free_pad_q     <= '0;
      line_free_pad_vld_q <= 1'b0;
    end else begin
      if (held_start_i) begin
        line_free_q     <= held_end_sel;
        line_free_vld_q <= 1'b1;
      end else if (lower_start_i) begin
        line_free_q     <= end_o[pick_i];
        line_free_vld_q <= 1'b1;
      end else if (abort_i) begin
        line_free_q     <= abort_free_t_i;
        line_free_vld_q <= 1'b1;
      end else if (t_ge(now_i, line_free_q)) begin
        line_free_vld_q <= 1'b0;
      end
      line_free_pad_q <= rate_pick(line_free_pad_rate, rate_i);
      line_free_pad_vld_q <= line_free_vld_q;
    end
  end

  assign line_now_o   = line_now_q;
  assign proj_start_o = proj_start_q;

  // ---------------------------------------------------------------- durations and fit
  // Durations of the five queue heads at the current rate and of the held head at its own.
  logic    [NUM_LOWER:0][DUR_W-1:0] dur;
  km_len_t [NUM_LOWER:0]            dur_len;

  for (genvar c = 0; c <= NUM_LOWER; c++) begin : g_dur
    assign dur_len[c] = (c == NUM_LOWER) ? held_len_i : qhead_i[c].len;
    km_sch_dur #(
        .DUR_W(DUR_W)
    ) u_dur (
        .clk   (clk),
        .rst_n (rst_n),
        .rate_i((c == NUM_LOWER) ? held_rate_i : rate_i),
        .len_i (dur_len[c]),
        .dur_o (dur[c])
    );
  end

  // A queue head is judged only once its length has been stable through the pipes.
  logic      [NUM_LOWER-1:0][STAB_W-1:0] stab_q;
  km_qhead_t [NUM_LOWER-1:0]             qhead_prev_q;
  km_rate_e                              rate_prev_q;
  tcmp_t     [NUM_LOWER-1:0]             end_q;
  logic      [NUM_LOWER-1:0][ DUR_W-1:0] dur_pad_q;  // with the lane pad of a held frame after it
  tcmp_t     [NUM_LOWER-1:0]             end_pad_q;
  logic      [NUM_LOWER-1:0]             fit_q;
  logic      [NUM_LOWER-1:0]             commit_fit_q;
  logic      [NUM_LOWER-1:0]             pre_cut_ok;  // cut in time for the PREEMPT guard
  tcmp_t     [NUM_LOWER-1:0]             cut_end_q;
  logic                                  pre_first;  // PREEMPT guard at or before RESERVE

  assign pre_first = t_ge(res_adj_t, pre_adj_t);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stab_q       <= '0;
      qhead_prev_q <= '0;
      rate_prev_q  <= KM_RATE_10G;
      end_q        <= '0;
      dur_pad_q    <= '0;
      end_pad_q    <= '0;
      fit_q        <= '0;
      commit_fit_q <= '0;
    end else begin
      qhead_prev_q <= qhead_i;
      rate_prev_q  <= rate_i;
      for (int c = 0; c < NUM_LOWER; c++) begin
        if (qhead_i[c] != qhead_prev_q[c] || rate_i != rate_prev_q) begin
          stab_q[c] <= '0;
        end else if (stab_q[c] != STAB_W'(SETTLE)) begin
          stab_q[c] <= stab_q[c] + STAB_W'(1);
        end
        end_q[c] <= proj_start_q + tcmp_t'(dur[c]);
        // the guarded frame after it starts on lane 0: the fit allows for the pad
        dur_pad_q[c] <= dur[c] + DUR_W'(LANE_PAD_NS[rate_i]);
        end_pad_q[c] <= proj_start_q + tcmp_t'(dur_pad_q[c]);
        if (restart_i[c]) begin
          fit_q[c] <= !gall_d_q.vld || t_ge(all_adj_t, end_pad_q[c]);
        end else begin
          // a frame cut in time for a PREEMPT free-by time at or before the RESERVE one has
          // left the line by then: a PREEMPT cuts, it does not reserve [T8]
          fit_q[c] <= !gres_d_q.vld || t_ge(
              res_adj_t, end_pad_q[c]
          ) || (pre_cut_ok[c] && pre_first);
        end
        // while a commit is armed nothing lower may run past the boundary (rate change)
        commit_fit_q[c] <= !commit_i.vld || t_ge(commit_i.t, end_q[c]);
      end
    end
  end

  for (genvar c = 0; c < NUM_LOWER; c++) begin : g_stable
    // also unchanged in the decision cycle itself, so a new head is never started on an old length
    assign stable_o[c] = (stab_q[c] == STAB_W'(SETTLE)) && (qhead_i[c] == qhead_prev_q[c]) &&
                         (rate_i == rate_prev_q);
  end

  // Under a PREEMPT dispatch a lower frame starts only if it fits, or if it can still be cut in
  // time: its whole stream (len / 4 ns, with the margin of the abort trigger) plus the abort
  // tail ends before the dispatch. Otherwise it would be cut at once and the TT frame late.
  logic [NUM_LOWER-1:0][LAT_W-1:0] cut_lead_q;
  logic [NUM_LOWER-1:0]            pre_fit_q;
  logic [NUM_LOWER-1:0][LAT_W-1:0] len_w;

  for (genvar c = 0; c < NUM_LOWER; c++) begin : g_cut_len
    assign len_w[c] = LAT_W'(qhead_i[c].len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_lead_q <= '0;
      cut_end_q  <= '0;
      pre_fit_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_LOWER; c++) begin
        cut_lead_q[c] <= (len_w[c] >> 2) + (len_w[c] >> 5) + (len_w[c] >> 6) +
                         (ABORT_TAIL_NS[rate_i] +
                          LAT_W'(ABORT_EARLY_NS + STREAM_LAT_NS + CUT_START_NS));
        cut_end_q[c] <= proj_start_q + tcmp_t'(cut_lead_q[c]);
        pre_fit_q[c] <= !gpre_d_q.vld || t_ge(pre_adj_t, end_pad_q[c]) || pre_cut_ok[c];
      end
    end
  end

  for (genvar c = 0; c < NUM_LOWER; c++) begin : g_cut_ok
    assign pre_cut_ok[c] = gpre_d_q.vld && t_ge(pre_adj_t, cut_end_q[c]);
  end

  assign preempt_fit_o = pre_fit_q;
  assign cut_end_o     = cut_end_q;
  assign rate_chg_o    = rate_i != rate_prev_q;
  assign end_o         = end_q;
  assign end_pad_o     = end_pad_q;
  assign fit_o         = fit_q;
  assign commit_fit_o  = commit_fit_q;

  // ---------------------------------------------------------------- held head
  // It starts at max(projected start, dispatch) and sets line_free from there. It is due when
  // proj_start + margin reaches its dispatch; a guarded one may also go once not even a minimum
  // frame fits before it, since the line is closed to lower frames from then on.
  tcmp_t [NUM_RATE-1:0] line_due_rate;
  tcmp_t [NUM_RATE-1:0] min_end_rate;

  for (genvar r = 0; r < NUM_RATE; r++) begin : g_held_rate
    assign line_due_rate[r] = proj_start_q + tcmp_t'(HELD_MARGIN_NS[r]);
    assign min_end_rate[r]  = proj_start_q + tcmp_t'(MIN_DUR_NS[r]);
  end

  tcmp_t h_start_q;
  logic  h_blk_q;
  tcmp_t line_due_q;
  tcmp_t min_end_q;
  logic  h_due_q;
  logic  h_nofit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_start_q  <= '0;
      held_end_q <= '0;
      h_blk_q    <= 1'b0;
      line_due_q <= '0;
      min_end_q  <= '0;
      h_due_q    <= 1'b0;
      h_nofit_q  <= 1'b0;
    end else begin
      h_start_q <= t_ge(proj_start_q, held_t_i) ? proj_start_q : held_t_i;
      held_end_q <= h_start_q + tcmp_t'(dur[NUM_LOWER]);
      // an earlier or equal TT entry not yet held must go first [T4]
      h_blk_q <= (ent_vld_i && t_ge(held_t_i, ent_t_i)) || (pend_vld_i && t_ge(held_t_i, pend_t_i));
      line_due_q <= rate_pick(line_due_rate, held_rate_i);
      min_end_q <= rate_pick(min_end_rate, rate_i);
      h_due_q <= held_vld_i && t_ge(line_due_q, held_t_i);
      h_nofit_q <= held_vld_i && !t_ge(held_t_i, min_end_q);
    end
  end

  // ---------------------------------------------------------------- PCF launch
  // A PCF is not guarded: once due it goes ahead of lower frames not yet started, and leaves at
  // max(dispatch, line free). After a frame on the line it starts on lane 0, up to the lane pad
  // after line_free; line_now already has the pad. The PHY hold makes that an
  // exact time, and the wait goes into its transparent clock. Launch, wait and end come from one
  // pipeline slot, so the launch event, tc and line_free agree.
  tcmp_t                  pcf_start_q;
  tcmp_t                  pcf_diff;
  tcmp_t                  pcf_launch_q;
  logic  [PCF_WAIT_W-1:0] pcf_wait_q;
  tcmp_t                  pcf_launch_d_q;
  logic  [PCF_WAIT_W-1:0] pcf_wait_d_q;

  assign pcf_diff = pcf_start_q - held_t_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcf_start_q    <= '0;
      pcf_launch_q   <= '0;
      pcf_wait_q     <= '0;
      pcf_launch_d_q <= '0;
      pcf_wait_d_q   <= '0;
      pcf_end_q      <= '0;
    end else begin
      pcf_start_q <= (line_free_pad_vld_q && t_ge(
          line_free_pad_q, line_now_q
      )) ? line_free_pad_q : line_now_q;
      if (pcf_diff[TCMP_W-1]) begin  // line free before dispatch: leaves on time
        pcf_launch_q <= held_t_i;
        pcf_wait_q   <= '0;
      end else begin
        pcf_launch_q <= pcf_start_q;
        pcf_wait_q   <= (pcf_diff[TCMP_W-2:PCF_WAIT_W] != '0) ? '1 : pcf_diff[PCF_WAIT_W-1:0];
      end
      pcf_launch_d_q <= pcf_launch_q;
      pcf_wait_d_q   <= pcf_wait_q;
      pcf_end_q      <= pcf_launch_q + tcmp_t'(dur[NUM_LOWER]);
    end
  end

  assign pcf_launch_o   = pcf_launch_d_q;
  assign pcf_wait_o     = pcf_wait_d_q;

  assign held_blocked_o = h_blk_q;
  assign held_due_o     = h_due_q;
  assign held_nofit_o   = h_nofit_q;

endmodule
