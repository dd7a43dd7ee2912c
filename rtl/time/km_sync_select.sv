// Per integration cycle: best in-schedule IN per channel (key: membership count, then sync
// priority), selection by membership count and the
// 1/2/3 correction (value, mean, median) at the close of the acceptance window; in-schedule and
// out-of-schedule membership counts for clique detection at the cycle end.
module km_sync_select
  import km_pkg::*;
  import km_sync_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  km_time_t           time_i,
    input  logic        [31:0] expected_pit_i,
    input  logic        [15:0] precision_i,
    input  logic        [31:0] memb_ignore_i,    // bits not counted
    input  logic               active_i,         // SYNC or STABLE
    input  logic               eval_vld_i,
    input  sync_eval_t         eval_i,
    output logic               corr_vld_o,       // once per cycle, at window close
    output logic signed [31:0] corr_ns_o,        // expected - permanence, ns
    output logic        [31:0] corr_memb_o,      // membership of the selected INs (OR)
    output logic               cycle_end_vld_o,  // once per cycle end
    output logic        [ 5:0] sync_count_o,     // bits set in the in-schedule membership
    output logic        [ 5:0] async_count_o     // bits set in the out-of-schedule membership
);

  localparam int NUM_SLOT = 3;  // the 1/2/3 rule; channels above NUM_CH stay empty
  localparam int CNT_W = MEMB_CNT_W;
  localparam int NIB_W = 4;  // 0..8 bits of one membership byte
  localparam int MEMB_BYTES = 4;
  // releases reach the slots a few cycles after their permanence point; late PCFs a bit later
  localparam logic [31:0] CLOSE_MARGIN_NS = 32'd64;

  typedef struct packed {
    logic               vld;
    logic [CNT_W-1:0]   cnt;
    logic [7:0]         prio;
    logic signed [31:0] corr;
    logic [31:0]        memb;
  } slot_t;

  // ---------------------------------------------------------------- p1: split popcount, -deviation
  logic                    p1_vld_q;
  logic                    p1_sched_q;
  km_ch_t                  p1_ch_q;
  logic        [      7:0] p1_prio_q;
  logic signed [     31:0] p1_corr_q;
  logic        [     31:0] p1_memb_q;
  logic        [CNT_W-1:0] p1_cnt_q;
  logic        [     31:0] p1_counted_q;  // membership, ignored bits off
  logic                    rx_in;

  assign rx_in = eval_vld_i && (eval_i.pcf.pcf_type == PCF_IN) && active_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) p1_vld_q <= 1'b0;
    else p1_vld_q <= rx_in;
  end

  always_ff @(posedge clk) begin
    if (rx_in) begin
      p1_sched_q <= eval_i.in_sched;
      p1_ch_q    <= eval_i.pcf.ch;
      p1_prio_q  <= eval_i.pcf.prio;
      p1_corr_q  <= -eval_i.deviation;
      p1_memb_q  <= eval_i.pcf.membership;
      p1_counted_q <= eval_i.pcf.membership & ~memb_ignore_i;
      p1_cnt_q   <= eval_i.pcf.cnt;  // counted at acceptance
    end
  end

  // ---------------------------------------------------------------- p2: membership count
  logic                    p2_vld_q;
  logic                    p2_sched_q;
  km_ch_t                  p2_ch_q;
  logic        [      7:0] p2_prio_q;
  logic signed [     31:0] p2_corr_q;
  logic        [     31:0] p2_memb_q;
  logic        [     31:0] p2_counted_q;
  logic        [CNT_W-1:0] p2_cnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) p2_vld_q <= 1'b0;
    else p2_vld_q <= p1_vld_q && active_i;
  end

  always_ff @(posedge clk) begin
    if (p1_vld_q) begin
      p2_sched_q <= p1_sched_q;
      p2_ch_q <= p1_ch_q;
      p2_prio_q <= p1_prio_q;
      p2_corr_q <= p1_corr_q;
      p2_memb_q <= p1_memb_q;
      p2_counted_q <= p1_counted_q;
      p2_cnt_q <= p1_cnt_q;
    end
  end

  // ---------------------------------------------------------------- window close time
  // close = ic_start + expected_pit + precision + margin, 40-bit add in two halves
  localparam int CLOSE_HI_W = TCMP_W - 32;

  logic       [          31:0] close_half_q;  // precision + margin
  logic       [          31:0] close_off_q;
  logic                        close_lo_vld_q;
  logic       [          31:0] close_lo_q;
  logic                        close_carry_q;
  logic       [CLOSE_HI_W-1:0] close_base_hi_q;
  logic                        close_armed_q;
  sync_tcmp_t                  close_q;
  logic                        close_due;

  assign close_due = close_armed_q && !close_lo_vld_q && km_time_ge(time_i.ns, km_ns_t'(close_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_half_q    <= '0;
      close_off_q     <= '0;
      close_lo_vld_q  <= 1'b0;
      close_lo_q      <= '0;
      close_carry_q   <= 1'b0;
      close_base_hi_q <= '0;
      close_armed_q   <= 1'b0;
      close_q         <= '0;
    end else begin
      // registers are static between host writes: precompute the offset
      close_half_q   <= 32'(precision_i) + CLOSE_MARGIN_NS;
      close_off_q    <= expected_pit_i + close_half_q;
      close_lo_vld_q <= time_i.ic_pulse && active_i;
      if (time_i.ic_pulse) begin
        {close_carry_q, close_lo_q} <= 33'(time_i.ic_start[31:0]) + 33'(close_off_q);
        close_base_hi_q <= time_i.ic_start[TCMP_W-1:32];
      end
      if (close_lo_vld_q) close_q <= {close_base_hi_q + CLOSE_HI_W'(close_carry_q), close_lo_q};
      // one close per cycle
      if (!active_i || time_i.ic_pulse || close_due) close_armed_q <= 1'b0;
      else if (close_lo_vld_q) close_armed_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- per-channel slots
  // One IN per channel enters selection: the highest key, a tie keeps the first.
  slot_t [NUM_SLOT-1:0] slot_q;
  logic  [        31:0] sync_memb_q;
  logic  [        31:0] async_memb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q       <= '0;
      sync_memb_q  <= '0;
      async_memb_q <= '0;
    end else begin
      for (int c = 0; c < NUM_SLOT; c++) begin
        if (!active_i || time_i.ic_pulse) begin
          slot_q[c].vld <= 1'b0;
        end else if (p2_vld_q && p2_sched_q && (p2_ch_q == km_ch_t'(c))
                     && (!slot_q[c].vld || (sync_in_key(
                p2_cnt_q, p2_prio_q
            ) > sync_in_key(
                slot_q[c].cnt, slot_q[c].prio
            )))) begin
          slot_q[c] <= '{
              vld: 1'b1,
              cnt: p2_cnt_q,
              prio: p2_prio_q,
              corr: p2_corr_q,
              memb: p2_memb_q
          };
        end
      end
      if (!active_i || time_i.ic_pulse) begin
        sync_memb_q  <= '0;
        async_memb_q <= '0;
      end else if (p2_vld_q) begin
        if (p2_sched_q) sync_memb_q <= sync_memb_q | p2_counted_q;
        else async_memb_q <= async_memb_q | p2_counted_q;
      end
    end
  end

  // ---------------------------------------------------------------- selection and correction
  // s1: snapshot; s2: most membership bits; s3: selected set and pairwise order; s4: pick the
  // value (1), the pair (2) or the median (3); s5: mean of a pair as add and shift
  logic                                  s1_vld_q;
  slot_t       [NUM_SLOT-1:0]            s1_q;
  logic                                  s2_vld_q;
  slot_t       [NUM_SLOT-1:0]            s2_q;
  logic        [   CNT_W-1:0]            s2_max_q;
  logic                                  s3_vld_q;
  logic        [NUM_SLOT-1:0]            s3_sel_q;
  logic        [NUM_SLOT-1:0][     31:0] s3_corr_q;  // signed ns
  logic        [NUM_SLOT-1:0][     31:0] s3_memb_q;  // beside the order compares
  logic                                  s3_lt01_q;
  logic                                  s3_lt02_q;
  logic                                  s3_lt12_q;
  logic                                  s4_vld_q;
  logic                                  s4_pair_q;
  logic signed [        31:0]            s4_a_q;
  logic signed [        31:0]            s4_b_q;
  logic        [        31:0]            s4_memb_q;

  logic        [   CNT_W-1:0]            max01;
  logic        [   CNT_W-1:0]            max_cnt;
  logic        [NUM_SLOT-1:0]            sel;
  logic                                  pick_pair;
  logic signed [        31:0]            pick_a;
  logic signed [        31:0]            pick_b;
  logic        [        31:0]            sel_memb;

  // empty slots count as zero bits
  logic        [NUM_SLOT-1:0][CNT_W-1:0] slot_cnt;
  always_comb begin
    for (int i = 0; i < NUM_SLOT; i++) slot_cnt[i] = s1_q[i].vld ? s1_q[i].cnt : '0;
    max01   = (slot_cnt[1] > slot_cnt[0]) ? slot_cnt[1] : slot_cnt[0];
    max_cnt = (slot_cnt[2] > max01) ? slot_cnt[2] : max01;
  end

  always_comb begin
    for (int i = 0; i < NUM_SLOT; i++) sel[i] = s2_q[i].vld && (s2_q[i].cnt == s2_max_q);
  end

  always_comb begin
    sel_memb = '0;
    for (int i = 0; i < NUM_SLOT; i++) if (s3_sel_q[i]) sel_memb = sel_memb | s3_memb_q[i];
  end

  // median of three from the three pairwise orders
  logic signed [31:0] median;
  always_comb begin
    if (s3_lt01_q) begin
      if (s3_lt12_q) median = s3_corr_q[1];  // c0 < c1 < c2
      else if (s3_lt02_q) median = s3_corr_q[2];  // c0 < c2 <= c1
      else median = s3_corr_q[0];  // c2 <= c0 < c1
    end else begin
      if (!s3_lt12_q) median = s3_corr_q[1];  // c2 <= c1 <= c0
      else if (s3_lt02_q) median = s3_corr_q[0];  // c1 <= c0 < c2
      else median = s3_corr_q[2];  // c1 < c2 <= c0
    end
  end

  always_comb begin
    pick_pair = 1'b0;
    pick_a    = s3_corr_q[0];
    pick_b    = s3_corr_q[0];
    unique case (s3_sel_q)
      3'b001:  pick_a = s3_corr_q[0];
      3'b010:  pick_a = s3_corr_q[1];
      3'b100:  pick_a = s3_corr_q[2];
      3'b011: begin
        pick_pair = 1'b1;
        pick_a    = s3_corr_q[0];
        pick_b    = s3_corr_q[1];
      end
      3'b101: begin
        pick_pair = 1'b1;
        pick_a    = s3_corr_q[0];
        pick_b    = s3_corr_q[2];
      end
      3'b110: begin
        pick_pair = 1'b1;
        pick_a    = s3_corr_q[1];
        pick_b    = s3_corr_q[2];
      end
      3'b111:  pick_a = median;
      default: pick_a = s3_corr_q[0];  // no IN selected: s3_vld_q is low
    endcase
  end

  logic signed [32:0] pair_sum;
  assign pair_sum = 33'(s4_a_q) + 33'(s4_b_q);  // both signed: sign-extended

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_vld_q   <= 1'b0;
      s2_vld_q   <= 1'b0;
      s3_vld_q   <= 1'b0;
      s4_vld_q   <= 1'b0;
      corr_vld_o <= 1'b0;
    end else begin
      s1_vld_q   <= close_due && active_i;
      s2_vld_q   <= s1_vld_q && active_i;
      s3_vld_q   <= s2_vld_q && active_i && (sel != '0);
      s4_vld_q   <= s3_vld_q && active_i;
      corr_vld_o <= s4_vld_q && active_i;
    end
  end

  always_ff @(posedge clk) begin
    if (close_due) s1_q <= slot_q;
    if (s1_vld_q) begin
      s2_q     <= s1_q;
      s2_max_q <= max_cnt;
    end
    if (s2_vld_q) begin
      s3_sel_q  <= sel;
      s3_lt01_q <= $signed(s2_q[0].corr) < $signed(s2_q[1].corr);
      s3_lt02_q <= $signed(s2_q[0].corr) < $signed(s2_q[2].corr);
      s3_lt12_q <= $signed(s2_q[1].corr) < $signed(s2_q[2].corr);
      for (int i = 0; i < NUM_SLOT; i++) begin
        s3_corr_q[i] <= s2_q[i].corr;
        s3_memb_q[i] <= s2_q[i].memb;
      end
    end
    if (s3_vld_q) begin
      s4_pair_q <= pick_pair;
      s4_a_q    <= pick_a;
      s4_b_q    <= pick_b;
      s4_memb_q <= sel_memb;
    end
    if (s4_vld_q) begin
      corr_ns_o   <= s4_pair_q ? 32'(pair_sum >>> 1) : s4_a_q;
      corr_memb_o <= s4_memb_q;
    end
  end

  // ---------------------------------------------------------------- cycle end counts
  logic                             end1_vld_q;
  logic [MEMB_BYTES-1:0][NIB_W-1:0] end1_sync_nib_q;
  logic [MEMB_BYTES-1:0][NIB_W-1:0] end1_async_nib_q;
  logic [MEMB_BYTES-1:0][NIB_W-1:0] sync_nib;
  logic [MEMB_BYTES-1:0][NIB_W-1:0] async_nib;

  always_comb begin
    for (int b = 0; b < MEMB_BYTES; b++) begin
      sync_nib[b]  = '0;
      async_nib[b] = '0;
      for (int i = 0; i < 8; i++) begin
        sync_nib[b]  = sync_nib[b] + NIB_W'(sync_memb_q[8*b+i]);
        async_nib[b] = async_nib[b] + NIB_W'(async_memb_q[8*b+i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end1_vld_q      <= 1'b0;
      cycle_end_vld_o <= 1'b0;
    end else begin
      end1_vld_q      <= time_i.ic_pulse && active_i;
      cycle_end_vld_o <= end1_vld_q && active_i;
    end
  end

  always_ff @(posedge clk) begin
    if (time_i.ic_pulse) begin
      end1_sync_nib_q  <= sync_nib;
      end1_async_nib_q <= async_nib;
    end
    if (end1_vld_q) begin
      sync_count_o <= (CNT_W'(end1_sync_nib_q[0]) + CNT_W'(end1_sync_nib_q[1]))
          + (CNT_W'(end1_sync_nib_q[2]) + CNT_W'(end1_sync_nib_q[3]));
      async_count_o <= (CNT_W'(end1_async_nib_q[0]) + CNT_W'(end1_async_nib_q[1]))
          + (CNT_W'(end1_async_nib_q[2]) + CNT_W'(end1_async_nib_q[3]));
    end
  end

  // only the cycle origin, time and pulse are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{time_i, eval_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
