// Local time base: fractional-increment clock with rate trim and slew-limited offset correction,
// integration and communication cycle origins and counters.
module km_time_base
  import km_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the register file is broadcast; a few fields used here
    input  km_regs_t host_all_regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  km_tctl_t sync_time_ctl_i,
    output km_time_t time_all_time_o
);
  localparam int FRAC_W = 24;  // internal fraction of a ns
  localparam int LO_W = 32;  // {ns[7:0], frac}: low part of the split add
  localparam int MID_W = 24;  // ns[31:8]
  localparam int HI_W = 64 + FRAC_W - LO_W - MID_W;  // ns[63:32]
  localparam int STEP_W = 26;  // INC + slew < 4 ns in 2^-24 ns
  localparam int CYC_W = 32;
  localparam int SYNC_MAG_W = 48;  // 40-bit corr (16 fraction bits) << 8
  localparam int HOST_MAG_W = 57;  // 33-bit ns << 24: the sum of host writes, saturated
  localparam int CORR_W = 40;  // sync correction, ns x 2^16
  localparam logic [STEP_W-1:0] INC_NOM = STEP_W'(2) << FRAC_W;  // 2 ns per 500 MHz cycle

  typedef enum logic [1:0] {
    NXT_LO,  // next start: low 32-bit add
    NXT_HI,  // next start: high half plus carry
    NXT_RDY  // next start valid, compare against time
  } nxt_state_e;

  km_tctl_t                  ctl;
  logic                      role_free;
  logic     [           3:0] cc_log2;
  logic     [     CYC_W-1:0] cc_mask;

  // ---------------------------------------------------------------- rate and slew
  logic     [    STEP_W-1:0] inc_q;
  logic     [    STEP_W-1:0] step_q;
  logic                      sync_busy;
  /* verilator lint_off UNUSEDSIGNAL */  // sync term takes priority; host state seen by the checker
  logic                      host_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      sync_amt_vld;
  logic                      sync_amt_neg;
  logic     [          23:0] sync_amt;
  logic                      host_amt_vld;
  logic                      host_amt_neg;
  logic     [          23:0] host_amt;
  logic                      slew_vld;
  logic                      slew_neg;
  logic     [          23:0] slew_amt;
  logic                      corr_ld_q;
  logic                      corr_neg_q;
  logic     [    CORR_W-1:0] corr_mag_q;
  logic                      host_hold;
  logic                      host_ld;
  logic                      host_ld_neg;
  logic     [HOST_MAG_W-1:0] host_ld_mag;
  logic                      host_pend_neg;
  logic     [HOST_MAG_W-1:0] host_pend_mag;
  /* verilator lint_off UNUSEDSIGNAL */  // the sync term is overwritten, never added to
  logic     [SYNC_MAG_W-1:0] sync_pend_mag;
  logic                      sync_pend_neg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctl       = sync_time_ctl_i;
  assign role_free = host_all_regs_i.role == KM_ROLE_FREE;
  assign cc_log2   = host_all_regs_i.cc_log2;
  assign cc_mask   = ~({CYC_W{1'b1}} << cc_log2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= INC_NOM;
    end else if (ctl.rate_vld) begin
      inc_q <= INC_NOM + STEP_W'(ctl.rate_adj);
    end
  end

  // Exact magnitude of the sync correction (two's complement negate), registered once so the
  // negate is off the slew path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_ld_q  <= 1'b0;
      corr_neg_q <= 1'b0;
      corr_mag_q <= '0;
    end else begin
      corr_ld_q <= ctl.corr_vld;
      if (ctl.corr_vld) begin
        corr_neg_q <= ctl.corr[CORR_W-1];
        corr_mag_q <= ctl.corr[CORR_W-1] ? -ctl.corr : ctl.corr;
      end
    end
  end

  // A host write is added to what is left of the host term
  km_time_host_add #(
      .MAG_W(HOST_MAG_W)
  ) u_host_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .we_i      (host_all_regs_i.host_corr_we),
      .value_i   (host_all_regs_i.host_corr),
      .pend_neg_i(host_pend_neg),
      .pend_mag_i(host_pend_mag),
      .hold_o    (host_hold),
      .load_o    (host_ld),
      .load_neg_o(host_ld_neg),
      .load_mag_o(host_ld_mag)
  );

  // Sync term first; it is overwritten by every measurement [S3] and drains within microseconds.
  km_time_slew #(
      .MAG_W(SYNC_MAG_W)
  ) u_slew_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (corr_ld_q),
      .load_neg_i(corr_neg_q),
      .load_mag_i({corr_mag_q, 8'd0}),
      .slew_max_i(host_all_regs_i.slew_max),
      .take_i    (1'b1),
      .busy_o    (sync_busy),
      .neg_o     (sync_pend_neg),
      .mag_o     (sync_pend_mag),
      .amt_vld_o (sync_amt_vld),
      .amt_neg_o (sync_amt_neg),
      .amt_o     (sync_amt)
  );

  km_time_slew #(
      .MAG_W(HOST_MAG_W)
  ) u_slew_host (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (host_ld),
      .load_neg_i(host_ld_neg),
      .load_mag_i(host_ld_mag),
      .slew_max_i(host_all_regs_i.slew_max),
      .take_i    (!sync_busy && !host_hold),
      .busy_o    (host_busy),
      .neg_o     (host_pend_neg),
      .mag_o     (host_pend_mag),
      .amt_vld_o (host_amt_vld),
      .amt_neg_o (host_amt_neg),
      .amt_o     (host_amt)
  );

  // At most one term drains per cycle, so the sum stays within slew_max.
  assign slew_vld = sync_amt_vld || host_amt_vld;
  assign slew_neg = sync_amt_vld ? sync_amt_neg : host_amt_neg;
  assign slew_amt = sync_amt_vld ? sync_amt : host_amt;

  // slew_max < 1 ns and INC >= 1.5 ns, so the step is always positive: time never goes back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= INC_NOM;
    end else if (!slew_vld) begin
      step_q <= inc_q;
    end else if (slew_neg) begin
      step_q <= inc_q - STEP_W'(slew_amt);
    end else begin
      step_q <= inc_q + STEP_W'(slew_amt);
    end
  end

  // ---------------------------------------------------------------- time counter
  // Three-part add: the low part adds the step and registers its carry, the middle (ns[31:8])
  // takes it a cycle later and registers its own, the high part (ns[63:32]) a cycle after that.
  // The low part is delayed twice and the middle once, so {hi_q, mid_dly_q, lo_dly2_q} is
  // consistent every cycle. Reset starts the low part two steps ahead, so time reads 0, 2, 4 ns.
  logic   [ LO_W-1:0] lo_q;
  logic   [ LO_W-1:0] lo_dly_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only 16 of the 24 fraction bits are broadcast
  logic   [ LO_W-1:0] lo_dly2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               carry_q;
  logic   [MID_W-1:0] mid_q;
  logic   [MID_W-1:0] mid_dly_q;
  logic               mid_carry_q;
  logic   [ HI_W-1:0] hi_q;
  logic   [   LO_W:0] lo_sum;
  logic   [  MID_W:0] mid_sum;
  km_ns_t             ns_now;

  assign lo_sum  = {1'b0, lo_q} + {{(LO_W + 1 - STEP_W) {1'b0}}, step_q};
  assign mid_sum = {1'b0, mid_q} + (MID_W + 1)'(carry_q);
  assign ns_now  = {hi_q, mid_dly_q, lo_dly2_q[LO_W-1:FRAC_W]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_q        <= LO_W'(INC_NOM) << 1;
      lo_dly_q    <= LO_W'(INC_NOM);
      lo_dly2_q   <= '0;
      carry_q     <= 1'b0;
      mid_q       <= '0;
      mid_dly_q   <= '0;
      mid_carry_q <= 1'b0;
      hi_q        <= '0;
    end else begin
      lo_q        <= lo_sum[LO_W-1:0];
      carry_q     <= lo_sum[LO_W];
      lo_dly_q    <= lo_q;
      lo_dly2_q   <= lo_dly_q;
      mid_q       <= mid_sum[MID_W-1:0];
      mid_carry_q <= mid_sum[MID_W];
      mid_dly_q   <= mid_q;
      hi_q        <= hi_q + HI_W'(mid_carry_q);
    end
  end

  // ---------------------------------------------------------------- cycle origin and counters
  logic                   origin_set;
  logic       [CYC_W-1:0] origin_ic;
  km_ns_t                 origin_start;
  logic                   origin_apply;  // an origin is taken into the counters this cycle
  logic       [CYC_W-1:0] apply_ic;
  km_ns_t                 apply_start;
  logic                   origin_same;
  logic                   origin_cc_aligned;
  logic                   cycles_clear;
  logic                   coast_start;
  logic                   coast_restart;
  logic                   ic_hit;
  logic                   coast_q;  // sync lost: cycles run on local time until the next origin
  logic                   org_pend_q;  // origin held one cycle behind a coasting restart
  logic       [CYC_W-1:0] org_pend_ic_q;
  km_ns_t                 org_pend_start_q;

  logic                   ic_valid_q;
  logic       [CYC_W-1:0] ic_num_q;
  km_ns_t                 ic_start_q;
  logic                   cc_valid_q;
  logic       [CYC_W-1:0] cc_num_q;
  km_ns_t                 cc_start_q;
  nxt_state_e             nxt_state_q;
  logic       [     32:0] nxt_lo_q;
  logic       [CYC_W-1:0] ic_num_inc_q;
  km_ns_t                 ic_next_q;
  logic                   next_is_cc_q;
  logic       [CYC_W-1:0] cc_num_next_q;

  // Free role: the first integration cycle starts now, once enabled; else the sync engine [S6].
  // SM, SC: a loss of sync keeps the cycles counting on local time (coasting), so a frozen
  // commit still meets its target and the ports keep their cycle; disable clears them.
  always_comb begin
    if (role_free) begin
      origin_set   = host_all_regs_i.en && !ic_valid_q;
      origin_ic    = '0;
      origin_start = ns_now;
      cycles_clear = !host_all_regs_i.en;
      coast_start  = 1'b0;
    end else begin
      origin_set   = ctl.origin_vld;
      origin_ic    = ctl.origin_ic;
      origin_start = ctl.origin_start;
      cycles_clear = !host_all_regs_i.en;
      coast_start  = ctl.origin_clear && ic_valid_q;
    end
  end

  // The first origin after coasting drops both valids for one cycle and is taken in the next,
  // so every unit restarts on the new timeline as it did after a clear.
  assign coast_restart = coast_q && origin_set && !org_pend_q;
  assign origin_apply = org_pend_q || (origin_set && !coast_q);
  assign apply_ic = org_pend_q ? org_pend_ic_q : origin_ic;
  assign apply_start = org_pend_q ? org_pend_start_q : origin_start;

  assign origin_same = ic_valid_q && (apply_ic == ic_num_q) && (apply_start == ic_start_q);
  assign origin_cc_aligned = (apply_ic & cc_mask) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coast_q          <= 1'b0;
      org_pend_q       <= 1'b0;
      org_pend_ic_q    <= '0;
      org_pend_start_q <= '0;
    end else begin
      if (cycles_clear || origin_apply || coast_restart) coast_q <= 1'b0;
      else if (coast_start) coast_q <= 1'b1;
      org_pend_q <= coast_restart && !cycles_clear;
      if (coast_restart) begin
        org_pend_ic_q    <= origin_ic;
        org_pend_start_q <= origin_start;
      end
    end
  end
  assign ic_hit = ic_valid_q && (nxt_state_q == NXT_RDY) && km_time_ge(ns_now, ic_next_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_valid_q <= 1'b0;
      ic_num_q   <= '0;
      ic_start_q <= '0;
      cc_valid_q <= 1'b0;
      cc_num_q   <= '0;
      cc_start_q <= '0;
    end else if (cycles_clear || coast_restart) begin
      ic_valid_q <= 1'b0;
      cc_valid_q <= 1'b0;
    end else if (origin_apply) begin
      ic_valid_q <= 1'b1;
      ic_num_q   <= apply_ic;
      ic_start_q <= apply_start;
      // cc_start is known only on a boundary; elsewhere wait for the next one [S7]
      if (origin_cc_aligned) begin
        cc_valid_q <= 1'b1;
        cc_num_q   <= apply_ic >> cc_log2;
        cc_start_q <= apply_start;
      end else if (!origin_same) begin
        cc_valid_q <= 1'b0;
      end
    end else if (ic_hit) begin
      ic_num_q   <= ic_num_inc_q;
      ic_start_q <= ic_next_q;
      if (next_is_cc_q) begin
        cc_valid_q <= 1'b1;
        cc_num_q   <= cc_num_next_q;
        cc_start_q <= ic_next_q;
      end
    end
  end

  // Next integration-cycle start, a split 64-bit add over two cycles: ic_dur is far longer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nxt_state_q   <= NXT_LO;
      nxt_lo_q      <= '0;
      ic_num_inc_q  <= '0;
      ic_next_q     <= '0;
      next_is_cc_q  <= 1'b0;
      cc_num_next_q <= '0;
    end else if (origin_apply || ic_hit) begin
      nxt_state_q <= NXT_LO;
    end else begin
      case (nxt_state_q)
        NXT_LO: begin
          nxt_lo_q     <= {1'b0, ic_start_q[31:0]} + {1'b0, host_all_regs_i.ic_dur};
          ic_num_inc_q <= ic_num_q + CYC_W'(1);
          nxt_state_q  <= NXT_HI;
        end
        NXT_HI: begin
          ic_next_q     <= {ic_start_q[63:32] + 32'(nxt_lo_q[32]), nxt_lo_q[31:0]};
          next_is_cc_q  <= (ic_num_inc_q & cc_mask) == '0;
          cc_num_next_q <= ic_num_inc_q >> cc_log2;
          nxt_state_q   <= NXT_RDY;
        end
        default: begin
          nxt_state_q <= NXT_RDY;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- broadcast
  km_time_t time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else begin
      time_q.ns <= ns_now;
      time_q.frac <= lo_dly2_q[FRAC_W-1:FRAC_W-16];
      time_q.ic_pulse <= !cycles_clear && !coast_restart && (origin_apply || ic_hit);
      time_q.cc_pulse <= !cycles_clear && !coast_restart &&
          ((origin_apply && origin_cc_aligned) || (ic_hit && next_is_cc_q));
      time_q.sync_ok <= role_free || ctl.sync_ok;
    end
  end

  always_comb begin
    time_all_time_o          = time_q;
    time_all_time_o.ic_valid = ic_valid_q;
    time_all_time_o.ic_num   = ic_num_q;
    time_all_time_o.ic_start = ic_start_q;
    time_all_time_o.cc_valid = cc_valid_q;
    time_all_time_o.cc_num   = cc_num_q;
    time_all_time_o.cc_start = cc_start_q;
  end

endmodule
