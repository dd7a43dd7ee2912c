// Head-of-line timers of km_tt_sched [T8]: per lower queue, a head that waits longer than
// hol_timeout is marked for a drop; a start or an abort of that queue's frame restarts it.
module km_sch_hol
  import km_pkg::*;
  import km_sch_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      run_i,
    input  logic      [         31:0] timeout_i,     // 0: off
    input  tcmp_t                     now_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the valid bits only
    input  km_qhead_t [NUM_LOWER-1:0] qhead_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      start_i,       // frame start or drop
    input  logic      [  LOWER_W-1:0] start_idx_i,
    input  logic                      abort_done_i,  // an aborted frame's done
    input  logic      [  LOWER_W-1:0] abort_idx_i,
    output logic      [NUM_LOWER-1:0] expired_o
);

  logic  [NUM_LOWER-1:0] on_q;
  tcmp_t [NUM_LOWER-1:0] deadline_q;
  logic  [NUM_LOWER-1:0] exp_q;
  logic  [NUM_LOWER-1:0] clear;
  logic                  enabled;

  assign enabled = timeout_i != '0;

  always_comb begin
    for (int c = 0; c < NUM_LOWER; c++) begin
      clear[c] = (start_i && start_idx_i == LOWER_W'(c)) ||
                 (abort_done_i && abort_idx_i == LOWER_W'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_q       <= '0;
      deadline_q <= '0;
      exp_q      <= '0;
    end else begin
      for (int c = 0; c < NUM_LOWER; c++) begin
        if (!qhead_i[c].vld || !run_i || !enabled || clear[c]) begin
          on_q[c] <= 1'b0;
        end else if (!on_q[c]) begin
          on_q[c]       <= 1'b1;
          deadline_q[c] <= now_i + tcmp_t'(timeout_i);
        end
        exp_q[c] <= on_q[c] && !clear[c] && t_ge(now_i, deadline_q[c]);
      end
    end
  end

  assign expired_o = exp_q;

endmodule
