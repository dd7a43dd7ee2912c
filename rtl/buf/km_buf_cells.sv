// Cell management: link RAM, two free lists with O(1) chain splice, spare-cell FIFO, descriptor
// RAM, pool counts with sop reservations [R7], and the release pipeline (refcount, free at zero;
// refcount adds for frames moved at a commit).
module km_buf_cells
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the pool limits are used
    input  km_regs_t                   host_all_regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       init_done_o,
    // reservations, one per cycle over all writers
    input  logic         [ NUM_WR-1:0] rsv_req_i,
    input  km_pool_t     [ NUM_WR-1:0] rsv_pool_i,
    output logic         [ NUM_WR-1:0] rsv_gnt_o,
    output logic                       rsv_ok_o,         // with the grant: cells reserved
    // spare cells
    input  logic         [ NUM_WR-1:0] cell_req_i,
    output logic         [ NUM_WR-1:0] cell_gnt_o,
    output km_cell_t                   cell_o,
    // link writes: next[addr] = data
    input  logic         [ NUM_WR-1:0] lw_req_i,
    input  km_cell_t     [ NUM_WR-1:0] lw_addr_i,
    input  km_cell_t     [ NUM_WR-1:0] lw_data_i,
    output logic         [ NUM_WR-1:0] lw_gnt_o,
    // link reads, data the cycle after the grant
    input  logic         [NUM_LRD-1:0] lr_req_i,
    input  km_cell_t     [NUM_LRD-1:0] lr_addr_i,
    output logic         [NUM_LRD-1:0] lr_gnt_o,
    output logic         [NUM_LRD-1:0] lr_rvld_o,
    output km_cell_t                   lr_rdata_o,
    // descriptor writes at frame end; the unused part of the reservation returns with it
    input  logic         [ NUM_WR-1:0] dw_req_i,
    input  km_cell_t     [ NUM_WR-1:0] dw_addr_i,
    input  km_buf_desc_t [ NUM_WR-1:0] dw_data_i,
    output logic         [ NUM_WR-1:0] dw_gnt_o,
    // descriptor reads by the channel readers
    input  logic         [ NUM_CH-1:0] dr_req_i,
    input  km_cell_t     [ NUM_CH-1:0] dr_addr_i,
    output logic         [ NUM_CH-1:0] dr_gnt_o,
    output logic         [ NUM_CH-1:0] dr_rvld_o,
    output km_buf_desc_t               dr_rdata_o,
    // releases
    input  logic         [NUM_REL-1:0] rel_vld_i,
    output logic         [NUM_REL-1:0] rel_rdy_o,
    input  km_rel_req_t  [NUM_REL-1:0] rel_i,
    // refcount add (signed), ahead of releases
    input  logic                       add_vld_i,
    output logic                       add_rdy_o,
    input  km_cell_t                   add_head_i,
    input  logic         [DELTA_W-1:0] add_delta_i
);
  localparam int CFIFO_DEPTH = 8;
  localparam int LINE_CELLS = NUM_CH;  // FIFO cells only RX writers may take
  localparam int CFIFO_AW = $clog2(CFIFO_DEPTH);
  localparam int NUM_FL = 2;  // free lists A and B
  localparam logic FL_A = 1'b0;
  localparam logic FL_B = 1'b1;
  localparam int SQ_DEPTH = 2;  // splice queue
  // cells outside the free lists that reservations must not count on: two sentinels, FIFO, spares
  localparam int RSV_MAX = NUM_CELLS - NUM_FL - CFIFO_DEPTH - NUM_WR;
  localparam logic [NUM_WR-1:0] WR_LINE = {{NUM_CH{1'b1}}, {NUM_TXW{1'b0}}};
  localparam logic [NUM_LRD-1:0] LRD_LINE = {{NUM_HRD{1'b0}}, {NUM_CH{1'b1}}};
  localparam int DESC_W = $bits(km_buf_desc_t);
  localparam int CNT_W = CELL_CNT_W + 1;  // headroom for the limit compare


  // ---------------------------------------------------------------- init: build the free lists
  logic     init_q;
  km_cell_t init_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_q + 1'b1;
      if (init_idx_q == km_cell_t'(NUM_CELLS - 1)) init_q <= 1'b0;
    end
  end
  assign init_done_o = !init_q;

  // ---------------------------------------------------------------- pools and reservations
  logic     [  NUM_POOL-1:0][CELL_CNT_W-1:0] pool_cnt_q;
  logic     [CELL_CNT_W-1:0]                 total_cnt_q;
  logic     [  NUM_POOL-1:0]                 pool_ok;
  logic                                      total_ok;
  logic     [    NUM_WR-1:0]                 rsv_elig;
  km_pool_t                                  rsv_pool_sel;
  logic                                      rsv_add;

  // Room is judged from registered compares: for each pool, "one more reservation fits" and "two
  // more fit"; the second applies in the cycle after a reservation into that pool, so one
  // reservation per cycle stays exact while the compare is off the arbitration path.
  logic     [  NUM_POOL-1:0]                 pool_ok1_q;
  logic     [  NUM_POOL-1:0]                 pool_ok2_q;
  logic                                      total_ok1_q;
  logic                                      total_ok2_q;
  logic                                      rsv_add_q;
  km_pool_t                                  rsv_pool_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_ok1_q  <= '0;
      pool_ok2_q  <= '0;
      total_ok1_q <= 1'b0;
      total_ok2_q <= 1'b0;
      rsv_add_q   <= 1'b0;
      rsv_pool_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_POOL; p++) begin
        pool_ok1_q[p] <= (CNT_W'(pool_cnt_q[p]) + CNT_W'(RSV_CELLS)) <=
            CNT_W'(host_all_regs_i.pool_limit[p]);
        pool_ok2_q[p] <= (CNT_W'(pool_cnt_q[p]) + CNT_W'(2 * RSV_CELLS)) <=
            CNT_W'(host_all_regs_i.pool_limit[p]);
      end
      total_ok1_q <= (CNT_W'(total_cnt_q) + CNT_W'(RSV_CELLS)) <= CNT_W'(RSV_MAX);
      total_ok2_q <= (CNT_W'(total_cnt_q) + CNT_W'(2 * RSV_CELLS)) <= CNT_W'(RSV_MAX);
      rsv_add_q   <= rsv_add;
      rsv_pool_q  <= rsv_pool_sel;
    end
  end

  assign total_ok = rsv_add_q ? total_ok2_q : total_ok1_q;
  for (genvar p = 0; p < NUM_POOL; p++) begin : g_pool_ok
    assign pool_ok[p] = total_ok &&
        ((rsv_add_q && (rsv_pool_q == km_pool_t'(p))) ? pool_ok2_q[p] : pool_ok1_q[p]);
  end

  // RX writers always get an answer (ok or refused); host writers wait until their pool has room
  for (genvar w = 0; w < NUM_WR; w++) begin : g_rsv_elig
    if (w < NUM_TXW) begin : g_tx
      assign rsv_elig[w] = rsv_req_i[w] && pool_ok[rsv_pool_i[w]];
    end else begin : g_rx
      assign rsv_elig[w] = rsv_req_i[w];
    end
  end

  km_buf_arb2 #(
      .N(NUM_WR),
      .LINE(WR_LINE)
  ) u_rsv_arb (
      .clk(clk),
      .rst_n(rst_n),
      .en(!init_q),
      .req(rsv_elig),
      .gnt(rsv_gnt_o)
  );

  always_comb begin
    rsv_pool_sel = '0;
    for (int w = 0; w < NUM_WR; w++) begin
      if (rsv_gnt_o[w]) rsv_pool_sel = rsv_pool_sel | rsv_pool_i[w];
    end
  end
  assign rsv_ok_o = pool_ok[rsv_pool_sel];
  assign rsv_add  = (|rsv_gnt_o) && rsv_ok_o;

  // ---------------------------------------------------------------- spare-cell FIFO
  km_cell_t [CFIFO_DEPTH-1:0] cfifo_q;
  logic     [   CFIFO_AW-1:0] cfifo_wr_q;
  logic     [   CFIFO_AW-1:0] cfifo_rd_q;
  logic     [     CFIFO_AW:0] cfifo_cnt_q;
  logic                       cfifo_push;
  logic                       cfifo_pop;

  km_buf_arb2 #(
      .N(NUM_WR),
      .LINE(WR_LINE)
  ) u_cell_arb (
      .clk(clk),
      .rst_n(rst_n),
      .en(cfifo_cnt_q != '0),
      .req(cell_req_i & (WR_LINE | {NUM_WR{cfifo_cnt_q > (CFIFO_AW + 1)'(LINE_CELLS)}})),
      .gnt(cell_gnt_o)
  );
  assign cfifo_pop = |cell_gnt_o;
  assign cell_o = cfifo_q[cfifo_rd_q];

  // ---------------------------------------------------------------- free lists
  // A list pops at t (reads link[head]), loads its head from the link RAM at t+1 and pops again
  // at t+2, so no RAM output reaches a RAM address in one cycle; the two lists alternate.
  km_cell_t [NUM_FL-1:0] fl_head_q;
  km_cell_t [NUM_FL-1:0] fl_tail_q;
  logic [NUM_FL-1:0][CELL_CNT_W-1:0] fl_cnt_q;  // cells in the list, sentinel included
  logic [NUM_FL-1:0][CELL_CNT_W-1:0] fl_cnt_d;
  logic [NUM_FL-1:0] fl_pend_q;  // link read of the head in flight
  logic [NUM_FL-1:0] fl_elig;
  logic pop_sel;  // list popped: FL_A or FL_B
  logic splice_sel_q;  // list with fewer cells, the next splice's
  logic pop_want;
  logic pop_gnt;
  logic splice_gnt;
  km_cell_t pop_cell;

  // a freed chain on its way into a list
  typedef struct packed {
    km_cell_t  head;
    km_cell_t  tail;
    km_ncell_t ncells;
    km_pool_t  pool;
  } splice_ent_t;
  splice_ent_t sq_ent;  // oldest entry of the splice queue, the next splice

  // a list keeps its sentinel, so a splice never writes the word a pending pop reads
  for (genvar l = 0; l < NUM_FL; l++) begin : g_fl_elig
    assign fl_elig[l] = !fl_pend_q[l] && (fl_cnt_q[l] >= CELL_CNT_W'(2));
  end
  assign pop_sel = !fl_elig[FL_A];  // A on a tie
  assign pop_cell = fl_head_q[pop_sel];
  assign pop_want = !init_q && (fl_elig != '0) && (cfifo_cnt_q < (CFIFO_AW + 1)'(CFIFO_DEPTH));
  assign cfifo_push = pop_gnt;

  for (genvar l = 0; l < NUM_FL; l++) begin : g_fl_cnt
    assign fl_cnt_d[l] = fl_cnt_q[l] - CELL_CNT_W'(pop_gnt && (pop_sel == 1'(l))) +
        ((splice_gnt && (splice_sel_q == 1'(l))) ? CELL_CNT_W'(sq_ent.ncells) : '0);
  end

  // ---------------------------------------------------------------- link RAM
  logic                   lnk_wen;
  km_cell_t               lnk_waddr;
  km_cell_t               lnk_wdata;
  logic                   lnk_ren;
  km_cell_t               lnk_raddr;
  km_cell_t               lnk_rdata;
  logic     [NUM_LRD-1:0] lr_line_req;
  logic     [NUM_LRD-1:0] lr_gnt;
  logic                   splice_req;
  logic                   lw_rx_any;
  logic     [ NUM_WR-1:0] lw_gnt;

  // read port: TX readers, then the free-list pop, then host readers
  assign lr_line_req = lr_req_i & LRD_LINE;
  assign pop_gnt = pop_want && !(|lr_line_req);

  km_buf_arb2 #(
      .N(NUM_LRD),
      .LINE(LRD_LINE)
  ) u_lr_arb (
      .clk(clk),
      .rst_n(rst_n),
      .en(!init_q && !pop_gnt),
      .req(lr_req_i),
      .gnt(lr_gnt)
  );
  assign lr_gnt_o = lr_gnt;

  always_comb begin
    lnk_ren   = pop_gnt || (|lr_gnt);
    lnk_raddr = pop_gnt ? pop_cell : '0;
    for (int r = 0; r < NUM_LRD; r++) begin
      if (lr_gnt[r]) lnk_raddr = lnk_raddr | lr_addr_i[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lr_rvld_o <= '0;
    else lr_rvld_o <= lr_gnt;
  end
  assign lr_rdata_o = lnk_rdata;

  // write port: init, RX writers, splice, host writers
  assign lw_rx_any  = |(lw_req_i & WR_LINE);
  assign splice_gnt = splice_req && !init_q && !lw_rx_any;

  km_buf_arb2 #(
      .N(NUM_WR),
      .LINE(WR_LINE)
  ) u_lw_arb (
      .clk(clk),
      .rst_n(rst_n),
      .en(!init_q && !(splice_req && !lw_rx_any)),
      .req(lw_req_i),
      .gnt(lw_gnt)
  );
  assign lw_gnt_o = lw_gnt;

  // ---------------------------------------------------------------- release pipeline
  // issue (descriptor read) -> s1 (word back, forwarded, registered) -> s2 (decision, refcount
  // write-back or free into the splice queue). Issue waits while s1 is busy: one op per 2 cycles.
  logic                        s1_vld_q;  // descriptor of the issued op is read back now
  logic                        s1_add_q;  // the op is a refcount add
  logic                        s1_free_q;
  km_cell_t                    s1_head_q;
  logic         [ DELTA_W-1:0] s1_delta_q;
  logic                        s1_fwd;
  logic                        s2_vld_q;
  logic                        s2_add_q;
  logic                        s2_free_q;
  km_cell_t                    s2_head_q;
  logic         [ DELTA_W-1:0] s2_delta_q;
  km_buf_desc_t                s2_desc_q;
  logic         [ NUM_REL-1:0] rel_gnt;
  km_rel_req_t                 rel_sel;
  km_buf_desc_t                desc_rdata;
  logic                        wb_vld_q;  // refcount written back last cycle
  km_cell_t                    wb_head_q;
  km_buf_desc_t                wb_desc_q;
  logic                        rel_issue;
  logic                        rel_wb;  // refcount write-back this cycle
  logic                        rel_to_free;
  logic                        pipe_free;
  logic                        add_issue;
  logic         [   REF_W-1:0] refcnt_new;
  km_buf_desc_t                wb_desc;
  // splice queue: a free leaves the pipe at once; the splice waits for the link write port
  splice_ent_t  [SQ_DEPTH-1:0] sq_q;
  logic                        sq_wr_q;
  logic                        sq_rd_q;
  logic         [         1:0] sq_cnt_q;
  logic                        sq_push;
  logic                        sq_room;

  assign splice_req = sq_cnt_q != '0;
  assign sq_ent = sq_q[sq_rd_q];

  km_buf_rr #(
      .N(NUM_REL)
  ) u_rel_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (rel_vld_i),
      .adv  (rel_issue),
      .gnt  (rel_gnt)
  );

  // An op issued 2 cycles after another reads on the edge of the first one's write-back and gets
  // the old word: s1 takes last cycle's write-back instead. Address compare only (registers).
  assign s1_fwd = wb_vld_q && (wb_head_q == s1_head_q);

  assign rel_to_free = !s2_add_q && (s2_free_q || (s2_desc_q.refcnt <= REF_W'(1)));
  assign rel_wb = s2_vld_q && !rel_to_free;
  assign sq_push = s2_vld_q && rel_to_free;
  assign refcnt_new = s2_add_q ? REF_W'(DELTA_W'(s2_desc_q.refcnt) + s2_delta_q) :
      s2_desc_q.refcnt - 1'b1;
  always_comb begin
    wb_desc = s2_desc_q;
    wb_desc.refcnt = refcnt_new;
  end

  // The queue counts a free in s2 as in: an op issued now reaches s2 two cycles later, and the
  // splice may not drain in between (RX writers first on the link write port).
  assign sq_room   = (sq_cnt_q + 2'(sq_push)) < 2'(SQ_DEPTH);
  // readers have the descriptor read port first; adds go ahead of releases
  assign pipe_free = !init_q && !(|dr_req_i) && !s1_vld_q && sq_room;
  assign add_issue = pipe_free && add_vld_i;
  assign rel_issue = pipe_free && (|rel_vld_i) && !add_vld_i;
  assign rel_rdy_o = rel_gnt & {NUM_REL{rel_issue}};
  assign add_rdy_o = add_issue;

  always_comb begin
    rel_sel = '0;
    for (int r = 0; r < NUM_REL; r++) begin
      if (rel_gnt[r]) rel_sel = rel_sel | rel_i[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_vld_q   <= 1'b0;
      s1_add_q   <= 1'b0;
      s1_free_q  <= 1'b0;
      s1_head_q  <= '0;
      s1_delta_q <= '0;
      s2_vld_q   <= 1'b0;
      s2_add_q   <= 1'b0;
      s2_free_q  <= 1'b0;
      s2_head_q  <= '0;
      s2_delta_q <= '0;
      s2_desc_q  <= '0;
      wb_vld_q   <= 1'b0;
      wb_head_q  <= '0;
      wb_desc_q  <= '0;
    end else begin
      s1_vld_q <= rel_issue || add_issue;
      if (rel_issue || add_issue) begin
        s1_add_q   <= add_issue;
        s1_free_q  <= !add_issue && rel_sel.free;
        s1_head_q  <= add_issue ? add_head_i : rel_sel.head;
        s1_delta_q <= add_delta_i;
      end
      s2_vld_q <= s1_vld_q;
      if (s1_vld_q) begin
        s2_add_q   <= s1_add_q;
        s2_free_q  <= s1_free_q;
        s2_head_q  <= s1_head_q;
        s2_delta_q <= s1_delta_q;
        s2_desc_q  <= s1_fwd ? wb_desc_q : desc_rdata;
      end
      wb_vld_q <= rel_wb;
      if (rel_wb) begin
        wb_head_q <= s2_head_q;
        wb_desc_q <= wb_desc;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_wr_q  <= 1'b0;
      sq_rd_q  <= 1'b0;
      sq_cnt_q <= '0;
    end else begin
      if (sq_push) sq_wr_q <= !sq_wr_q;
      if (splice_gnt) sq_rd_q <= !sq_rd_q;
      sq_cnt_q <= sq_cnt_q + 2'(sq_push) - 2'(splice_gnt);
    end
  end

  always_ff @(posedge clk) begin
    if (sq_push) begin
      sq_q[sq_wr_q].head   <= s2_head_q;
      sq_q[sq_wr_q].tail   <= s2_desc_q.tail;
      sq_q[sq_wr_q].ncells <= s2_desc_q.ncells;
      sq_q[sq_wr_q].pool   <= s2_desc_q.pool;
    end
  end

  always_comb begin
    lnk_wen   = 1'b0;
    lnk_waddr = '0;
    lnk_wdata = '0;
    if (init_q) begin
      lnk_wen   = 1'b1;
      lnk_waddr = init_idx_q;
      lnk_wdata = init_idx_q + km_cell_t'(NUM_FL);  // even cells chain into A, odd into B
    end else if (splice_gnt) begin
      lnk_wen   = 1'b1;
      lnk_waddr = fl_tail_q[splice_sel_q];
      lnk_wdata = sq_ent.head;
    end else begin
      for (int w = 0; w < NUM_WR; w++) begin
        if (lw_gnt[w]) begin
          lnk_wen   = 1'b1;
          lnk_waddr = lnk_waddr | lw_addr_i[w];
          lnk_wdata = lnk_wdata | lw_data_i[w];
        end
      end
    end
  end

  km_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_link_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (lnk_wen),
      .waddr(lnk_waddr),
      .wdata(lnk_wdata),
      .wmask('1),
      .ren  (lnk_ren),
      .raddr(lnk_raddr),
      .rdata(lnk_rdata)
  );

  // free-list and spare FIFO state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_head_q    <= '0;
      fl_tail_q    <= '0;
      fl_cnt_q     <= '0;
      fl_pend_q    <= '0;
      splice_sel_q <= FL_A;
      cfifo_wr_q   <= '0;
      cfifo_rd_q   <= '0;
      cfifo_cnt_q  <= '0;
    end else begin
      for (int l = 0; l < NUM_FL; l++) begin
        if (init_q) begin
          fl_head_q[l] <= km_cell_t'(l);
          fl_tail_q[l] <= km_cell_t'(NUM_CELLS - NUM_FL + l);
          fl_cnt_q[l]  <= CELL_CNT_W'(NUM_CELLS / NUM_FL);
        end else begin
          fl_cnt_q[l] <= fl_cnt_d[l];
          if (fl_pend_q[l]) fl_head_q[l] <= lnk_rdata;
          if (splice_gnt && (splice_sel_q == 1'(l))) fl_tail_q[l] <= sq_ent.tail;
        end
        fl_pend_q[l] <= pop_gnt && (pop_sel == 1'(l));
      end
      splice_sel_q <= fl_cnt_d[FL_B] < fl_cnt_d[FL_A];  // the next splice joins the shorter list
      if (cfifo_push) cfifo_wr_q <= cfifo_wr_q + 1'b1;
      if (cfifo_pop) cfifo_rd_q <= cfifo_rd_q + 1'b1;
      cfifo_cnt_q <= cfifo_cnt_q + (CFIFO_AW + 1)'(cfifo_push) - (CFIFO_AW + 1)'(cfifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (cfifo_push) cfifo_q[cfifo_wr_q] <= pop_cell;
  end

  // ---------------------------------------------------------------- descriptor RAM
  logic                      dsc_wen;
  km_cell_t                  dsc_waddr;
  km_buf_desc_t              dsc_wdata;
  logic                      dsc_ren;
  km_cell_t                  dsc_raddr;
  logic         [DESC_W-1:0] dsc_rdata;
  logic         [NUM_WR-1:0] dw_gnt;
  logic         [NUM_CH-1:0] dr_gnt;
  km_pool_t                  dw_pool;
  km_ncell_t                 dw_ret;

  km_buf_arb2 #(
      .N(NUM_WR),
      .LINE(WR_LINE)
  ) u_dw_arb (
      .clk(clk),
      .rst_n(rst_n),
      .en(!init_q && !rel_wb),
      .req(dw_req_i),
      .gnt(dw_gnt)
  );
  assign dw_gnt_o = dw_gnt;

  km_buf_rr #(
      .N(NUM_CH)
  ) u_dr_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (dr_req_i & {NUM_CH{!init_q}}),
      .adv  (1'b1),
      .gnt  (dr_gnt)
  );
  assign dr_gnt_o = dr_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dr_rvld_o <= '0;
    else dr_rvld_o <= dr_gnt;
  end

  always_comb begin
    dsc_wen   = rel_wb || (|dw_gnt);
    dsc_waddr = '0;
    dsc_wdata = '0;
    if (rel_wb) begin
      dsc_waddr = s2_head_q;
      dsc_wdata = wb_desc;
    end else begin
      for (int w = 0; w < NUM_WR; w++) begin
        if (dw_gnt[w]) begin
          dsc_waddr = dsc_waddr | dw_addr_i[w];
          dsc_wdata = dsc_wdata | dw_data_i[w];
        end
      end
    end
    dsc_ren   = rel_issue || add_issue || (|dr_gnt);
    dsc_raddr = add_issue ? add_head_i : rel_issue ? rel_sel.head : '0;
    for (int r = 0; r < NUM_CH; r++) begin
      if (dr_gnt[r]) dsc_raddr = dsc_raddr | dr_addr_i[r];
    end
  end
  assign dw_pool = dsc_wdata.pool;
  assign dw_ret  = km_ncell_t'(RSV_CELLS) - dsc_wdata.ncells;

  km_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (dsc_wen),
      .waddr(dsc_waddr),
      .wdata(dsc_wdata),
      .wmask('1),
      .ren  (dsc_ren),
      .raddr(dsc_raddr),
      .rdata(dsc_rdata)
  );
  assign desc_rdata = km_buf_desc_t'(dsc_rdata);
  assign dr_rdata_o = desc_rdata;

  // ---------------------------------------------------------------- pool counters
  // per cycle: one reservation in, one unused remainder back (desc write, applied a cycle
  // later: counts only run high), one frame freed
  logic      ret_vld_q;
  km_pool_t  ret_pool_q;
  km_ncell_t ret_cells_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_vld_q   <= 1'b0;
      ret_pool_q  <= '0;
      ret_cells_q <= '0;
    end else begin
      ret_vld_q   <= |dw_gnt;
      ret_pool_q  <= dw_pool;
      ret_cells_q <= dw_ret;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_cnt_q  <= '0;
      total_cnt_q <= '0;
    end else begin
      for (int p = 0; p < NUM_POOL; p++) begin
        pool_cnt_q[p] <= pool_cnt_q[p]
            + ((rsv_add && (rsv_pool_sel == km_pool_t'(p))) ? CELL_CNT_W'(RSV_CELLS) : '0)
            - ((ret_vld_q && (ret_pool_q == km_pool_t'(p))) ? CELL_CNT_W'(ret_cells_q) : '0)
            - ((splice_gnt && (sq_ent.pool == km_pool_t'(p))) ? CELL_CNT_W'(sq_ent.ncells) : '0);
      end
      total_cnt_q <= total_cnt_q
          + (rsv_add ? CELL_CNT_W'(RSV_CELLS) : '0)
          - (ret_vld_q ? CELL_CNT_W'(ret_cells_q) : '0)
          - (splice_gnt ? CELL_CNT_W'(sq_ent.ncells) : '0);
    end
  end
endmodule
