// Preemption of km_tt_sched [T8]: tracks the last lower frame started and aborts it early enough
// that its rest is streamed and discarded, /E/ /T/ and the IFG are out and the PREEMPT frame is
// staged before dispatch; marks aborted queues as restarting under the reservation rule; holds
// lower starts until an aborted frame is back at the head of its queue.
module km_sch_preempt
  import km_pkg::*;
  import km_sch_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run_i,
    input  km_rate_e                 rate_i,
    input  tcmp_t                    line_now_i,
    input  guard_t                   guard_pre_i,     // earliest PREEMPT free-by time
    input  guard_t                   guard_res_i,     // earliest RESERVE free-by time
    input  logic                     start_i,         // a lower frame starts
    input  logic     [  LOWER_W-1:0] start_idx_i,
    input  tcmp_t                    start_end_i,     // its projected line end, lane pad included
    input  logic                     hold_off_i,      // a frame start is decided now
    input  logic                     sop_i,           // the started frame's sop to the MAC
    input  km_cell_t                 sop_head_i,
    input  logic                     done_vld_i,      // done of a lower frame
    input  logic     [  LOWER_W-1:0] done_idx_i,
    input  km_cell_t                 done_head_i,
    input  logic                     done_aborted_i,
    input  logic     [NUM_LOWER-1:0] head_vld_i,      // queue heads, and judged stable
    input  logic     [NUM_LOWER-1:0] head_stable_i,
    output logic                     abort_go_o,      // the abort is decided this cycle
    output logic                     abort_o,         // to the MAC, one cycle later
    output tcmp_t                    line_tail_o,     // line free after an abort now
    output logic     [NUM_LOWER-1:0] restart_o,
    output logic                     lower_hold_o     // no lower frame may start
);

  localparam int TRIG_PIPE = 5;  // cycles from a frame start until its trigger is valid
  localparam int AGE_W = $clog2(TRIG_PIPE + 1);

  // ---------------------------------------------------------------- tracked frame
  logic                     rec_vld_q;
  logic     [  LOWER_W-1:0] rec_idx_q;
  tcmp_t                    rec_end_q;
  km_cell_t                 rec_head_q;
  km_rate_e                 rec_rate_q;
  logic                     rec_sop_q;  // its sop reached the MAC, so an abort can target it
  logic                     rec_aborted_q;
  logic     [    AGE_W-1:0] rec_age_q;
  logic                     rec_done;
  logic                     abort_go;
  logic                     abort_q;
  logic     [NUM_LOWER-1:0] restart_q;

  // ---------------------------------------------------------------- trigger
  // The rest of the frame goes to the MAC at up to one beat per cycle, 8 bytes per 2 ns, so
  // its stream time is (rec_end - line_now) / (4 x byte time): x 5/16 at 10G, 1/32 at 1G,
  // 1/320 at 100M, here about 10 % over for buffer gaps. The abort fires once
  //   line_now + abort tail + stream time + margins >= PREEMPT dispatch.
  logic     [    LAT_W-1:0] rem_s1_q;
  km_rate_e                 rate_s1_q;
  logic     [    LAT_W-1:0] part_a_s2_q;
  logic     [    LAT_W-1:0] part_b_s2_q;
  km_rate_e                 rate_s2_q;
  logic     [    LAT_W-1:0] lead_s3_q;
  tcmp_t                    line_trig_q;
  tcmp_t                    line_tail_q;
  logic                     pre_overlap_q;  // the frame crosses a PREEMPT or RESERVE guard
  logic                     cut_due_q;
  tcmp_t                    rem_diff;

  assign rem_diff = rec_end_q - line_now_i;

  // A frame started to be cut for a PREEMPT is cut for the RESERVE behind it if that PREEMPT
  // frame goes away (empty pop, sync loss): the reservation still holds. A frame that never
  // crossed a PREEMPT guard fitted its RESERVE guard at the start and is not cut for it.
  logic pre_cross;
  logic res_cross;
  logic pre_due;
  logic res_due;
  logic rec_pre_q;  // the tracked frame has crossed a PREEMPT guard since its start
  logic res_cut;

  assign pre_cross = guard_pre_i.vld && !t_ge(guard_pre_i.t, rec_end_q);
  assign res_cross = guard_res_i.vld && !t_ge(guard_res_i.t, rec_end_q);
  assign res_cut   = res_cross && (rec_pre_q || pre_cross);
  assign pre_due   = t_ge(line_trig_q, guard_pre_i.t);
  assign res_due   = t_ge(line_trig_q, guard_res_i.t);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_s1_q      <= '0;
      rate_s1_q     <= KM_RATE_10G;
      part_a_s2_q   <= '0;
      part_b_s2_q   <= '0;
      rate_s2_q     <= KM_RATE_10G;
      lead_s3_q     <= '0;
      line_trig_q   <= '0;
      line_tail_q   <= '0;
      pre_overlap_q <= 1'b0;
      cut_due_q     <= 1'b0;
    end else begin
      // negative: the frame is projected done; larger than any frame: saturate
      if (rem_diff[TCMP_W-1]) begin
        rem_s1_q <= '0;
      end else if (rem_diff[TCMP_W-2:LAT_W] != '0) begin
        rem_s1_q <= '1;
      end else begin
        rem_s1_q <= rem_diff[LAT_W-1:0];
      end
      rate_s1_q <= rec_rate_q;
      rate_s2_q <= rate_s1_q;
      case (rate_s1_q)
        KM_RATE_1G: begin
          part_a_s2_q <= rem_s1_q >> 5;
          part_b_s2_q <= rem_s1_q >> 8;
        end
        KM_RATE_100M: begin
          part_a_s2_q <= (rem_s1_q >> 9) + (rem_s1_q >> 10);
          part_b_s2_q <= (rem_s1_q >> 11) + (rem_s1_q >> 13);
        end
        default: begin
          part_a_s2_q <= (rem_s1_q >> 2) + (rem_s1_q >> 4);
          part_b_s2_q <= rem_s1_q >> 5;
        end
      endcase
      lead_s3_q <= part_a_s2_q + part_b_s2_q +
                   (ABORT_TAIL_NS[rate_s2_q] + LAT_W'(ABORT_EARLY_NS + STREAM_LAT_NS));
      line_trig_q <= line_now_i + tcmp_t'(lead_s3_q);
      line_tail_q <= line_now_i + tcmp_t'(ABORT_TAIL_NS[rec_rate_q]);
      pre_overlap_q <= pre_cross || res_cut;
      cut_due_q <= (pre_cross && pre_due) || (res_cut && res_due);
    end
  end

  // No abort for a frame whose done arrives now (it has left the line), before its sop is at
  // the MAC (it would be ignored), or while another start is being decided.
  assign rec_done = done_vld_i && rec_sop_q && done_idx_i == rec_idx_q && done_head_i == rec_head_q;
  assign abort_go = rec_vld_q && rec_sop_q && !rec_aborted_q && (rec_age_q == AGE_W'(TRIG_PIPE))
                    && pre_overlap_q && cut_due_q && !hold_off_i && !rec_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_vld_q     <= 1'b0;
      rec_idx_q     <= '0;
      rec_end_q     <= '0;
      rec_head_q    <= '0;
      rec_rate_q    <= KM_RATE_10G;
      rec_sop_q     <= 1'b0;
      rec_aborted_q <= 1'b0;
      rec_age_q     <= '0;
      rec_pre_q     <= 1'b0;
      abort_q       <= 1'b0;
    end else begin
      abort_q <= abort_go;
      if (start_i) begin
        rec_vld_q     <= 1'b1;
        rec_idx_q     <= start_idx_i;
        rec_end_q     <= start_end_i;
        rec_rate_q    <= rate_i;
        rec_sop_q     <= 1'b0;
        rec_aborted_q <= 1'b0;
        rec_age_q     <= '0;
        rec_pre_q     <= 1'b0;
      end else begin
        if (rec_vld_q && pre_cross) begin
          rec_pre_q <= 1'b1;
        end
        if (rec_done) begin
          rec_vld_q <= 1'b0;
        end else if (abort_go) begin
          rec_aborted_q <= 1'b1;
        end
        if (rec_age_q != AGE_W'(TRIG_PIPE)) begin
          rec_age_q <= rec_age_q + AGE_W'(1);
        end
        if (sop_i && rec_vld_q) begin
          rec_sop_q  <= 1'b1;
          rec_head_q <= sop_head_i;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= '0;
    end else begin
      for (int c = 0; c < NUM_LOWER; c++) begin
        if (done_vld_i && done_aborted_i && done_idx_i == LOWER_W'(c)) begin
          restart_q[c] <= 1'b1;
        end else if (hold_off_i && start_idx_i == LOWER_W'(c)) begin
          // the aborted head restarts or is dropped (HOL): the rule ends with it [T8]
          restart_q[c] <= 1'b0;
        end
      end
    end
  end

  // The buffer puts an aborted frame back at the head of its queue after its done and hides
  // that head meanwhile, from the cycle after the done. No lower frame starts from the abort
  // until that head shows again and is stable, so the frame behind it cannot pass it and no
  // lower class goes ahead of it; a done without abort or a stopped channel ends the wait.
  logic               requeue_wait_q;
  logic [LOWER_W-1:0] requeue_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requeue_wait_q <= 1'b0;
      requeue_idx_q  <= '0;
    end else if (rec_done && rec_aborted_q && done_aborted_i) begin
      requeue_wait_q <= run_i;
      requeue_idx_q  <= rec_idx_q;
    end else if (!run_i || (head_vld_i[requeue_idx_q] && head_stable_i[requeue_idx_q])) begin
      requeue_wait_q <= 1'b0;
    end
  end

  assign lower_hold_o = (rec_vld_q && rec_aborted_q) || requeue_wait_q;
  assign abort_go_o   = abort_go;
  assign abort_o      = abort_q;
  assign line_tail_o  = line_tail_q;
  assign restart_o    = restart_q;

endmodule
