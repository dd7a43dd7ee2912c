// Bound checker for km_buf_cells: cell conservation, no double free, pool limits, refcount,
// one access per RAM port per cycle, free lists and splice queue, release handshakes.
module km_buf_cells_chk
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input logic                                       clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic                                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic        [NUM_POOL-1:0][CELL_CNT_W-1:0] pool_limit,
    input logic                                       init_q,
    input logic        [  NUM_CH-1:0]                 rx_cell_req,
    input logic        [  NUM_CH-1:0]                 rx_cell_gnt,
    input logic        [  NUM_WR-1:0]                 cell_gnt_o,
    input km_cell_t                                   cell_o,
    input logic        [         1:0][CELL_CNT_W-1:0] fl_cnt_q,
    input km_cell_t    [         1:0]                 fl_head_q,
    input km_cell_t    [         1:0]                 fl_tail_q,
    input logic                                       pop_sel,
    input logic        [         3:0]                 cfifo_cnt_q,
    input logic                                       splice_gnt,
    input km_cell_t                                   splice_head,
    input km_cell_t                                   splice_tail,
    input km_ncell_t                                  splice_ncells,
    input logic        [         1:0]                 sq_cnt_q,
    input logic                                       sq_push,
    input logic                                       lnk_wen,
    input km_cell_t                                   lnk_waddr,
    input km_cell_t                                   lnk_wdata,
    input km_cell_t                                   lnk_raddr,
    input logic        [ NUM_LRD-1:0]                 lr_gnt,
    input logic                                       pop_gnt,
    input logic        [  NUM_WR-1:0]                 lw_gnt,
    input logic        [  NUM_WR-1:0]                 dw_gnt,
    input logic        [  NUM_CH-1:0]                 dr_gnt,
    input logic                                       rel_issue,
    input logic                                       add_issue,
    input logic                                       add_s2_q,
    input logic        [ DELTA_W-1:0]                 add_delta_q,
    input logic                                       rel_wb,
    input logic                                       s1_vld_q,
    input logic                                       s1_add_q,
    input logic                                       s1_fwd,
    input logic                                       rel_s2_q,
    input logic                                       rel_free,
    input logic        [   REF_W-1:0]                 desc_refcnt,
    input logic                                       rsv_add,
    input km_pool_t                                   rsv_pool_sel,
    input logic        [NUM_POOL-1:0][CELL_CNT_W-1:0] pool_cnt_q,
    input logic        [ NUM_REL-1:0]                 rel_vld_i,
    input logic        [ NUM_REL-1:0]                 rel_rdy_o,
    input km_rel_req_t [ NUM_REL-1:0]                 rel_i
);
  localparam int SQ_DEPTH = 2;
  // one cell at 10 Gbit/s, 0.4 cycles a byte: an RX writer's spare is back before its next cell
  // boundary (km_buf_rxw_chk: no beat lost)
  localparam int RX_SPARE_WAIT = CELL_BYTES * 2 / 5;
  localparam int WAIT_W = $clog2(RX_SPARE_WAIT + 2);

  // cells held outside the free lists: spares, frames; counted from grants and splices
  int unsigned alloc_cnt;
  bit          allocated  [NUM_CELLS];
  km_cell_t    link_mirror[NUM_CELLS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_cnt <= 0;
      for (int i = 0; i < NUM_CELLS; i++) allocated[i] <= 1'b0;
    end else begin
      if (|cell_gnt_o) begin
        assert (!allocated[cell_o])
        else $error("cell %0d handed out twice", cell_o);
        allocated[cell_o] <= 1'b1;
      end
      if (splice_gnt) begin
        km_cell_t c;
        c = splice_head;
        for (int i = 0; i < int'(splice_ncells); i++) begin
          assert (allocated[c])
          else $error("double free of cell %0d", c);
          allocated[c] <= 1'b0;
          if (i == int'(splice_ncells) - 1) begin
            assert (c == splice_tail)
            else $error("freed chain from %0d does not end at its tail", splice_head);
          end
          c = link_mirror[c];
        end
      end
      alloc_cnt <= alloc_cnt + ((|cell_gnt_o) ? 1 : 0) - (splice_gnt ? int'(splice_ncells) : 0);
    end
  end

  always_ff @(posedge clk) begin
    if (lnk_wen) link_mirror[lnk_waddr] <= lnk_wdata;
  end

  // free lists + spare FIFO + allocated = NUM_CELLS
  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n || init_q)
    (int'(fl_cnt_q[0]) + int'(fl_cnt_q[1]) + int'(cfifo_cnt_q) + alloc_cnt) == NUM_CELLS);

  // a list keeps its sentinel: the popped cell is never the tail a splice writes
  a_pop_not_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_gnt |-> fl_cnt_q[pop_sel] >= 2 && fl_head_q[pop_sel] != fl_tail_q[pop_sel]);
  a_sentinel :
  assert property (@(posedge clk) disable iff (!rst_n || init_q)
    fl_cnt_q[0] >= 1 && fl_cnt_q[1] >= 1);

  // a splice never writes the word a pending pop reads
  a_splice_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    splice_gnt && pop_gnt |-> lnk_waddr != lnk_raddr);

  // splice queue: no push when full (a free in s2 is counted), no splice when empty
  a_sq_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_push |-> (int'(sq_cnt_q) < SQ_DEPTH) || splice_gnt);
  a_sq_empty :
  assert property (@(posedge clk) disable iff (!rst_n) splice_gnt |-> sq_cnt_q != '0);

  // one op per 2 cycles: no issue while s1 is busy
  a_issue_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) (rel_issue || add_issue) |-> !s1_vld_q);

  // a descriptor released twice 2 cycles apart: the second takes the first one's write-back
  c_rel_fwd :
  cover property (@(posedge clk) disable iff (!rst_n) s1_vld_q && !s1_add_q && s1_fwd);

  // an RX writer never meets a cell boundary without its spare
  for (genvar c = 0; c < NUM_CH; c++) begin : g_rx_spare
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_q <= '0;
      else if (init_q || !rx_cell_req[c] || rx_cell_gnt[c]) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end

    a_rx_spare :
    assert property (@(posedge clk) disable iff (!rst_n) int'(wait_q) < RX_SPARE_WAIT);
  end

  // a reservation never takes a pool past its limit
  a_pool_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsv_add |-> (int'(pool_cnt_q[rsv_pool_sel]) + RSV_CELLS <=
                 int'(pool_limit[rsv_pool_sel])));

  for (genvar p = 0; p < NUM_POOL; p++) begin : g_pool
    a_pool_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(pool_cnt_q[p]) <= NUM_CELLS);
  end

  // a replica release never finds a zero refcount
  a_refcnt :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_s2_q && !rel_free |-> (desc_refcnt != '0));

  // one access per RAM port per cycle
  a_lr_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({pop_gnt, lr_gnt}));
  a_lw_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({init_q, splice_gnt, lw_gnt}));
  a_dw_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rel_wb, dw_gnt}));
  a_dr_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rel_issue, add_issue, dr_gnt}));

  // a refcount add leaves 1..3 references, never wraps
  a_add_range :
  assert property (@(posedge clk) disable iff (!rst_n) add_s2_q |-> ($signed(
      {2'b00, desc_refcnt}
  ) + $signed(
      {add_delta_q[DELTA_W-1], add_delta_q}
  ) >= 1) && ($signed(
      {2'b00, desc_refcnt}
  ) + $signed(
      {add_delta_q[DELTA_W-1], add_delta_q}
  ) <= 3));

  // release requests hold until taken
  for (genvar r = 0; r < NUM_REL; r++) begin : g_rel
    a_rel_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_vld_i[r] && !rel_rdy_o[r] |=> rel_vld_i[r] && $stable(
        rel_i[r]
    ));
  end
endmodule

bind km_buf_cells km_buf_cells_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pool_limit(host_all_regs_i.pool_limit),
    .init_q(init_q),
    .rx_cell_req(cell_req_i[NUM_TXW+:NUM_CH]),
    .rx_cell_gnt(cell_gnt_o[NUM_TXW+:NUM_CH]),
    .cell_gnt_o(cell_gnt_o),
    .cell_o(cell_o),
    .fl_cnt_q(fl_cnt_q),
    .fl_head_q(fl_head_q),
    .fl_tail_q(fl_tail_q),
    .pop_sel(pop_sel),
    .cfifo_cnt_q(cfifo_cnt_q),
    .splice_gnt(splice_gnt),
    .splice_head(sq_ent.head),
    .splice_tail(sq_ent.tail),
    .splice_ncells(sq_ent.ncells),
    .sq_cnt_q(sq_cnt_q),
    .sq_push(sq_push),
    .lnk_wen(lnk_wen),
    .lnk_waddr(lnk_waddr),
    .lnk_wdata(lnk_wdata),
    .lnk_raddr(lnk_raddr),
    .lr_gnt(lr_gnt),
    .pop_gnt(pop_gnt),
    .lw_gnt(lw_gnt),
    .dw_gnt(dw_gnt),
    .dr_gnt(dr_gnt),
    .rel_issue(rel_issue),
    .add_issue(add_issue),
    .add_s2_q(s2_add_q),
    .add_delta_q(s2_delta_q),
    .rel_wb(rel_wb),
    .s1_vld_q(s1_vld_q),
    .s1_add_q(s1_add_q),
    .s1_fwd(s1_fwd),
    .rel_s2_q(s2_vld_q),
    .rel_free(s2_free_q),
    .desc_refcnt(s2_desc_q.refcnt),
    .rsv_add(rsv_add),
    .rsv_pool_sel(rsv_pool_sel),
    .pool_cnt_q(pool_cnt_q),
    .rel_vld_i(rel_vld_i),
    .rel_rdy_o(rel_rdy_o),
    .rel_i(rel_i)
);
