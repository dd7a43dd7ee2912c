// Random run of km_sch_held with the formal properties as concurrent SVA: bursts of inserts
// with tied dispatch times, free-by times in and out of list order, pops, the watched entry inserted
// again and again, resets mid-run.
`timescale 1ns / 1ps
module tb_sch_held_sva;
  import km_pkg::*;
  import km_sch_pkg::*;

  localparam int HELD_N = 4;
  localparam int CNT_W = $clog2(HELD_N + 1);
  localparam int CYCLES = 200_000;
  localparam int WATCHDOG_CYCLES = CYCLES + 50_000;  // the last epoch may overrun CYCLES

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     ins_vld_i;
  held_t                    ins_i;
  logic                     pop_i;
  logic        [ CNT_W-1:0] cnt_o;
  logic                     head_vld_o;
  held_t                    head_o;
  logic                     g_res_vld_o;
  tcmp_t                    g_res_t_o;
  logic                     g_pre_vld_o;
  tcmp_t                    g_pre_t_o;
  logic                     g_all_vld_o;
  tcmp_t                    g_all_t_o;
  logic        [HELD_N-1:0] pcf_vld_o;
  tcmp_t       [HELD_N-1:0] pcf_t_o;
  tcmp_t                    win_base;
  held_t                    watch;

  int unsigned              seed;
  longint                   cycles = 0;
  longint                   inserts = 0;
  longint                   pops = 0;
  longint                   full_cycles = 0;
  longint                   watch_inserts = 0;
  longint                   resets = 0;
  longint                   res_not_first = 0;  // cycles a later entry holds the RESERVE guard
  longint                   pre_not_first = 0;
  int unsigned              pop_pct = 40;  // percent of cycles a held head leaves, per epoch

  always #1 clk = ~clk;

  km_sch_held #(
      .HELD_N(HELD_N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ins_vld_i  (ins_vld_i),
      .ins_i      (ins_i),
      .pop_i      (pop_i),
      .cnt_o      (cnt_o),
      .head_vld_o (head_vld_o),
      .head_o     (head_o),
      .g_res_vld_o(g_res_vld_o),
      .g_res_t_o  (g_res_t_o),
      .g_pre_vld_o(g_pre_vld_o),
      .g_pre_t_o  (g_pre_t_o),
      .g_all_vld_o(g_all_vld_o),
      .g_all_t_o  (g_all_t_o),
      .pcf_vld_o  (pcf_vld_o),
      .pcf_t_o    (pcf_t_o)
  );

  km_sch_held_fv #(
      .HELD_N(HELD_N)
  ) u_fv (
      .clk        (clk),
      .rst_n      (rst_n),
      .win_base   (win_base),
      .watch      (watch),
      .ins_vld_i  (ins_vld_i),
      .ins_i      (ins_i),
      .pop_i      (pop_i),
      .cnt_o      (cnt_o),
      .head_vld_o (head_vld_o),
      .head_o     (head_o),
      .g_res_vld_o(g_res_vld_o),
      .g_res_t_o  (g_res_t_o),
      .g_pre_vld_o(g_pre_vld_o),
      .g_pre_t_o  (g_pre_t_o),
      .g_all_vld_o(g_all_vld_o),
      .g_all_t_o  (g_all_t_o),
      .pcf_vld_o  (pcf_vld_o),
      .pcf_t_o    (pcf_t_o),
      .ent_q      (u_dut.ent_q),
      .vld_q      (u_dut.vld_q)
  );

  localparam tcmp_t HALF_RANGE = tcmp_t'(1) << (TCMP_W - 1);

  // Few distinct offsets from the window base so that equal times are common, some at the far
  // end of the window, some anywhere in it.
  function automatic tcmp_t random_time();
    tcmp_t offset;
    case ($urandom % 4)
      0: offset = tcmp_t'($urandom % 4);
      1: offset = tcmp_t'(100 + $urandom % 3);
      2: offset = HALF_RANGE - tcmp_t'(1 + $urandom % 2);
      default: offset = tcmp_t'({$urandom, $urandom}) & (HALF_RANGE - 1'b1);
    endcase
    return win_base + offset;
  endfunction

  // A free-by time: the entry's own dispatch, a little after it, or anywhere in the window (also
  // before the dispatch, so that a later entry may hold the earliest one).
  function automatic tcmp_t random_free_by(tcmp_t t);
    tcmp_t after;
    after = t + tcmp_t'($urandom % 200);
    case ($urandom % 4)
      0: return t;
      1: return (after - win_base < HALF_RANGE) ? after : t;
      default: return random_time();
    endcase
  endfunction

  function automatic held_t random_entry();
    held_t e;
    e       = held_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    e.t     = random_time();
    e.res.vld = ($urandom % 4) != 0;  // the random fill above may not reach the top fields
    e.pre.vld = ($urandom % 4) != 0;
    e.res.t = random_free_by(e.t);
    e.pre.t = random_free_by(e.t);
    return e;
  endfunction

  function automatic tcmp_t clamp(tcmp_t t, tcmp_t lo, tcmp_t hi);
    if (t - win_base < lo) return win_base + lo;
    if (t - win_base > hi) return win_base + hi;
    return t;
  endfunction

  // Free-by times rise along a table: clamp the entry's between those of the held TT entries
  // staged before it (at or before its dispatch) and after it.
  function automatic held_t fit_free_by(held_t e);
    tcmp_t res_lo = '0, res_hi = HALF_RANGE - 1'b1, pre_lo = '0, pre_hi = HALF_RANGE - 1'b1;
    if (e.is_pcf) return e;
    for (int i = 0; i < HELD_N; i++) begin
      held_t h;
      logic staged_first;  // h leaves before e
      h = u_dut.ent_q[i];
      staged_first = (h.t - win_base) <= (e.t - win_base);
      if (u_dut.vld_q[i] && !h.is_pcf && h.res.vld) begin
        if (staged_first && (h.res.t - win_base > res_lo)) res_lo = h.res.t - win_base;
        if (!staged_first && (h.res.t - win_base < res_hi)) res_hi = h.res.t - win_base;
      end
      if (u_dut.vld_q[i] && !h.is_pcf && h.pre.vld) begin
        if (staged_first && (h.pre.t - win_base > pre_lo)) pre_lo = h.pre.t - win_base;
        if (!staged_first && (h.pre.t - win_base < pre_hi)) pre_hi = h.pre.t - win_base;
      end
    end
    if (e.res.vld) e.res.t = clamp(e.res.t, res_lo, res_hi);
    if (e.pre.vld) e.pre.t = clamp(e.pre.t, pre_lo, pre_hi);
    return e;
  endfunction

  // Drive between edges: insert only with room (or with a pop), pop only a held head, free-by
  // times rising.
  always @(negedge clk) begin
    logic pop;
    cycles++;
    if (!rst_n) begin
      ins_vld_i <= 1'b0;
      pop_i     <= 1'b0;
    end else begin
      pop = head_vld_o && (($urandom % 100) < pop_pct);
      pop_i <= pop;
      ins_vld_i <= (($urandom % 100) < 55) && ((int'(cnt_o) < HELD_N) || pop);
      ins_i <= ($urandom % 8 == 0 && fit_free_by(watch) == watch) ? watch
          : fit_free_by(random_entry());
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ins_vld_i) inserts++;
      if (ins_vld_i && (ins_i == watch)) watch_inserts++;
      if (pop_i) pops++;
      if (int'(cnt_o) == HELD_N) full_cycles++;
      if (u_fv.res_not_first) res_not_first++;
      if (u_fv.pre_not_first) pre_not_first++;
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  task automatic new_epoch();
    // the window and the watched entry change only while the list is in reset
    win_base = tcmp_t'({$urandom, $urandom});
    watch = random_entry();
    watch.t = win_base + tcmp_t'($urandom % 4);
    watch.res.t = random_free_by(watch.t);
    watch.pre.t = random_free_by(watch.t);
    pop_pct = 15 + $urandom % 70;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    new_epoch();
    // an edge on the reset from random initial state, so asynchronous-reset flops see it
    rst_n = 1'b1;
    #0.001;
    rst_n = 1'b0;
    #10;
    rst_n = 1'b1;
    while (cycles < CYCLES) begin
      #(2 * (1000 + $urandom % 20000));
      // reset in the middle of traffic, between edges
      #0.5;
      rst_n = 1'b0;
      resets++;
      new_epoch();
      #(3 + $urandom % 5);
      rst_n = 1'b1;
    end
    $display("inserts %0d (watched entry %0d), pops %0d, cycles full %0d, resets %0d", inserts,
             watch_inserts, pops, full_cycles, resets);
    $display("cycles the guard comes from a later TT entry: RESERVE %0d, PREEMPT %0d",
             res_not_first, pre_not_first);
    if (full_cycles == 0 || watch_inserts == 0 || resets == 0 || res_not_first == 0 ||
        pre_not_first == 0) begin
      $display("TEST FAILED: a cover point was not hit");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
