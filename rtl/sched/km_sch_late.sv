// Lateness of TT frames, whatever went in front: the projected start at the decision, or the
// MAC's start of frame at its done (an abort the MAC ignored), past dispatch + launch bound.
module km_sch_late
  import km_pkg::*;
  import km_sch_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       push_i,           // a TT frame leaves for the MAC
    input  tcmp_t      push_t_i,         // its dispatch time
    input  km_ttmode_e push_mode_i,
    input  km_rate_e   push_rate_i,
    input  tcmp_t      push_start_i,     // projected start on the line
    input  logic       push_start_ok_i,  // not an abort's estimate, which is pessimistic
    input  logic       done_vld_i,       // done of a TT frame, in send order
    input  tcmp_t      done_start_i,     // its start of frame at the PHY interface
    output logic       tt_late_o,        // RESERVE or PREEMPT past its bound
    output logic       shuffle_late_o
);

  // TT frames between the decision and the MAC's done: one streaming, two MAC records, one more
  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    tcmp_t deadline;   // dispatch + launch bound
    logic  proj_late;  // the projection already put it past the deadline
    logic  shuffle;
  } late_ent_t;

  late_ent_t [DEPTH-1:0] ent_q;
  logic      [PTR_W-1:0] wr_q;
  logic      [PTR_W-1:0] rd_q;
  logic      [  PTR_W:0] cnt_q;
  late_ent_t             head;
  logic                  late;

  // A push is registered before its sums: the rate behind the bound comes from the bank state,
  // and the adds follow from flops. Its done is a whole frame later, so the cycle costs nothing.
  logic                  push_q;
  tcmp_t                 push_t_q;
  tcmp_t                 push_bound_q;
  tcmp_t                 push_start_q;
  logic                  push_start_ok_q;
  logic                  push_shuffle_q;
  tcmp_t                 proj_diff;

  assign head = ent_q[rd_q];
  assign late = head.proj_late || !t_ge(head.deadline, done_start_i);
  assign proj_diff = push_t_q + push_bound_q - push_start_q;  // one carry-save step, one carry chain

  always_ff @(posedge clk) begin
    if (push_i) begin
      push_t_q        <= push_t_i;
      push_bound_q    <= tcmp_t'(LAUNCH_BOUND_NS[push_rate_i]);
      push_start_q    <= push_start_i;
      push_start_ok_q <= push_start_ok_i;
      push_shuffle_q  <= push_mode_i == KM_TTM_SHUFFLE;
    end
    if (push_q) begin
      ent_q[wr_q] <= '{
          deadline: push_t_q + push_bound_q,
          proj_late: push_start_ok_q && proj_diff[TCMP_W-1],
          shuffle: push_shuffle_q
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q         <= 1'b0;
      wr_q           <= '0;
      rd_q           <= '0;
      cnt_q          <= '0;
      tt_late_o      <= 1'b0;
      shuffle_late_o <= 1'b0;
    end else begin
      push_q <= push_i;
      if (push_q) begin
        wr_q <= wr_q + PTR_W'(1);
      end
      if (done_vld_i) begin
        rd_q <= rd_q + PTR_W'(1);
      end
      cnt_q          <= cnt_q + (PTR_W + 1)'(push_q) - (PTR_W + 1)'(done_vld_i);
      tt_late_o      <= done_vld_i && late && !head.shuffle;
      shuffle_late_o <= done_vld_i && late && head.shuffle;
    end
  end

endmodule
