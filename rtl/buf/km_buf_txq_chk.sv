// Bound checker for km_buf_txq: done FIFO never overflows, commands name a non-empty queue,
// replica counts never underflow, handshakes hold, a settle write fits its ring row.
module km_buf_txq_chk
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input logic                    clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                    done_ovf_o,
    input logic                    cmd_pop_empty,
    input km_cell_cnt_t [2:0]      cls_cnt_q,
    input logic         [2:0][1:0] cls_dec,
    input logic                    job_vld_o,
    input logic                    job_rdy_i,
    input km_rd_job_t              job_o,
    input logic                    rel_vld_o,
    input logic                    rel_rdy_i,
    input km_rel_req_t             rel_o,
    input logic                    push_vld_i,
    input logic                    push_rdy_o,
    input km_txq_push_t            push_i,
    input logic                    settle_write,
    input logic         [2:0]      ring_kept_n,
    input logic                    pop_take,
    /* verilator lint_off UNUSEDSIGNAL */  // copy and epoch are checked
    input km_ring_ent_t            pop_ent,
    /* verilator lint_on UNUSEDSIGNAL */
    input km_epoch_t               epoch_i
);
  // a copy of an epoch that ended without its swap never leaves: its pop waits for the undo
  a_no_stale_copy_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_take |-> !(pop_ent.copy && (pop_ent.ep != epoch_i)));
  a_settle_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    settle_write |-> (ring_kept_n <= 3'(TT_RING)));
  a_done_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) !done_ovf_o);
  a_cmd_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_pop_empty);
  for (genvar k = 0; k < 3; k++) begin : g_cls
    a_cls_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      cls_cnt_q[k] >= km_cell_cnt_t'(cls_dec[k]));
  end
  a_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_vld_o && !job_rdy_i |=> job_vld_o && $stable(
      job_o
  ));
  a_rel :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_vld_o && !rel_rdy_i |=> rel_vld_o && $stable(
      rel_o
  ));
  a_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_vld_i && !push_rdy_o |=> push_vld_i && $stable(
      push_i
  ));
endmodule

bind km_buf_txq km_buf_txq_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .done_ovf_o(done_ovf_o),
    .cmd_pop_empty(cmd_pop_empty),
    .cls_cnt_q(cls_cnt_q),
    .cls_dec(cls_dec),
    .job_vld_o(job_vld_o),
    .job_rdy_i(job_rdy_i),
    .job_o(job_o),
    .rel_vld_o(rel_vld_o),
    .rel_rdy_i(rel_rdy_i),
    .rel_o(rel_o),
    .push_vld_i(push_vld_i),
    .push_rdy_o(push_rdy_o),
    .push_i(push_i),
    .settle_write((ring_state_q == R_MOD) && (ring_op_q == RO_WRITE)),
    .ring_kept_n(ring_kept_n),
    .pop_take((ring_state_q == R_MOD) && (ring_op_q == RO_POP) && ring_pop_hit),
    .pop_ent(row_rd.ent[row_rd.rd]),
    .epoch_i(epoch_i)
);
