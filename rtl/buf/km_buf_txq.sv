// Per-channel transmit queues: TT rings (TT_RING per VL) in a ring RAM, RC0..RC3 and BE as linked
// queues; TT staging, read and drop commands, done and requeue, per-class reference limits [T9],
// flush of a disabled channel, ring probes and writes for the commit settle, replica releases.
module km_buf_txq
  import km_pkg::*;
  import km_buf_pkg::*;
#(
    parameter int CH = 0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only channel enable and reference limits are used
    input  km_regs_t             host_all_regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // pushes from the distributor
    input  logic                 push_vld_i,
    output logic                 push_rdy_o,
    input  km_txq_push_t         push_i,
    // TT ring flush from the sweep
    input  logic                 flush_vld_i,
    output logic                 flush_rdy_o,
    input  km_vl_idx_t           flush_vl_i,
    // commit settle: probe a row (answered with the row) or write its actions
    input  logic                 stl_vld_i,
    output logic                 stl_rdy_o,
    input  km_stl_req_t          stl_i,
    output logic                 stl_rsp_vld_o,
    output km_ring_row_t         stl_row_o,
    // pops wait while held; an old-bank pop leaves a moved entry
    input  logic                 pop_hold_i,
    input  logic                 pop_old_i,
    input  km_epoch_t            epoch_i,
    // scheduler
    output km_qhead_t      [4:0] qhead_o,
    input  logic                 ttpop_vld_i,
    output logic                 ttpop_rdy_o,
    /* verilator lint_off UNUSEDSIGNAL */  // nb is used by the settle (km_buf_settle)
    input  km_tt_pop_t           ttpop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 ttpop_rsp_vld_o,
    output km_tt_pop_rsp_t       ttpop_rsp_o,
    input  logic                 cmd_vld_i,
    output logic                 cmd_rdy_o,
    input  km_rd_cmd_t           cmd_i,
    input  logic                 done_vld_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the start time is for the scheduler and statistics
    input  km_txdone_t           done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // reader
    output logic                 job_vld_o,
    input  logic                 job_rdy_i,
    output km_rd_job_t           job_o,
    // replica releases
    output logic                 rel_vld_o,
    input  logic                 rel_rdy_i,
    output km_rel_req_t          rel_o,
    // statistics: events this cycle
    output logic           [3:0] qdrop_cnt_o,
    output logic           [1:0] ttflush_cnt_o,
    // checker visibility
    output logic                 done_ovf_o
);
  localparam int CLS_TT = 0;
  localparam int CLS_RC = 1;
  localparam int CLS_BE = 2;
  localparam int NUM_CLS = 3;
  localparam int Q_W = $clog2(NUM_TXQ);
  localparam int NUM_RSRC = 4;  // release sources: ring, command, done, list

  typedef enum logic [1:0] {
    R_INIT,
    R_IDLE,
    R_MOD
  } ring_state_e;

  typedef enum logic [2:0] {
    RO_POP,
    RO_PUSH,
    RO_FLUSH,
    RO_PROBE,
    RO_WRITE
  } ring_op_e;

  typedef enum logic [2:0] {
    CS_IDLE,
    CS_POP,
    CS_POPWAIT,
    CS_JOB,
    CS_REL
  } cmd_state_e;

  function automatic logic [1:0] src_cls(km_src_e s);
    if (s == KM_SRC_TT) return 2'(CLS_TT);
    else if (s == KM_SRC_BE) return 2'(CLS_BE);
    else return 2'(CLS_RC);
  endfunction

  function automatic logic [Q_W-1:0] src_q(km_src_e s);
    if (s == KM_SRC_BE) return Q_W'(TXQ_BE);
    else return Q_W'(s) - Q_W'(KM_SRC_RC0);
  endfunction

  logic ch_en;
  assign ch_en = host_all_regs_i.ch_en[CH];

  // cls_full_q is cls_cnt_q >= ref_limit_q, registered from the next count (below), so a push
  // decision starts from a flop; the limit is taken a cycle late to match.
  km_cell_cnt_t [NUM_CLS-1:0] cls_cnt_q;
  km_cell_cnt_t [NUM_CLS-1:0] ref_limit_q;
  logic         [NUM_CLS-1:0] cls_full_q;

  // room for settle appends: TT replicas below the limit, saturated at 4
  km_cell_cnt_t               cls_tt_gap;
  logic         [        2:0] cls_tt_room;
  assign cls_tt_gap = ref_limit_q[CLS_TT] - cls_cnt_q[CLS_TT];
  assign cls_tt_room = cls_full_q[CLS_TT] ? 3'd0 :
      ((cls_tt_gap >= km_cell_cnt_t'(4)) ? 3'd4 : 3'(cls_tt_gap));

  // release arbiter sources
  logic     [NUM_RSRC-1:0] rsrc_vld;
  km_cell_t [NUM_RSRC-1:0] rsrc_head;
  logic     [NUM_RSRC-1:0] rsrc_gnt;
  localparam int RS_RING = 0;
  localparam int RS_CMD = 1;
  localparam int RS_DONE = 2;
  localparam int RS_LIST = 3;

  // ================================================================ TT rings
  localparam int REL_N = 2 * TT_RING;  // a settle write: removed entries and refused appends

  ring_state_e              ring_state_q;
  ring_op_e                 ring_op_q;
  km_vl_idx_t               ring_vl_q;
  km_ring_ent_t             ring_new_q;
  logic                     ring_old_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the row address is taken from ring_vl_q
  km_stl_req_t              stl_q;
  /* verilator lint_on UNUSEDSIGNAL */
  km_vl_idx_t               init_idx_q;
  km_ring_row_t             row_rd;
  km_ring_row_t             row_wr;
  logic                     row_wen;
  logic                     ring_issue;
  ring_op_e                 ring_op_sel;
  km_vl_idx_t               ring_vl_sel;
  logic                     ring_push_tt;
  logic                     ring_pop_req;
  km_cell_t     [REL_N-1:0] rrel_q;  // entries to release
  logic         [      2:0] rrel_cnt_q;
  logic         [      2:0] ring_qdrop;
  logic         [      1:0] ring_flush_n;
  logic         [      2:0] ring_rel_n;
  km_cell_t     [REL_N-1:0] ring_rel_head;
  logic         [      2:0] tt_room_q;  // TT entries below ref_limit, saturated at 4
  logic         [      2:0] app_room;
  logic         [      2:0] app_acc_n;
  logic                     ring_pop_hit;
  logic         [      2:0] ring_kept_n;  // entries a settle write keeps or appends
  logic         [      1:0] ring_add_n;  // entries added: push, appends
  logic         [      1:0] ring_rm_n;  // entries removed: flush, settle

  assign ring_push_tt = push_vld_i && (push_i.cls == KM_CLS_TT);
  assign ring_pop_req = ttpop_vld_i && !pop_hold_i;
  assign ring_issue = (ring_state_q == R_IDLE) && (rrel_cnt_q == '0) &&
      (ring_pop_req || ring_push_tt || flush_vld_i || stl_vld_i);
  // The settle goes ahead of the disable flush: its VL is locked for pops and pushes on every
  // channel until it ends, and SETTLE_MAX leaves no room for a sweep; the flush takes the
  // cycles between a settle's probe and write.
  always_comb begin
    if (ring_pop_req) begin
      ring_op_sel = RO_POP;
      ring_vl_sel = ttpop_i.vl;
    end else if (ring_push_tt) begin
      ring_op_sel = RO_PUSH;
      ring_vl_sel = push_i.vl;
    end else if (stl_vld_i) begin
      ring_op_sel = stl_i.probe ? RO_PROBE : RO_WRITE;
      ring_vl_sel = stl_i.vl;
    end else begin
      ring_op_sel = RO_FLUSH;
      ring_vl_sel = flush_vl_i;
    end
  end
  assign ttpop_rdy_o = ring_issue && (ring_op_sel == RO_POP);
  assign flush_rdy_o = ring_issue && (ring_op_sel == RO_FLUSH);
  assign stl_rdy_o = ring_issue && ((ring_op_sel == RO_PROBE) || (ring_op_sel == RO_WRITE));
  // an old-bank pop leaves a frame already copied for the armed bank
  assign ring_pop_hit = (row_rd.cnt != '0) && !(ring_old_q && row_rd.ent[row_rd.rd].moved &&
      (row_rd.ent[row_rd.rd].ep == epoch_i));

  always_comb begin
    km_ring_ent_t e;
    e = '0;
    row_wr = row_rd;
    row_wen = 1'b0;
    ring_qdrop = '0;
    ring_flush_n = '0;
    ring_rel_n = '0;
    ring_rel_head = '0;
    ring_kept_n = '0;
    ring_add_n = '0;
    ring_rm_n = '0;
    app_room = '0;
    app_acc_n = '0;
    if (ring_state_q == R_INIT) begin
      row_wr  = '0;
      row_wen = 1'b1;
    end else if (ring_state_q == R_MOD) begin
      unique case (ring_op_q)
        RO_POP: begin
          if (ring_pop_hit) begin
            row_wr.cnt = row_rd.cnt - 1'b1;
            row_wr.rd = !row_rd.rd;
            row_wen = 1'b1;
          end
        end
        RO_PUSH: begin
          if (!ch_en || cls_full_q[CLS_TT] || (row_rd.cnt == 2'(TT_RING))) begin
            ring_qdrop = 3'd1;
            ring_rel_n = 3'd1;
            ring_rel_head[0] = ring_new_q.head;
          end else begin
            row_wr.ent[1'(row_rd.rd+row_rd.cnt[0])] = ring_new_q;
            row_wr.cnt = row_rd.cnt + 1'b1;
            row_wen = 1'b1;
            ring_add_n = 2'd1;
          end
        end
        RO_FLUSH: begin
          row_wr.cnt = '0;
          row_wen = 1'b1;
          ring_flush_n = row_rd.cnt;
          ring_rel_n = 3'(row_rd.cnt);
          ring_rm_n = row_rd.cnt;
          ring_rel_head[0] = row_rd.ent[row_rd.rd].head;
          ring_rel_head[1] = row_rd.ent[!row_rd.rd].head;
        end
        RO_WRITE: begin
          // kept entries in age order, then the appends; the row restarts at slot 0
          row_wr.rd = 1'b0;
          row_wen   = 1'b1;
          for (int i = 0; i < TT_RING; i++) begin
            e = row_rd.ent[1'(row_rd.rd+1'(i))];
            if (2'(i) < row_rd.cnt) begin
              unique case (stl_q.act[i])
                SA_KEEP, SA_KEEP_MV, SA_KEEP_CLR: begin
                  if (stl_q.act[i] == SA_KEEP_MV) begin
                    e.moved = 1'b1;
                    e.ep = stl_q.ep;
                  end
                  if (stl_q.act[i] == SA_KEEP_CLR) begin
                    e.moved = 1'b0;
                    e.copy  = 1'b0;
                  end
                  row_wr.ent[ring_kept_n[0]] = e;
                  ring_kept_n = ring_kept_n + 1'b1;
                end
                SA_REL, SA_REL_CNT: begin
                  ring_rel_head[ring_rel_n[1:0]] = e.head;
                  ring_rel_n = ring_rel_n + 1'b1;
                  if (stl_q.act[i] == SA_REL_CNT) ring_flush_n = ring_flush_n + 1'b1;
                end
                default: ;  // SA_DROP: the reference went with the RC copy
              endcase
              if (stl_q.act[i] inside {SA_REL, SA_REL_CNT, SA_DROP}) ring_rm_n = ring_rm_n + 1'b1;
            end
          end
          // appends held to ref_limit; a refused one gives its reference back (q_drop)
          app_room   = ch_en ? (tt_room_q + 3'(ring_rm_n)) : '0;
          ring_qdrop = 3'(stl_q.app_drop);
          for (int i = 0; i < TT_RING; i++) begin
            if (2'(i) < stl_q.app_n) begin
              if (app_acc_n < app_room) begin
                row_wr.ent[ring_kept_n[0]] = stl_q.app[i];
                ring_kept_n = ring_kept_n + 1'b1;
                app_acc_n = app_acc_n + 1'b1;
              end else begin
                ring_rel_head[ring_rel_n[1:0]] = stl_q.app[i].head;
                ring_rel_n = ring_rel_n + 1'b1;
                ring_qdrop = ring_qdrop + 1'b1;
              end
            end
          end
          row_wr.cnt = 2'(ring_kept_n);
          ring_add_n = 2'(app_acc_n);
        end
        default: ;  // RO_PROBE reads only
      endcase
    end
  end

  km_ram_1r1w #(
      .DEPTH(NUM_VL),
      .WIDTH($bits(km_ring_row_t))
  ) u_ring_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (row_wen),
      .waddr((ring_state_q == R_INIT) ? init_idx_q : ring_vl_q),
      .wdata(row_wr),
      .wmask('1),
      .ren  (ring_issue),
      .raddr(ring_vl_sel),
      .rdata(row_rd)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_state_q <= R_INIT;
      ring_op_q <= RO_POP;
      ring_vl_q <= '0;
      ring_new_q <= '0;
      ring_old_q <= 1'b0;
      stl_q <= '0;
      init_idx_q <= '0;
      rrel_q <= '0;
      rrel_cnt_q <= '0;
      tt_room_q <= '0;
      ttpop_rsp_vld_o <= 1'b0;
      ttpop_rsp_o <= '0;
      stl_rsp_vld_o <= 1'b0;
      stl_row_o <= '0;
    end else begin
      ttpop_rsp_vld_o <= 1'b0;
      stl_rsp_vld_o   <= 1'b0;
      unique case (ring_state_q)
        R_INIT: begin
          init_idx_q <= init_idx_q + 1'b1;
          if (init_idx_q == km_vl_idx_t'(NUM_VL - 1)) ring_state_q <= R_IDLE;
        end
        R_IDLE: begin
          if (ring_issue) begin
            ring_op_q <= ring_op_sel;
            ring_vl_q <= ring_vl_sel;
            ring_new_q.head <= push_i.head;
            ring_new_q.len <= push_i.len;
            ring_new_q.mask <= push_i.mask;
            ring_new_q.moved <= 1'b0;
            ring_new_q.copy <= 1'b0;
            ring_new_q.ep <= '0;
            ring_old_q <= pop_old_i;
            stl_q <= stl_i;
            ring_state_q <= R_MOD;
          end
        end
        R_MOD: begin
          ring_state_q <= R_IDLE;
          if (ring_op_q == RO_POP) begin
            ttpop_rsp_vld_o  <= 1'b1;
            ttpop_rsp_o.hit  <= ring_pop_hit;
            ttpop_rsp_o.head <= ring_pop_hit ? row_rd.ent[row_rd.rd].head : '0;
            ttpop_rsp_o.len  <= ring_pop_hit ? row_rd.ent[row_rd.rd].len : '0;
          end
          if (ring_op_q == RO_PROBE) begin
            stl_rsp_vld_o <= 1'b1;
            stl_row_o <= row_rd;
          end
        end
        default: ring_state_q <= R_IDLE;
      endcase
      // release buffer: loaded in R_MOD, drained one per grant (entry 0 first)
      if (ring_rel_n != '0) begin
        rrel_q <= ring_rel_head;
        rrel_cnt_q <= ring_rel_n;
      end else if (rsrc_gnt[RS_RING]) begin
        for (int i = 0; i < REL_N - 1; i++) rrel_q[i] <= rrel_q[i+1];
        rrel_cnt_q <= rrel_cnt_q - 1'b1;
      end
      // room under ref_limit, taken at the issue so the write's compare stays short
      if (ring_issue) begin
        tt_room_q <= cls_tt_room;
      end
    end
  end
  assign rsrc_vld[RS_RING]  = (rrel_cnt_q != '0);
  assign rsrc_head[RS_RING] = rrel_q[0];

  // ================================================================ linked queues RC0..RC3, BE
  logic                                  lq_vld;
  logic                                  lq_rdy;
  km_lq_op_e                             lq_op;
  logic         [    Q_W-1:0]            lq_qi;
  km_cell_t                              lq_cell;
  km_len_t                               lq_info;
  logic                                  lq_pop_vld;
  km_cell_t                              lq_pop_cell;
  /* verilator lint_off UNUSEDSIGNAL */  // queue entry length is not needed after a pop
  km_len_t                               lq_pop_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [NUM_TXQ-1:0]            lq_head_vld;
  /* verilator lint_off UNUSEDSIGNAL */  // heads are popped, not peeked
  km_cell_t     [NUM_TXQ-1:0]            lq_head_cell;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [NUM_TXQ-1:0][LEN_W-1:0] lq_head_info;
  km_cell_cnt_t [NUM_TXQ-1:0]            lq_cnt;

  km_buf_lq #(
      .NQ(NUM_TXQ),
      .INFO_W(LEN_W)
  ) u_lq (
      .clk(clk),
      .rst_n(rst_n),
      .op_vld_i(lq_vld),
      .op_rdy_o(lq_rdy),
      .op_i(lq_op),
      .op_q_i(lq_qi),
      .op_cell_i(lq_cell),
      .op_info_i(lq_info),
      .pop_vld_o(lq_pop_vld),
      .pop_cell_o(lq_pop_cell),
      .pop_info_o(lq_pop_info),
      .head_vld_o(lq_head_vld),
      .head_cell_o(lq_head_cell),
      .head_info_o(lq_head_info),
      .cnt_o(lq_cnt)
  );

  // A head the scheduler sees changes only by its command: the flush and a requeue go while
  // the queue's head is hidden from it and no command is in flight, so a command always pops
  // the head it was decided on.
  logic               ch_en_q;
  logic [NUM_TXQ-1:0] rq_hide;  // an aborted frame of the queue waits in the done FIFO
  logic               cmd_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ch_en_q <= 1'b0;
    else ch_en_q <= ch_en;
  end

  for (genvar q = 0; q < NUM_TXQ; q++) begin : g_qhead
    assign qhead_o[q].vld = lq_head_vld[q] && ch_en_q && !rq_hide[q];
    assign qhead_o[q].len = lq_head_info[q];
  end

  // ---------------------------------------------------------------- command stage
  cmd_state_e cmd_state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the TT head is copied into cmd_head_q
  km_rd_cmd_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  km_cell_t   cmd_head_q;
  logic       cmd_pop_req;
  logic       cmd_pop_empty;

  assign cmd_rdy_o = (cmd_state_q == CS_IDLE);
  assign cmd_idle = (cmd_state_q == CS_IDLE) && !cmd_vld_i;
  assign cmd_pop_req = (cmd_state_q == CS_POP);
  assign cmd_pop_empty = cmd_pop_req && !lq_head_vld[src_q(
      cmd_q.src
  )] && (lq_cnt[src_q(
      cmd_q.src
  )] == '0);
  assign job_vld_o = (cmd_state_q == CS_JOB);
  assign job_o.src = cmd_q.src;
  assign job_o.head = cmd_head_q;
  assign job_o.hold = cmd_q.hold;
  assign rsrc_vld[RS_CMD] = (cmd_state_q == CS_REL);
  assign rsrc_head[RS_CMD] = cmd_head_q;

  // ---------------------------------------------------------------- done FIFO
  logic         dfifo_push;
  logic         dfifo_pop;
  logic         dfifo_full;
  km_done_ent_t done_cur;
  logic         done_any;
  logic         done_requeue;
  logic         done_front_gnt;

  assign dfifo_push = done_vld_i && (done_i.src != KM_SRC_PCF) && !dfifo_full;
  assign done_ovf_o = done_vld_i && (done_i.src != KM_SRC_PCF) && dfifo_full;
  // an aborted RC or BE replica keeps its reference and goes back to the head of its queue
  assign done_requeue = done_cur.aborted && ch_en && (done_cur.src != KM_SRC_TT);
  assign rsrc_vld[RS_DONE] = done_any && !done_requeue;
  assign rsrc_head[RS_DONE] = done_cur.head;
  assign dfifo_pop = done_front_gnt || rsrc_gnt[RS_DONE];

  km_buf_txdone u_done (
      .clk   (clk),
      .rst_n (rst_n),
      .push_i(dfifo_push),
      .done_i(done_i),
      .pop_i (dfifo_pop),
      .any_o (done_any),
      .full_o(dfifo_full),
      .cur_o (done_cur),
      .hide_o(rq_hide)
  );

  // ---------------------------------------------------------------- list pushes, flush, q_drop
  logic               lq_push_req;
  logic               lq_push_fail;
  logic               lq_push_gnt;
  logic               list_rel_q;  // q_drop or flushed replica waiting to be released
  km_cell_t           list_rel_head_q;
  logic               flush_req;
  logic               flush_gnt;
  logic               flush_wait_q;
  logic     [Q_W-1:0] flush_qi;
  logic     [    1:0] push_cls;
  logic     [Q_W-1:0] flush_qi_q;

  assign push_cls = (push_i.cls == KM_CLS_BE) ? 2'(CLS_BE) : 2'(CLS_RC);
  assign lq_push_req = push_vld_i && (push_i.cls != KM_CLS_TT);
  assign lq_push_fail = !ch_en || cls_full_q[push_cls];

  always_comb begin
    flush_qi = '0;
    for (int q = NUM_TXQ - 1; q >= 0; q--) begin
      if (lq_cnt[q] != '0) flush_qi = Q_W'(q);
    end
  end
  // off for a cycle already: no decision was made on a head it pops
  assign flush_req = !ch_en && !ch_en_q && cmd_idle && (|lq_head_vld) && !list_rel_q &&
      !flush_wait_q && !lq_push_req;

  // list operations, one per cycle: command pop, requeue, push, flush pop
  always_comb begin
    lq_vld = 1'b0;
    lq_op = LQ_POP;
    lq_qi = '0;
    lq_cell = '0;
    lq_info = '0;
    lq_push_gnt = 1'b0;
    done_front_gnt = 1'b0;
    flush_gnt = 1'b0;
    if (cmd_pop_req && !cmd_pop_empty) begin
      lq_vld = 1'b1;
      lq_qi  = src_q(cmd_q.src);
    end else if (done_any && done_requeue && cmd_idle) begin
      lq_vld = 1'b1;
      lq_op = LQ_PUSH_FRONT;
      lq_qi = src_q(done_cur.src);
      lq_cell = done_cur.head;
      lq_info = done_cur.len;
      done_front_gnt = lq_rdy;
    end else if (lq_push_req && !lq_push_fail) begin
      lq_vld = 1'b1;
      lq_op = LQ_PUSH;
      lq_qi = (push_i.cls == KM_CLS_BE) ? Q_W'(TXQ_BE) : Q_W'(push_i.lvl);
      lq_cell = push_i.head;
      lq_info = push_i.len;
      lq_push_gnt = lq_rdy;
    end else if (flush_req) begin
      lq_vld = 1'b1;
      lq_qi = flush_qi;
      flush_gnt = lq_rdy;
    end
  end

  // a refused push becomes a release through the list slot
  logic lq_qdrop;
  assign lq_qdrop = lq_push_req && lq_push_fail && !list_rel_q && !flush_wait_q;
  assign push_rdy_o = ring_push_tt ? (ring_issue && (ring_op_sel == RO_PUSH)) :
      (lq_push_gnt || lq_qdrop);
  assign rsrc_vld[RS_LIST] = list_rel_q;
  assign rsrc_head[RS_LIST] = list_rel_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_rel_q <= 1'b0;
      list_rel_head_q <= '0;
      flush_wait_q <= 1'b0;
    end else begin
      flush_wait_q <= flush_gnt;
      if (lq_qdrop) begin
        list_rel_q <= 1'b1;
        list_rel_head_q <= push_i.head;
      end else if (flush_wait_q && lq_pop_vld) begin
        list_rel_q <= 1'b1;
        list_rel_head_q <= lq_pop_cell;
      end else if (rsrc_gnt[RS_LIST]) begin
        list_rel_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- command state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q <= CS_IDLE;
      cmd_q <= '0;
      cmd_head_q <= '0;
    end else begin
      unique case (cmd_state_q)
        CS_IDLE: begin
          if (cmd_vld_i) begin
            cmd_q <= cmd_i;
            cmd_head_q <= cmd_i.head;
            if (cmd_i.src == KM_SRC_TT) cmd_state_q <= cmd_i.drop ? CS_REL : CS_JOB;
            else if (cmd_i.src != KM_SRC_PCF) cmd_state_q <= CS_POP;
          end
        end
        CS_POP: begin
          if (cmd_pop_empty) cmd_state_q <= CS_IDLE;  // nothing queued: the command is void
          else if (lq_rdy) cmd_state_q <= CS_POPWAIT;
        end
        CS_POPWAIT: begin
          if (lq_pop_vld) begin
            cmd_head_q  <= lq_pop_cell;
            cmd_state_q <= cmd_q.drop ? CS_REL : CS_JOB;
          end
        end
        CS_JOB:  if (job_rdy_i) cmd_state_q <= CS_IDLE;
        CS_REL:  if (rsrc_gnt[RS_CMD]) cmd_state_q <= CS_IDLE;
        default: cmd_state_q <= CS_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------- release arbiter
  logic rel_out_vld_q;
  logic rel_take;

  assign rel_take = !rel_out_vld_q || rel_rdy_i;

  km_buf_rr #(
      .N(NUM_RSRC)
  ) u_rel_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (rsrc_vld & {NUM_RSRC{rel_take}}),
      .adv  (1'b1),
      .gnt  (rsrc_gnt)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_out_vld_q <= 1'b0;
      rel_o <= '0;
    end else if (rel_take) begin
      rel_out_vld_q <= |rsrc_gnt;
      rel_o.free <= 1'b0;
      rel_o.head <= '0;
      for (int s = 0; s < NUM_RSRC; s++) begin
        if (rsrc_gnt[s]) rel_o.head <= rsrc_head[s];
      end
    end
  end
  assign rel_vld_o = rel_out_vld_q;

  // ---------------------------------------------------------------- per-class replica counts
  logic [NUM_CLS-1:0][1:0] cls_inc;
  logic [NUM_CLS-1:0][1:0] cls_dec;

  always_comb begin
    cls_inc = '0;
    cls_dec = '0;
    cls_inc[CLS_TT] = ring_add_n;
    if (lq_push_gnt) cls_inc[push_cls] = 2'd1;
    cls_dec[CLS_TT] = ring_rm_n;
    if (rsrc_gnt[RS_CMD]) cls_dec[src_cls(cmd_q.src)] = cls_dec[src_cls(cmd_q.src)] + 2'd1;
    if (rsrc_gnt[RS_DONE]) cls_dec[src_cls(done_cur.src)] = cls_dec[src_cls(done_cur.src)] + 2'd1;
    if (flush_wait_q && lq_pop_vld) begin
      if (flush_qi_q == Q_W'(TXQ_BE)) cls_dec[CLS_BE] = cls_dec[CLS_BE] + 2'd1;
      else cls_dec[CLS_RC] = cls_dec[CLS_RC] + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_qi_q <= '0;
    else if (flush_gnt) flush_qi_q <= flush_qi;
  end

  // The full flag of the next count: the compare for each step the count can take (cls_inc -
  // cls_dec, -3 to 3) is made from flops, and the step only selects one, a shorter path than
  // the count's own sum.
  localparam int STEP_MAX = 3;
  localparam int STEP_N = 2 * STEP_MAX + 1;
  localparam int STEP_W = $clog2(STEP_N);
  typedef logic [CELL_CNT_W:0] cnt_ext_t;  // a count plus STEP_MAX without overflow

  logic [NUM_CLS-1:0][STEP_N-1:0] full_at;  // full after a step of s - STEP_MAX
  logic [NUM_CLS-1:0][STEP_W-1:0] step_idx;

  always_comb begin
    for (int k = 0; k < NUM_CLS; k++) begin
      for (int s = 0; s < STEP_N; s++) begin
        full_at[k][s] = (cnt_ext_t'(cls_cnt_q[k]) + cnt_ext_t'(s)) >=
            (cnt_ext_t'(host_all_regs_i.ref_limit[CH][k]) + cnt_ext_t'(STEP_MAX));
      end
      step_idx[k] = STEP_W'(cls_inc[k]) + STEP_W'(STEP_MAX) - STEP_W'(cls_dec[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_cnt_q   <= '0;
      ref_limit_q <= '0;
      cls_full_q  <= '1;
    end else begin
      for (int k = 0; k < NUM_CLS; k++) begin
        cls_cnt_q[k]   <= cls_cnt_q[k] + km_cell_cnt_t'(cls_inc[k]) - km_cell_cnt_t'(cls_dec[k]);
        ref_limit_q[k] <= host_all_regs_i.ref_limit[CH][k];
        cls_full_q[k]  <= full_at[k][step_idx[k]];
      end
    end
  end

  // ---------------------------------------------------------------- events
  // an aborted RC/BE replica released instead of requeued: its channel is disabled
  assign qdrop_cnt_o   = 4'(ring_qdrop) + 4'(lq_qdrop) + 4'(flush_wait_q && lq_pop_vld) +
      4'(rsrc_gnt[RS_DONE] && done_cur.aborted && (done_cur.src != KM_SRC_TT));
  assign ttflush_cnt_o = ring_flush_n;
endmodule
