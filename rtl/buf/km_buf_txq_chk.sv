// Bound checker for km_buf_txq: done FIFO never overflows, a command pops the head it was decided
// on and is answered, replica counts never underflow and match their full flags, handshakes hold,
// a settle write fits its ring row.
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
    input logic                    cmd_vld_i,
    input logic                    cmd_rdy_o,
    input km_src_e                 cmd_src,
    input logic                    cmd_idle,
    input logic                    cmd_pop,
    input logic                    cmd_popwait,
    input logic                    cmd_answer,
    input km_qhead_t    [4:0]      qhead_o,
    input km_cell_t     [4:0]      head_cell,
    input logic                    lq_acc,
    input logic                    lq_cmd_pop,
    input km_lq_op_e               lq_op,
    input logic         [2:0]      lq_qi,
    input logic                    lq_pop_vld,
    input km_cell_t                lq_pop_cell,
    input logic                    done_aborted,
    input km_src_e                 done_src,
    input logic                    dfifo_push,
    input km_cell_cnt_t [2:0]      cls_cnt_q,
    input km_cell_cnt_t [2:0]      ref_limit_q,
    input logic         [2:0]      cls_full_q,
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

  // a lower command pops in its first cycle and has the entry in the next: a job or a release
  a_cmd_pop :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pop |=> cmd_popwait && lq_pop_vld);
  a_cmd_answer :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_popwait |=> cmd_answer);

  // a head changes beside the command only while it is hidden and no command is in flight
  a_head_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    lq_acc && !lq_cmd_pop && (lq_op != LQ_PUSH) |-> !qhead_o[lq_qi].vld && cmd_idle);

  function automatic logic [2:0] queue_of(km_src_e s);
    return (s == KM_SRC_BE) ? 3'(TXQ_BE) : 3'(s) - 3'(KM_SRC_RC0);
  endfunction

  function automatic logic lower(km_src_e s);
    return (s != KM_SRC_TT) && (s != KM_SRC_PCF);
  endfunction

  // an aborted RC/BE frame's queue is hidden from the cycle after its done: the scheduler waits
  // for its head to come back
  logic       abort_in_q;
  logic [2:0] abort_qi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_in_q <= 1'b0;
      abort_qi_q <= '0;
    end else begin
      abort_in_q <= dfifo_push && done_aborted && lower(done_src);
      abort_qi_q <= queue_of(done_src);
    end
  end

  a_abort_hides :
  assert property (@(posedge clk) disable iff (!rst_n) abort_in_q |-> !qhead_o[abort_qi_q].vld);

  // a command taken when its queue's head was visible a cycle before, with no other command in
  // flight, pops that head
  logic     [4:0] head_vld_d_q;
  km_cell_t [4:0] head_cell_d_q;
  logic           idle_d_q;
  logic           exp_on_q;
  km_cell_t       exp_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_vld_d_q <= '0;
      head_cell_d_q <= '0;
      idle_d_q <= 1'b0;
      exp_on_q <= 1'b0;
      exp_cell_q <= '0;
    end else begin
      for (int q = 0; q < 5; q++) head_vld_d_q[q] <= qhead_o[q].vld;
      head_cell_d_q <= head_cell;
      idle_d_q <= cmd_idle;
      if (cmd_vld_i && cmd_rdy_o) begin
        exp_on_q   <= lower(cmd_src) && idle_d_q && head_vld_d_q[queue_of(cmd_src)];
        exp_cell_q <= head_cell_d_q[queue_of(cmd_src)];
      end
    end
  end

  a_cmd_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_popwait && exp_on_q |-> lq_pop_cell == exp_cell_q);

  for (genvar k = 0; k < 3; k++) begin : g_cls
    a_cls_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      cls_cnt_q[k] >= km_cell_cnt_t'(cls_dec[k]));
    // the registered full flag, made from the next count, is the compare of the count it is
    // used with
    a_cls_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      cls_full_q[k] == (cls_cnt_q[k] >= ref_limit_q[k]));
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
    .cmd_vld_i(cmd_vld_i),
    .cmd_rdy_o(cmd_rdy_o),
    .cmd_src(cmd_i.src),
    .cmd_idle(cmd_idle),
    .cmd_pop(cmd_state_q == CS_POP),
    .cmd_popwait(cmd_state_q == CS_POPWAIT),
    .cmd_answer((cmd_state_q == CS_JOB) || (cmd_state_q == CS_REL)),
    .qhead_o(qhead_o),
    .head_cell(lq_head_cell),
    .lq_acc(lq_vld && lq_rdy),
    .lq_cmd_pop(cmd_pop_req),
    .lq_op(lq_op),
    .lq_qi(lq_qi),
    .lq_pop_vld(lq_pop_vld),
    .lq_pop_cell(lq_pop_cell),
    .done_aborted(done_i.aborted),
    .done_src(done_i.src),
    .dfifo_push(dfifo_push),
    .cls_cnt_q(cls_cnt_q),
    .ref_limit_q(ref_limit_q),
    .cls_full_q(cls_full_q),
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
