// Assertions for km_sch_launch (simulation and lint only): the registered compare that pops the
// launch queue is the present head's compare against the previous cycle's time.
module km_sch_launch_chk
  import km_sch_pkg::*;
(
    input logic  clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input tcmp_t now_i,
    input logic  not_empty,
    input tcmp_t head_t,
    input logic  head_early,
    input logic  head_kept_q,
    input logic  due
);
  localparam int LANE4_NS = 3;

  tcmp_t now_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_prev_q <= '0;
    else now_prev_q <= now_i;
  end

  // Where the step is taken, the registered compare equals the unregistered one: the head it
  // pops, with its lane-4 mark of this cycle, against the time the compare saw.
  logic want_plain;
  logic want_early;

  assign want_plain = t_ge(now_prev_q, head_t);
  assign want_early = t_ge_add(now_prev_q, tcmp_t'(LANE4_NS), head_t);

  a_due_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_kept_q |-> not_empty && (due == (head_early ? want_early : want_plain)))
  else $error("km_sch_launch: registered launch compare is not the head's");

  // a head is compared before it steps: from the FIFO's side, a head new this cycle (the FIFO
  // was empty or popped) never steps
  a_due_compared :
  assert property (@(posedge clk) disable iff (!rst_n) not_empty && (!$past(
      not_empty
  ) || $past(
      due
  )) |-> !due)
  else $error("km_sch_launch: launch step without a compare of its head");

  // a head already due at its first compare: pushed late, or less than a cycle behind the step
  // before it
  logic due_now;

  assign due_now = t_ge(now_i, head_t);

  c_due_at_first :
  cover property (@(posedge clk) disable iff (!rst_n) not_empty && !head_kept_q && due_now);
endmodule

bind km_sch_launch km_sch_launch_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .now_i      (now_i),
    .not_empty  (not_empty),
    .head_t     (head.t),
    .head_early (head_early),
    .head_kept_q(head_kept_q),
    .due        (due)
);
