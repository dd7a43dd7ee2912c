// Commit image checks on the word stream: dispatch offsets rising and inside the cycle, free-by
// times and lead, acceptance windows sorted and non-empty, and the ingress window registers never
// overcommitted, also where one cycle's late windows meet the next cycle's first ones.
module km_host_imgchk
  import km_pkg::*;
  import km_host_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start_i,       // new image: forget the previous one
    input  logic                            wrap_start_i,  // keep only windows that reach the
                                                           // next cycle, shifted into it
    input  logic                            word_vld_i,
    input  logic            [         31:0] word_i,
    input  km_img_kind_e                    kind_i,
    input  km_ch_t                          ch_i,
    input  logic            [IMG_ENT_W-1:0] entry_i,
    input  logic            [ CC_LEN_W-1:0] cc_len_i,      // communication-cycle length, ns
    input  km_rate_e        [   NUM_CH-1:0] rate_i,        // shadow-bank port rates
    input  logic            [         23:0] lead_i,        // LEAD, ns
    input  logic            [         31:0] arm_lead_i,    // COMMIT_LEAD, ns
    output logic                            err_vld_o,     // one cycle per failed check
    output km_commit_code_e                 err_code_o,
    output km_ch_t                          err_ch_o,
    output logic            [IMG_ENT_W-1:0] err_entry_o,
    output logic                            busy_o,        // a window is still in the pipeline
    output logic                            wrap_vld_o,    // a wrap-pass window was placed
    output logic                            wrap_more_o    // it met a window of the previous cycle
);

  localparam int END_W = 33;  // close + retire lag
  localparam int WIN_IDX_W = $clog2(NUM_WIN);

  typedef logic [END_W-1:0] win_end_t;

  // Dispatch entry words after w0 (the image gives them kind PLAIN): w1 selectors, mode and VL,
  // w2 res_by, w3 pre_by.
  localparam int DW_W = 2;
  localparam logic [DW_W-1:0] DW_INFO = 2'd1;
  localparam logic [DW_W-1:0] DW_RES = 2'd2;
  localparam logic [DW_W-1:0] DW_PRE = 2'd3;
  localparam int MODE_LSB = 16;
  localparam int RES_SEL_LSB = 18;
  localparam int PRE_SEL_LSB = 20;
  localparam int SEL_W = 2;
  localparam logic [SEL_W-1:0] SEL_NONE = 2'd0;
  localparam logic [SEL_W-1:0] SEL_THIS = 2'd1;
  localparam logic [SEL_W-1:0] SEL_NEXT = 2'd2;
  localparam int ABS_W = CC_LEN_W + 1;  // free-by time from the entry's cycle start
  localparam int NUM_KIND = 2;  // free-by kinds: 0 RESERVE (w2), 1 PREEMPT (w3)
  // dmin: shortest TT frame with preamble, IFG and lane pad, 92 byte times rounded up to ns, as
  // the host's d[k] is (units/sched.rst, free-by times). 100M, 1G, 10G.
  localparam logic [NUM_RATE-1:0][15:0] DMIN_NS = {16'd7360, 16'd736, 16'd74};
  // LEAD must cover the staging pipeline: 26 cycles (pop, insert, decision) and a pop's wait for
  // NUM_CH + 1 settles, the buffer read and projection age (48 ns), and two word times (lane pad,
  // first word into the PHY); it must stay below the cycle length, the walk's reach. COMMIT_LEAD
  // must exceed LEAD by the staging pipeline. Free-by guards make a longest-frame bound unnecessary.
  localparam int LEAD_PIPE_NS = 2 * (26 + (NUM_CH + 1) * km_buf_pkg::SETTLE_MAX);  // 500 MHz
  localparam logic [NUM_RATE-1:0][23:0] LEAD_MIN_NS = {
    24'(LEAD_PIPE_NS + 48 + 1280), 24'(LEAD_PIPE_NS + 48 + 128), 24'(LEAD_PIPE_NS + 48 + 14)
  };  // 100M, 1G, 10G
  localparam int ARM_MARGIN_NS = 64;

  typedef logic [ABS_W-1:0] abs_t;

  logic                            first_s0;
  logic            [         31:0] prev_off_q;
  logic            [         31:0] prev_open_q;
  logic                            prev_en_off;
  logic                            prev_en_open;
  logic                            cc_len_fits_32;
  logic            [         31:0] retire_lag;
  logic                            disp_order_bad;
  logic                            disp_range_bad;
  logic                            acc_order_bad;
  logic                            acc_empty_bad;
  // s1: flags and the new window
  logic                            err_vld_s1;
  km_commit_code_e                 err_code_s1;
  logic                            win_vld_s1;
  win_end_t                        win_end_s1;
  win_end_t                        win_open_s1;
  km_ch_t                          ch_s1;
  logic            [IMG_ENT_W-1:0] entry_s1;
  // s2: occupancy of the window registers at the new window's open time
  logic                            win_vld_s2;
  win_end_t                        win_end_s2;
  logic            [  NUM_WIN-1:0] occupied_s2;
  km_ch_t                          ch_s2;
  logic            [IMG_ENT_W-1:0] entry_s2;
  logic            [  NUM_WIN-1:0] win_valid_q;
  logic            [  NUM_WIN-1:0] win_tail_q;  // the previous cycle's window, shifted
  logic                            wrap_s1;
  logic                            wrap_s2;
  logic                            cc_len_fits_end;
  logic            [  NUM_WIN-1:0] reaches_next;
  win_end_t        [  NUM_WIN-1:0] win_end_q;
  logic            [  NUM_WIN-1:0] occupied;
  logic                            win_full_s2;
  logic            [WIN_IDX_W-1:0] free_slot_s2;
  logic                            win_clear;
  logic                            win_insert;

  // ---------------------------------------------------------------- free-by times and lead
  logic            [     DW_W-1:0] dw_q;  // position of the next dispatch word, 0 = w0
  logic                            dw_vld;
  logic            [     DW_W-1:0] dw;
  logic            [         31:0] ent_off_q;
  km_ttmode_e                      ent_mode_q;
  logic            [    SEL_W-1:0] ent_sel_q                                           [NUM_KIND];
  logic                            disp_cnt_word;
  logic                            lead_bad;
  logic            [         32:0] lead_arm_q;
  logic                            sel_bad;
  // s1 of a w2/w3 word
  logic                            nx_vld_s1;
  logic                            nx_kind_s1;
  logic                            nx_own_bad_s1;
  logic                            nx_some_s1;
  logic                            nx_is_kind_s1;
  abs_t                            nx_abs_s1;
  logic            [         31:0] nx_off_s1;
  km_ch_t                          nx_ch_s1;
  logic            [IMG_ENT_W-1:0] nx_entry_s1;
  logic                            nx_end_s1;  // the channel's dispatch list ended
  // per kind: the previous entry, the first, and what the table holds
  logic            [ NUM_KIND-1:0] prev_vld_q;
  abs_t            [ NUM_KIND-1:0] prev_abs_q;
  abs_t            [ NUM_KIND-1:0] prev_dmin_q;
  logic            [ NUM_KIND-1:0] prev_le_off_q;
  logic            [IMG_ENT_W-1:0] prev_entry_q;
  logic            [ NUM_KIND-1:0] first_vld_q;
  abs_t            [ NUM_KIND-1:0] first_abs_q;
  abs_t            [ NUM_KIND-1:0] first_wrap_q;
  logic            [ NUM_KIND-1:0] seen_kind_q;
  logic            [ NUM_KIND-1:0] any_none_q;
  logic            [ NUM_KIND-1:0] any_some_q;
  logic                            have_ent_q;
  logic                            chain_bad;
  logic                            wrap_bad;
  logic                            none_bad;
  logic                            nx_err_vld_s2;
  km_ch_t                          nx_err_ch_s2;
  logic            [IMG_ENT_W-1:0] nx_err_entry_s2;
  logic            [         15:0] dmin;

  assign dw_vld = word_vld_i && !start_i && dw_q != '0 && kind_i == KM_IMG_PLAIN;
  assign dw = dw_q;
  assign disp_cnt_word = word_vld_i && !start_i && kind_i == KM_IMG_DISP_CNT;
  assign lead_bad = lead_i < LEAD_MIN_NS[rate_i[ch_i]] || CC_LEN_W'(lead_i) >= cc_len_i ||
                    33'(arm_lead_i) <= lead_arm_q;
  assign sel_bad = word_i[RES_SEL_LSB+:SEL_W] == 2'd3 || word_i[PRE_SEL_LSB+:SEL_W] == 2'd3;
  assign dmin = DMIN_NS[rate_i[nx_ch_s1]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_q       <= '0;
      lead_arm_q <= '0;
    end else begin
      lead_arm_q <= 33'(lead_i) + 33'(ARM_MARGIN_NS);
      if (start_i) begin
        dw_q <= '0;
      end else if (word_vld_i && kind_i == KM_IMG_DISP_OFF) begin
        dw_q <= DW_INFO;
      end else if (dw_vld) begin
        dw_q <= dw_q + DW_W'(1);  // w3 wraps to 0
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_vld_i && kind_i == KM_IMG_DISP_OFF) begin
      ent_off_q <= word_i;
    end
    if (dw_vld && dw == DW_INFO) begin
      ent_mode_q   <= km_ttmode_e'(word_i[MODE_LSB+:2]);
      ent_sel_q[0] <= word_i[RES_SEL_LSB+:SEL_W];
      ent_sel_q[1] <= word_i[PRE_SEL_LSB+:SEL_W];
    end
  end

  // s0 -> s1: the entry's own rule and its free-by time from its cycle start
  logic       nx_kind;
  logic [1:0] nx_sel;
  logic       nx_is_kind;

  assign nx_kind    = dw == DW_PRE;
  assign nx_sel     = ent_sel_q[nx_kind];
  assign nx_is_kind = ent_mode_q == (nx_kind ? KM_TTM_PREEMPT : KM_TTM_RESERVE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nx_vld_s1 <= 1'b0;
      nx_end_s1 <= 1'b0;
    end else begin
      nx_vld_s1 <= dw_vld && (dw == DW_RES || dw == DW_PRE);
      nx_end_s1 <= word_vld_i && !start_i && kind_i == KM_IMG_ACC_CNT;
    end
  end

  always_ff @(posedge clk) begin
    if (word_vld_i) begin
      nx_kind_s1 <= nx_kind;
      nx_is_kind_s1 <= nx_is_kind;
      nx_some_s1 <= nx_sel != SEL_NONE;
      nx_own_bad_s1 <= nx_is_kind ? (nx_sel != SEL_THIS || word_i != ent_off_q) :
                                    (nx_sel == SEL_THIS && word_i < ent_off_q);
      nx_abs_s1 <= ((nx_sel == SEL_NEXT) ? abs_t'(cc_len_i) : '0) + abs_t'(word_i);
      nx_off_s1 <= ent_off_q;
      nx_ch_s1 <= ch_i;
      nx_entry_s1 <= entry_i;
    end
  end

  // s1: against the previous entry (H[k-1] <= max(off[k-1], H[k] - dmin)), and at the list's end
  // the last entry against the first one's time in the next cycle
  assign chain_bad = nx_some_s1 && prev_vld_q[nx_kind_s1] && !prev_le_off_q[nx_kind_s1] &&
                     prev_dmin_q[nx_kind_s1] > nx_abs_s1;
  always_comb begin
    wrap_bad = 1'b0;
    none_bad = 1'b0;
    for (int k = 0; k < NUM_KIND; k++) begin
      wrap_bad = wrap_bad || (prev_vld_q[k] && first_vld_q[k] && !prev_le_off_q[k] &&
                              prev_dmin_q[k] > first_wrap_q[k]);
      none_bad = none_bad || (seen_kind_q[k] ? any_none_q[k] : any_some_q[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_vld_q    <= '0;
      first_vld_q   <= '0;
      seen_kind_q   <= '0;
      any_none_q    <= '0;
      any_some_q    <= '0;
      have_ent_q    <= 1'b0;
      nx_err_vld_s2 <= 1'b0;
    end else begin
      nx_err_vld_s2 <= 1'b0;
      if (start_i || disp_cnt_word) begin
        prev_vld_q  <= '0;
        first_vld_q <= '0;
        seen_kind_q <= '0;
        any_none_q  <= '0;
        any_some_q  <= '0;
        have_ent_q  <= 1'b0;
      end else if (nx_vld_s1) begin
        nx_err_vld_s2           <= nx_own_bad_s1 || chain_bad;
        prev_vld_q[nx_kind_s1]  <= nx_some_s1;
        have_ent_q              <= 1'b1;
        seen_kind_q[nx_kind_s1] <= seen_kind_q[nx_kind_s1] || nx_is_kind_s1;
        any_none_q[nx_kind_s1]  <= any_none_q[nx_kind_s1] || !nx_some_s1;
        any_some_q[nx_kind_s1]  <= any_some_q[nx_kind_s1] || nx_some_s1;
        if (nx_entry_s1 == '0) begin
          first_vld_q[nx_kind_s1] <= nx_some_s1;
        end
      end else if (nx_end_s1 && have_ent_q) begin
        nx_err_vld_s2 <= wrap_bad || none_bad;
        have_ent_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (nx_vld_s1) begin
      prev_abs_q[nx_kind_s1]    <= nx_abs_s1;
      prev_le_off_q[nx_kind_s1] <= nx_abs_s1 <= abs_t'(nx_off_s1);
      if (nx_entry_s1 == '0) begin
        first_abs_q[nx_kind_s1] <= nx_abs_s1;
      end
    end
    if (nx_vld_s1 && nx_kind_s1) begin  // after w3, the entry's last word
      prev_entry_q <= nx_entry_s1;
    end
    for (int k = 0; k < NUM_KIND; k++) begin
      // used at least four words later
      prev_dmin_q[k]  <= prev_abs_q[k] + abs_t'(dmin);
      first_wrap_q[k] <= first_abs_q[k] + abs_t'(cc_len_i);
    end
    if (nx_vld_s1 || nx_end_s1) begin
      nx_err_ch_s2 <= nx_ch_s1;
      // the entry whose own field is wrong, else the earlier of the pair, or the last one
      nx_err_entry_s2 <= (nx_vld_s1 && nx_own_bad_s1) ? nx_entry_s1 : prev_entry_q;
    end
  end

  assign first_s0       = entry_i == '0;
  assign cc_len_fits_32 = cc_len_i[CC_LEN_W-1:32] == '0;

  always_comb begin
    unique case (rate_i[ch_i])
      KM_RATE_1G:   retire_lag = 32'(RETIRE_LAG_1G_NS);
      KM_RATE_100M: retire_lag = 32'(RETIRE_LAG_100M_NS);
      default:      retire_lag = 32'(RETIRE_LAG_10G_NS);
    endcase
  end

  // ---------------------------------------------------------------- s0: per-word compares
  assign disp_order_bad = !first_s0 && word_i <= prev_off_q;
  assign disp_range_bad = cc_len_fits_32 && word_i >= cc_len_i[31:0];
  assign acc_order_bad  = !first_s0 && word_i < prev_open_q;
  assign acc_empty_bad  = word_i <= prev_open_q;  // prev_open_q holds this entry's open

  assign prev_en_off    = word_vld_i && kind_i == KM_IMG_DISP_OFF;
  assign prev_en_open   = word_vld_i && kind_i inside {KM_IMG_ACC_OPEN, KM_IMG_WRAP_OPEN};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prev_off_q <= '0;
    else if (prev_en_off) prev_off_q <= word_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prev_open_q <= '0;
    else if (prev_en_open) prev_open_q <= word_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_vld_s1  <= 1'b0;
      err_code_s1 <= KM_CMT_OK;
      win_vld_s1  <= 1'b0;
      wrap_s1     <= 1'b0;
    end else begin
      err_vld_s1  <= 1'b0;
      err_code_s1 <= KM_CMT_OK;
      win_vld_s1  <= 1'b0;
      wrap_s1     <= 1'b0;
      if (word_vld_i && !start_i) begin
        unique case (kind_i)
          KM_IMG_DISP_CNT: begin
            err_vld_s1  <= word_i != '0 && lead_bad;
            err_code_s1 <= KM_CMT_LEAD_SHORT;
          end
          KM_IMG_DISP_OFF: begin
            err_vld_s1  <= disp_order_bad || disp_range_bad;
            err_code_s1 <= disp_order_bad ? KM_CMT_DISP_ORDER : KM_CMT_DISP_RANGE;
          end
          KM_IMG_PLAIN: begin
            err_vld_s1  <= dw_vld && dw == DW_INFO && sel_bad;
            err_code_s1 <= KM_CMT_NEXT_FIELD;
          end
          KM_IMG_ACC_OPEN: begin
            err_vld_s1  <= acc_order_bad;
            err_code_s1 <= KM_CMT_ACC_ORDER;
          end
          KM_IMG_ACC_CLOSE: begin
            err_vld_s1  <= acc_empty_bad;
            err_code_s1 <= KM_CMT_ACC_EMPTY;
            win_vld_s1  <= !acc_empty_bad;
          end
          KM_IMG_WRAP_CLOSE: begin
            win_vld_s1 <= 1'b1;
            wrap_s1    <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // datapath beside the valid bits
  always_ff @(posedge clk) begin
    if (word_vld_i) begin
      win_end_s1  <= win_end_t'(word_i) + win_end_t'(retire_lag);
      win_open_s1 <= win_end_t'(prev_open_q);
      ch_s1       <= ch_i;
      entry_s1    <= (kind_i == KM_IMG_DISP_CNT) ? '0 : entry_i;
    end
  end

  // ---------------------------------------------------------------- s1: register occupancy
  // A register is busy from its window's open to close + retire lag; the ingress frees it no
  // earlier, and loads the next window at its open time (entries are sorted by open).
  always_comb begin
    for (int k = 0; k < NUM_WIN; k++) begin
      occupied[k] = win_valid_q[k] && win_end_q[k] >= win_open_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_vld_s2 <= 1'b0;
      wrap_s2    <= 1'b0;
    end else if (win_vld_s1 || win_vld_s2) begin
      win_vld_s2 <= win_vld_s1 && !start_i;
      wrap_s2    <= wrap_s1 && !start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (win_vld_s1) begin
      occupied_s2 <= occupied;
      win_end_s2  <= win_end_s1;
      ch_s2       <= ch_s1;
      entry_s2    <= entry_s1;
    end
  end

  // ---------------------------------------------------------------- s2: take a free register
  assign win_full_s2 = &occupied_s2;

  always_comb begin
    free_slot_s2 = '0;
    for (int k = NUM_WIN - 1; k >= 0; k--) begin
      if (!occupied_s2[k]) free_slot_s2 = WIN_IDX_W'(k);
    end
  end

  // every channel's acceptance table starts with no window open
  assign win_clear = start_i || (word_vld_i && kind_i == KM_IMG_ACC_CNT);
  assign win_insert = win_vld_s2 && !win_full_s2;

  // A register busy at offset 0 of the next cycle stays busy there until end - cycle length.
  assign cc_len_fits_end = cc_len_i[CC_LEN_W-1:END_W] == '0;

  always_comb begin
    for (int k = 0; k < NUM_WIN; k++) begin
      reaches_next[k] = win_valid_q[k] && cc_len_fits_end && win_end_q[k] >= cc_len_i[END_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= '0;
      win_tail_q  <= '0;
    end else if (win_clear) begin
      win_valid_q <= '0;
      win_tail_q  <= '0;
    end else if (wrap_start_i) begin
      win_valid_q <= reaches_next;
      win_tail_q  <= reaches_next;
    end else if (win_insert) begin
      win_valid_q[free_slot_s2] <= 1'b1;
      win_tail_q[free_slot_s2]  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wrap_start_i) begin
      for (int k = 0; k < NUM_WIN; k++) win_end_q[k] <= win_end_q[k] - cc_len_i[END_W-1:0];
    end else if (win_insert) begin
      win_end_q[free_slot_s2] <= win_end_s2;
    end
  end

  // once no window of the previous cycle is busy at a wrap window's open, none is later either
  assign wrap_vld_o  = win_vld_s2 && wrap_s2;
  assign wrap_more_o = |(occupied_s2 & win_tail_q);

  // the older word's error goes first
  always_comb begin
    err_vld_o   = 1'b0;
    err_code_o  = KM_CMT_OK;
    err_ch_o    = ch_s1;
    err_entry_o = entry_s1;
    if (win_vld_s2 && win_full_s2) begin
      err_vld_o   = 1'b1;
      err_code_o  = KM_CMT_ACC_WINDOWS;
      err_ch_o    = ch_s2;
      err_entry_o = entry_s2;
    end else if (nx_err_vld_s2) begin
      err_vld_o   = 1'b1;
      err_code_o  = KM_CMT_NEXT_FIELD;
      err_ch_o    = nx_err_ch_s2;
      err_entry_o = nx_err_entry_s2;
    end else if (err_vld_s1) begin
      err_vld_o  = 1'b1;
      err_code_o = err_code_s1;
    end
  end

  assign busy_o = err_vld_s1 || win_vld_s1 || win_vld_s2 || nx_vld_s1 || nx_end_s1 || nx_err_vld_s2;

endmodule
