// Assertions for km_fifo_sync (simulation and lint only), bound into every instance; a reference
// queue checks every popped word against the pushed order.
module km_fifo_sync_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1),
    localparam int RAM_CNT_W = $clog2(((DEPTH > 2) ? DEPTH - 2 : 1) + 1)
) (
    input logic                 clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                 push,
    input logic [    WIDTH-1:0] push_data,
    input logic                 pop,
    input logic                 not_empty,
    input logic                 full,
    input logic [    CNT_W-1:0] count,
    input logic [    WIDTH-1:0] head,
    input logic [          1:0] stage_cnt_q,
    input logic                 rd_pend_q,
    input logic [RAM_CNT_W-1:0] ram_cnt_q
);

  // From random initial state the users' control flops, and their synchronized reset, are
  // arbitrary until the first clock edges have applied it, so checking starts after that.
  logic [1:0] warm_q;
  logic       chk_off;
  initial warm_q = 2'd0;  // checker only, never synthesized
  always @(posedge clk) if (warm_q != 2'd3) warm_q <= warm_q + 2'd1;
  assign chk_off = !rst_n || (warm_q != 2'd3);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (chk_off) push |-> !full);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (chk_off) pop |-> not_empty);

  a_head_stable :
  assert property (@(posedge clk) disable iff (chk_off) (not_empty && !pop) |=> (not_empty && $stable(
      head
  )));

  a_count_bound :
  assert property (@(posedge clk) disable iff (chk_off) int'(count) <= DEPTH);

  // internal: head is a stage word whenever the FIFO holds one, and every word is counted once
  a_head_in_stage :
  assert property (@(posedge clk) disable iff (chk_off) not_empty == (stage_cnt_q != 2'd0));

  a_prefetch :
  assert property (@(posedge clk) disable iff (chk_off)
      (ram_cnt_q != '0) |-> (int'(stage_cnt_q) + int'(rd_pend_q) == 2));

  a_count_sum :
  assert property (@(posedge clk) disable iff (chk_off)
      int'(count) == int'(stage_cnt_q) + int'(rd_pend_q) + int'(ram_cnt_q));

  c_full :
  cover property (@(posedge clk) disable iff (chk_off) full);
  c_pop_full :
  cover property (@(posedge clk) disable iff (chk_off) full && pop);
  c_push_pop_pend :
  cover property (@(posedge clk) disable iff (chk_off) push && pop && rd_pend_q);

  // Order: the words accepted, in push order; the queue starts at the first reset seen.
  logic [WIDTH-1:0] ref_q    [$];
  logic             ref_on_q;
  initial ref_on_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q.delete();
      ref_on_q <= 1'b1;
    end else if (ref_on_q) begin
      if (pop && not_empty) begin
        a_order :
        assert (ref_q.size() != 0 && head == ref_q[0])
        else $error("km_fifo_sync: popped word out of order");
        if (ref_q.size() != 0) void'(ref_q.pop_front());
      end
      if (push && !full) ref_q.push_back(push_data);
    end
  end

endmodule

bind km_fifo_sync km_fifo_sync_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .push_data  (push_data),
    .pop        (pop),
    .not_empty  (not_empty),
    .full       (full),
    .count      (count),
    .head       (head),
    .stage_cnt_q(stage_cnt_q),
    .rd_pend_q  (rd_pend_q),
    .ram_cnt_q  (ram_cnt_q)
);
