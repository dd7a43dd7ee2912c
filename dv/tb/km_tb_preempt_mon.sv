// Preemption window monitor, one per channel: for each abort, the aborted frame's stream end, its
// done and its requeued head, and the lower decisions due or taken in between, to the C side.
module km_tb_preempt_mon
  import km_pkg::*;
  import km_sch_pkg::*;
  import km_tb_dpi_pkg::*;
#(
    parameter int CH = 0
) (
    input logic                           clk,
    input logic                           rst_n,
    // scheduler to MAC, MAC to scheduler and buffer, buffer to scheduler (km_top nets)
    input logic                           beat_vld,
    input logic                           beat_rdy,
    input km_beat_t                       beat,
    input km_txmeta_t                     meta,
    input logic                           abort,
    input logic                           done_vld,
    input km_txdone_t                     done,
    input km_qhead_t      [NUM_LOWER-1:0] qhead,
    input logic                           pop_rsp_vld,
    input km_tt_pop_rsp_t                 pop_rsp,
    // the scheduler's lower-decision terms (units/sched.rst, decision), the hold left out
    input logic                           decide,
    input logic                           go_held,
    input logic                           go_drop,
    input logic                           go_lower,
    input logic           [  LOWER_W-1:0] pick,
    input logic                           lower_room,
    input logic                           run_arb,
    input logic           [NUM_LOWER-1:0] cand_stable,
    input logic           [NUM_LOWER-1:0] fit,
    input logic           [NUM_LOWER-1:0] commit_fit,
    input logic           [NUM_LOWER-1:0] preempt_fit,
    input logic           [NUM_LOWER-1:0] hol_exp,
    input logic                           paused
);
  // one cut at a time: with the hold, the next abort comes only after the cut frame is sent again
  bit open_q;  // an abort seen, its report not yet made
  bit end_seen, done_seen, aborted;
  bit streaming;  // a lower frame's beats are going to the MAC
  int stream_q;  // its queue and first cell, or the last lower frame's
  km_cell_t stream_head;
  int q;  // the cut frame's queue and first cell
  km_cell_t head;
  real t_abort, t_end, t_done, t_miss, t_due, t_dec;
  int due_cycles, decided, dec_pick, shown_cycles;
  km_qhead_t shown_head;
  logic [NUM_LOWER-1:0] ok;  // a lower head the scheduler may take but for the hold
  int best;  // the queue it would pick: RC0 first

  always_comb begin
    best = -1;
    for (int c = NUM_LOWER - 1; c >= 0; c--) begin
      ok[c] = run_arb && qhead[c].vld && cand_stable[c] && fit[c] && commit_fit[c] &&
              preempt_fit[c] && !hol_exp[c] && !(c == BE_IDX && paused);
      if (ok[c]) best = c;
    end
  end

  // sampled at the edge: the values of the cycle that ends there, as the block's flops see them
  always @(posedge clk) begin
    automatic bit eop_now = beat_vld && beat_rdy && beat.eop;
    automatic bit stable_now;  // the cut frame's head is back and judged stable
    if (!rst_n || !run_arb) begin
      open_q = 1'b0;
      streaming = 1'b0;
    end else if (open_q) begin
      // the cut frame's head, from the cycle after its done: hidden, then shown again and judged
      // once unchanged for SETTLE cycles and in the decision cycle (units/sched.rst, decision)
      if (done_seen) begin
        if (!qhead[q].vld) shown_cycles = 0;
        else if (shown_cycles == 0 || qhead[q] != shown_head) shown_cycles = 1;
        else shown_cycles++;
        shown_head = qhead[q];
      end
      stable_now = done_seen && shown_cycles > SETTLE;
      if (go_lower && !stable_now) begin
        if (decided == 0) begin
          dec_pick = int'(pick);
          t_dec = dut_now();
        end
        decided++;
      end
      // a decision on the cut frame's queue due, from the cycle after its stream end to its
      // done, that only the hold stops
      if (end_seen && !done_seen && decide && !go_held && !go_drop && lower_room && best == q) begin
        if (due_cycles == 0) t_due = dut_now();
        due_cycles++;
      end
      // the last empty TT pop up to the done: a PREEMPT entry gone, its guard with it
      if (!done_seen && pop_rsp_vld && !pop_rsp.hit) t_miss = dut_now();
      if (!end_seen && streaming && eop_now) begin
        end_seen = 1'b1;
        t_end = dut_now();
      end
      // at 10G the done can come before the stream end; dones of earlier frames pass
      if (!done_seen && done_vld && int'(done.src) == int'(KM_SRC_RC0) + q && done.head == head)
      begin
        done_seen = 1'b1;
        aborted = done.aborted;
        t_done = dut_now();
        shown_cycles = 0;
      end
      // a done without abort (the MAC found the frame's FCS out) ends the wait at once
      if (end_seen && done_seen && (!aborted || stable_now)) begin
        km_tb_preempt_window(CH, q, t_abort, t_end, aborted ? t_done : -1.0, t_miss, dut_now(),
                             t_due, due_cycles, decided, dec_pick, t_dec);
        open_q = 1'b0;
      end
    end else if (abort) begin
      open_q = 1'b1;
      t_abort = dut_now();
      q = stream_q;
      head = stream_head;
      // the abort aims at the lower frame on the stream, or at the last one if its stream has
      // already ended
      end_seen = !(streaming && !eop_now);
      t_end = t_abort;
      done_seen = 1'b0;
      t_miss = -1.0;
      t_due = -1.0;
      t_dec = -1.0;
      due_cycles = 0;
      decided = 0;
      dec_pick = -1;
    end
    if (beat_vld && beat_rdy && beat.sop) begin
      streaming = !beat.eop && meta.src >= KM_SRC_RC0 && meta.src <= KM_SRC_BE;
      if (meta.src >= KM_SRC_RC0 && meta.src <= KM_SRC_BE) begin
        stream_q = int'(meta.src) - int'(KM_SRC_RC0);
        stream_head = meta.head;
      end
    end else if (eop_now) begin
      streaming = 1'b0;
    end
  end
endmodule
