// Integration on the best IN: a window opened by the first IN with a counted membership bit holds
// the IN with the highest key, then the origin is set from it, one cycle caught up if passed.
module km_sync_integ
  import km_pkg::*;
  import km_sync_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  km_time_t          time_i,
    input  logic       [31:0] ic_dur_i,
    input  logic       [31:0] expected_pit_i,
    input  logic       [31:0] win_i,           // clamped INT_WINDOW
    input  logic       [31:0] win_max_i,       // the bound: a whole cycle less the margin
    input  logic              full_i,          // the next window is the bound
    input  logic              open_ok_i,       // integrating state, no restart
    input  logic              restart_i,       // drop an origin in flight
    input  logic              eval_vld_i,
    input  sync_eval_t        eval_i,
    output logic              busy_o,          // an IN opens or holds the window
    output logic              done_o,          // window closed: integrate now
    output logic              open_o,          // window open (checker)
    output logic              org_vld_o,
    output logic       [31:0] org_ic_o,
    output km_ns_t            org_start_o
);

  typedef logic [MEMB_CNT_W+7:0] key_t;

  // ---------------------------------------------------------------- window and candidate
  logic             rx_cand;
  logic             open_q;
  logic             win_zero_q;
  logic      [31:0] win_q;
  logic      [31:0] first_lo_q;  // local time at the comparison stage of the first candidate
  logic      [31:0] elapsed_q;
  logic             elapsed_vld_q;
  logic             past_q;
  logic             past_vld_q;
  sync_pcf_t        cand_q;
  logic             close;
  logic             clear;

  assign rx_cand = eval_vld_i && (eval_i.pcf.pcf_type == PCF_IN) && (eval_i.pcf.cnt != '0)
      && open_ok_i;
  // the elapsed-time compare lags two cycles: an IN compared once it shows is excluded
  assign close = open_q && open_ok_i && (win_zero_q || (past_vld_q && past_q));
  assign clear = !open_ok_i || close;
  assign busy_o = open_q || rx_cand;
  assign done_o = close;
  assign open_o = open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      win_zero_q    <= 1'b0;
      win_q         <= '0;
      first_lo_q    <= '0;
      elapsed_q     <= '0;
      elapsed_vld_q <= 1'b0;
      past_q        <= 1'b0;
      past_vld_q    <= 1'b0;
    end else begin
      elapsed_q     <= time_i.ns[31:0] - first_lo_q;  // modulo 2^32: the window is shorter
      past_q        <= elapsed_q > win_q;
      elapsed_vld_q <= open_q && !clear;
      past_vld_q    <= elapsed_vld_q && open_q && !clear;
      if (clear) begin
        open_q <= 1'b0;
      end else if (rx_cand && !open_q) begin
        open_q     <= 1'b1;
        first_lo_q <= time_i.ns[31:0];
        win_q      <= full_i ? win_max_i : win_i;
        win_zero_q <= (full_i ? win_max_i : win_i) == '0;
      end
    end
  end

  // datapath, qualified by open_q
  always_ff @(posedge clk) begin
    if (!clear && rx_cand && (!open_q || sync_in_key(
            eval_i.pcf.cnt, eval_i.pcf.prio
        ) > key_t'(sync_in_key(
            cand_q.cnt, cand_q.prio
        )))) begin
      cand_q <= eval_i.pcf;
    end
  end

  // ---------------------------------------------------------------- origin [S6]
  // o1: start = perm - expected_pit, low half; o2: high half, time since start, start + ic_dur
  // low half; o3: a wholly passed cycle moves the origin on by one (no divide, no loop)
  logic          o1_vld_q;
  logic   [31:0] o1_lo_q;
  logic          o1_borrow_q;
  logic   [31:0] o1_hi_q;
  logic   [31:0] o1_ic_q;
  logic          o2_vld_q;
  km_ns_t        o2_start_q;
  logic   [31:0] o2_since_q;
  logic   [31:0] o2_next_lo_q;
  logic          o2_carry_q;
  logic   [31:0] o2_ic_q;
  logic          behind;

  assign behind = o2_since_q >= ic_dur_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o1_vld_q  <= 1'b0;
      o2_vld_q  <= 1'b0;
      org_vld_o <= 1'b0;
    end else begin
      o1_vld_q  <= close && !restart_i;
      o2_vld_q  <= o1_vld_q && !restart_i;
      org_vld_o <= o2_vld_q && !restart_i;
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      {o1_borrow_q, o1_lo_q} <= {1'b0, cand_q.perm_ns[31:0]} - {1'b0, expected_pit_i};
      o1_hi_q <= cand_q.perm_ns[63:32];
      o1_ic_q <= cand_q.ic;
    end
    if (o1_vld_q) begin
      o2_start_q <= {o1_hi_q - 32'(o1_borrow_q), o1_lo_q};
      o2_since_q <= time_i.ns[31:0] - o1_lo_q;
      {o2_carry_q, o2_next_lo_q} <= {1'b0, o1_lo_q} + {1'b0, ic_dur_i};
      o2_ic_q <= o1_ic_q;
    end
    if (o2_vld_q) begin
      org_start_o <= behind ? {o2_start_q[63:32] + 32'(o2_carry_q), o2_next_lo_q} : o2_start_q;
      org_ic_o    <= o2_ic_q + 32'(behind);
    end
  end

  // only local time and the key, point and cycle of a PCF are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{time_i, eval_i, cand_q};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
