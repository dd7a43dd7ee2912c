// Acceptance-window tracker of one channel: NUM_WIN window registers compared in parallel with
// the SFD time of each frame [R8]; a window closes when it takes its frame [R6].
module km_ing_win
  import km_pkg::*;
  import km_ing_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       cc_valid_i,
    input  ing_tcmp_t  now_i,
    input  km_rate_e   rate_i,        // port rate, active bank
    input  logic       transition_i,  // TRANSITION after a swap: the old rate's frames still arrive
    // next window from the table walker
    input  logic       nxt_vld_i,
    input  ing_win_t   nxt_i,
    output logic       nxt_rdy_o,
    // compare stage (s1): every frame start
    input  logic       chk_vld_s1_i,
    input  ing_tcmp_t  chk_sfd_s1_i,
    input  km_vl_idx_t chk_vl_s1_i,
    // decision stage (s2): take the matching window for an accepted TT frame
    input  logic       take_s2_i,
    output logic       hit_s2_o
);

  // A frame is checked some time after its SFD (PHY FIFO, MAC delay, beat assembly), longest at
  // 100 Mbit/s. A window is kept this long past its close unless a later frame retires it first.
  localparam int RETIRE_LAG_10G_NS = 128;
  localparam int RETIRE_LAG_1G_NS = 512;
  localparam int RETIRE_LAG_100M_NS = 4096;

  ing_win_t                win_q                                                    [NUM_WIN];
  logic      [NUM_WIN-1:0] win_vld_q;
  logic      [NUM_WIN-1:0] loaded_q;  // slot content changed after the last compare
  logic      [NUM_WIN-1:0] hit_q;
  logic      [NUM_WIN-1:0] past_q;
  logic      [NUM_WIN-1:0] expired_q;
  logic                    chk_s2_q;
  ing_tcmp_t               now_lag_q;
  logic                    nxt_due_q;
  logic                    nxt_stale_q;

  function automatic ing_tcmp_t lag_of(km_rate_e rate);
    unique case (rate)
      KM_RATE_1G:   return ing_tcmp_t'(RETIRE_LAG_1G_NS);
      KM_RATE_100M: return ing_tcmp_t'(RETIRE_LAG_100M_NS);
      default:      return ing_tcmp_t'(RETIRE_LAG_10G_NS);
    endcase
  endfunction

  // The lag follows the configured rate, not the last frame's, so the first frame at a new rate
  // finds its window; during TRANSITION the slower of the old and new rates sets it.
  km_rate_e  rate_last_q;
  km_rate_e  rate_old_q;
  km_rate_e  rate_old_now;
  ing_tcmp_t lag_new;
  ing_tcmp_t lag_old;
  ing_tcmp_t retire_lag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_last_q <= KM_RATE_10G;
      rate_old_q  <= KM_RATE_10G;
    end else if (rate_i != rate_last_q) begin
      rate_last_q <= rate_i;
      rate_old_q  <= rate_last_q;
    end
  end

  // the swap raises transition_i in the cycle the rate changes: the old rate is rate_last_q then
  assign rate_old_now = (rate_i != rate_last_q) ? rate_last_q : rate_old_q;
  assign lag_new = lag_of(rate_i);
  assign lag_old = transition_i ? lag_of(rate_old_now) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retire_lag_q <= ing_tcmp_t'(RETIRE_LAG_10G_NS);
    else retire_lag_q <= (lag_old > lag_new) ? lag_old : lag_new;
  end

  // ---------------------------------------------------------------- compares, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q       <= '0;
      past_q      <= '0;
      expired_q   <= '0;
      chk_s2_q    <= 1'b0;
      now_lag_q   <= '0;
      nxt_due_q   <= 1'b0;
      nxt_stale_q <= 1'b0;
    end else begin
      chk_s2_q  <= chk_vld_s1_i;
      now_lag_q <= now_i - retire_lag_q;
      for (int i = 0; i < NUM_WIN; i++) begin
        hit_q[i] <= win_vld_q[i] && (win_q[i].vl == chk_vl_s1_i) && km_time_ge(
            km_ns_t'(chk_sfd_s1_i), km_ns_t'(win_q[i].open_ns)
        ) && !km_time_ge(
            km_ns_t'(chk_sfd_s1_i), km_ns_t'(win_q[i].close_ns)
        );
        past_q[i] <= win_vld_q[i] && km_time_ge(
            km_ns_t'(chk_sfd_s1_i), km_ns_t'(win_q[i].close_ns)
        );
        expired_q[i] <= win_vld_q[i] && km_time_ge(
            km_ns_t'(now_lag_q), km_ns_t'(win_q[i].close_ns)
        );
      end
      // the walker holds nxt until taken, so a flag computed on last cycle's value is current
      nxt_due_q <= nxt_vld_i && !nxt_rdy_o && km_time_ge(km_ns_t'(now_i), km_ns_t'(nxt_i.open_ns));
      nxt_stale_q <= nxt_vld_i && !nxt_rdy_o && km_time_ge(
          km_ns_t'(now_lag_q), km_ns_t'(nxt_i.close_ns)
      );
    end
  end

  // ---------------------------------------------------------------- decisions
  logic [NUM_WIN-1:0] hit_s2;
  logic [NUM_WIN-1:0] take_vec;
  logic [NUM_WIN-1:0] clear_vec;
  logic [NUM_WIN-1:0] load_vec;
  logic [NUM_WIN-1:0] free_vec;
  logic               load;

  assign hit_s2   = hit_q & win_vld_q & ~loaded_q;
  assign hit_s2_o = |hit_s2;
  assign free_vec = ~win_vld_q;

  always_comb begin
    take_vec = '0;
    for (int i = NUM_WIN - 1; i >= 0; i--) begin
      if (hit_s2[i]) take_vec = NUM_WIN'(1) << i;  // lowest matching slot
    end
    if (!take_s2_i) take_vec = '0;
  end

  always_comb begin
    load_vec = '0;
    for (int i = NUM_WIN - 1; i >= 0; i--) begin
      if (free_vec[i]) load_vec = NUM_WIN'(1) << i;
    end
    if (!(nxt_due_q && !nxt_stale_q && cc_valid_i)) load_vec = '0;
  end

  assign load = |load_vec;
  // a stale entry is dropped unloaded; with no cycle origin nothing is kept
  assign nxt_rdy_o = load || (nxt_vld_i && (nxt_stale_q || !cc_valid_i));

  assign clear_vec = take_vec | (chk_s2_q ? (past_q & ~loaded_q) : '0) | (expired_q & ~loaded_q)
      | {NUM_WIN{!cc_valid_i}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_vld_q <= '0;
      loaded_q  <= '0;
    end else begin
      win_vld_q <= (win_vld_q & ~clear_vec) | load_vec;
      loaded_q  <= load_vec;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_WIN; i++) begin
      if (load_vec[i]) win_q[i] <= nxt_i;
    end
  end

endmodule
