// Assertions for km_sch_late (simulation and lint only): the frame queue never over- or underflows.
module km_sch_late_chk (
    input logic       clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic       push_i,
    input logic       done_vld_i,
    input logic [2:0] cnt_q
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> cnt_q < 3'd4 || done_vld_i)
  else $error("km_sch_late: TT frame queue overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) done_vld_i |-> cnt_q != '0)
  else $error("km_sch_late: TT done with no frame queued");

endmodule

bind km_sch_late km_sch_late_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_i    (push_q),  // the queue counts the registered push
    .done_vld_i(done_vld_i),
    .cnt_q     (cnt_q)
);
