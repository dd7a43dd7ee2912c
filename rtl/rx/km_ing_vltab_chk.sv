// Assertions for km_ing_vltab: no push into a full request FIFO, one read a cycle in the slot's
// channel, lookup latency, JIT read-back ack inside its bound. Simulation and lint only.
/* verilator lint_off UNUSEDSIGNAL */  // a checker looks at parts of the structs it is given
module km_ing_vltab_chk
  import km_pkg::*;
#(
    parameter int SLOT_W = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input km_vlt_req_t  [NUM_CH-1:0] req,
    input logic         [NUM_CH-1:0] req_full,
    input logic         [NUM_CH-1:0] req_pop,
    input logic         [SLOT_W-1:0] slot,
    input km_vlt_rsp_t  [NUM_CH-1:0] rsp,
    input logic                      jit_rd,
    input logic                      jit_pend,
    input logic                      jit_issue,
    input km_tbus_rsp_t              tbus_rsp
);

  // the read-back waits for a slot whose channel FIFO is empty, then 2 cycles to the ack
  localparam int JIT_WAIT_MAX = 4 * NUM_CH - 1;
  localparam int JIT_ACK_MAX = JIT_WAIT_MAX + 2;

  logic chk_rst;
  assign chk_rst = !rst_n;

  if (JIT_ACK_MAX + 1 >= TBUS_TIMEOUT) begin : g_bound
    $error("km_ing_vltab: JIT read-back bound %0d not below TBUS_TIMEOUT", JIT_ACK_MAX + 1);
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_req_full :
    assert property (@(posedge clk) disable iff (chk_rst) !(req[c].vld && req_full[c]));
    a_pop_slot :
    assert property (@(posedge clk) disable iff (chk_rst) req_pop[c] |-> slot == SLOT_W'(c));
    // s0 at t: an answer is pushed by t + VLT_LAT - 1, the head of the FIFO at the frame stage
    a_rsp_lat :
    assert property (@(posedge clk) disable iff (chk_rst)
        req[c].vld && !req_full[c] |-> ##[2:VLT_LAT-1] rsp[c].vld);
    // a lookup queued behind an older one of its channel
    c_req_second :
    cover property (@(posedge clk) req_full[c]);
  end

  // one RAM read a cycle: one channel's answer at a time
  logic [NUM_CH-1:0] rsp_vld;
  for (genvar c = 0; c < NUM_CH; c++) begin : g_rsp_vld
    assign rsp_vld[c] = rsp[c].vld;
  end

  a_rsp_onehot :
  assert property (@(posedge clk) disable iff (chk_rst) $onehot0(rsp_vld));

  // a JIT read request takes a slot and is acked within its bound
  a_jit_issue :
  assert property (@(posedge clk) disable iff (chk_rst) jit_rd |=> ##[0:JIT_WAIT_MAX] jit_issue);
  a_jit_ack :
  assert property (@(posedge clk) disable iff (chk_rst)
      jit_rd |-> ##[3:JIT_ACK_MAX+1] (tbus_rsp.ack != '0));
  a_tbus_zero :
  assert property (@(posedge clk) disable iff (chk_rst)
      (tbus_rsp.ack == '0) |-> tbus_rsp.rdata == '0);

  c_jit_wait :
  cover property (@(posedge clk) jit_pend && !jit_issue);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind km_ing_vltab km_ing_vltab_chk #(
    .SLOT_W(SLOT_W)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (ing_vlt_req_i),
    .req_full (req_full),
    .req_pop  (req_pop),
    .slot     (slot_q),
    .rsp      (vlt_ing_rsp_o),
    .jit_rd   (rd_jit),
    .jit_pend (jit_pend_q),
    .jit_issue(jit_issue),
    .tbus_rsp (tbus_rsp_o)
);
