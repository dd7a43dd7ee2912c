// VL words owned by the buffer (FLAGS, SIZE; two banks) with their table-bus port, writer lookups,
// the per-VL transmit sequence numbers, the read port of the commit settle, and the TT ring flush
// of disabled channels.
module km_buf_vltab
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the channel enables are used
    input km_regs_t host_all_regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only active is used
    input km_bank_t host_all_bank_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input km_tbus_req_t host_all_tbus_i,
    output km_tbus_rsp_t buf_host_tbus_o,
    output logic init_done_o,
    // lookups by the tt (0) and rc (1) writers: both banks, FLAGS and SIZE
    input logic [1:0] lk_req_i,
    input km_vl_idx_t [1:0] lk_vl_i,
    output logic [1:0] lk_gnt_o,
    output logic [1:0] lk_rvld_o,
    output logic [1:0][1:0][31:0] lk_rdata_o,  // [bank][KM_VLW_FLAGS / KM_VLW_SIZE]
    // sequence numbers: read and advance
    input logic [1:0] sn_req_i,
    input km_vl_idx_t [1:0] sn_vl_i,
    output logic [1:0] sn_gnt_o,
    output logic [1:0] sn_rvld_o,
    output logic [7:0] sn_o,
    // TT ring flush of disabled channels, one VL at a time
    output logic [NUM_CH-1:0] flush_vld_o,
    input logic [NUM_CH-1:0] flush_rdy_i,
    output km_vl_idx_t flush_vl_o,
    // VL word reads by the commit settle (data on lk_rdata_o the cycle after the grant)
    input logic st_rd_req_i,
    input km_vl_idx_t st_rd_vl_i,
    output logic st_rd_gnt_o,
    // VL being settled: the disable flush waits
    input logic lock_vld_i,
    input km_vl_idx_t lock_vl_i
);
  localparam int NUM_BANK = 2;
  localparam int NUM_WORD = 2;  // FLAGS, SIZE
  localparam int SN_W = 8;
  localparam int SWEEP_HOLD_W = 7;  // 128 cycles: longer than admission to ring push
  localparam logic [SN_W-1:0] SN_MAX = 8'd255;
  typedef enum logic [1:0] {
    SW_IDLE,
    SW_HOLD,
    SW_PUSH
  } sweep_state_e;


  // ---------------------------------------------------------------- init: clear both banks and SNs
  logic       init_q;
  km_vl_idx_t init_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_q + 1'b1;
      if (init_idx_q == km_vl_idx_t'(NUM_VL - 1)) init_q <= 1'b0;
    end
  end
  assign init_done_o = !init_q;

  // ---------------------------------------------------------------- table bus
  /* verilator lint_off UNUSEDSIGNAL */  // table and channel are decoded before capture
  km_tbus_req_t tb_q;  // request held until served
  /* verilator lint_on UNUSEDSIGNAL */
  logic         tb_pend_q;
  logic         tb_ours;
  logic         tb_serve;
  logic         tb_rd;
  logic         tb_wr;
  logic         tb_word;
  km_vl_idx_t   tb_vl;
  km_tbus_tag_t tb_ack_q;  // the answered request's tag (its vld)
  logic         tb_rd_q;
  logic         tb_word_q;
  logic         tb_bank_q;

  assign tb_ours = (host_all_tbus_i.vld != '0) && (host_all_tbus_i.tbl == KM_TBL_VL) &&
      (host_all_tbus_i.addr[2:1] == 2'b00) && (host_all_tbus_i.addr[15:3] < 13'(NUM_VL));
  assign tb_serve = tb_pend_q && !init_q;
  assign tb_rd = tb_serve && !tb_q.we;
  assign tb_wr = tb_serve && tb_q.we;
  assign tb_word = tb_q.addr[0];
  assign tb_vl = km_vl_idx_t'(tb_q.addr[15:3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_q <= '0;
      tb_pend_q <= 1'b0;
      tb_ack_q <= '0;
      tb_rd_q <= 1'b0;
      tb_word_q <= 1'b0;
      tb_bank_q <= 1'b0;
    end else begin
      if (tb_ours) begin
        tb_q <= host_all_tbus_i;
        tb_pend_q <= 1'b1;
      end else if (tb_serve) begin
        tb_pend_q <= 1'b0;
      end
      tb_ack_q  <= tb_serve ? tb_q.vld : '0;
      tb_rd_q   <= tb_rd;
      tb_word_q <= tb_word;
      tb_bank_q <= !host_all_bank_i.active;
    end
  end

  // ---------------------------------------------------------------- VL RAMs, read port arbitration
  // table bus first, then the settle, then the writers' lookups
  logic       [NUM_BANK-1:0][NUM_WORD-1:0][31:0] vl_rdata;
  logic                                          vl_ren;
  km_vl_idx_t                                    vl_raddr;
  logic                                          vl_wen;
  km_vl_idx_t                                    vl_waddr;
  logic       [        31:0]                     vl_wdata;
  logic       [NUM_BANK-1:0][NUM_WORD-1:0]       vl_wsel;
  logic                                          st_rd;
  km_vl_idx_t                                    sweep_vl_q;
  logic       [         1:0]                     lk_gnt;

  km_buf_rr #(
      .N(2)
  ) u_lk_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (lk_req_i & {2{!init_q && !tb_rd && !st_rd}}),
      .adv  (1'b1),
      .gnt  (lk_gnt)
  );
  assign lk_gnt_o = lk_gnt;

  always_comb begin
    vl_ren   = tb_rd || st_rd || (|lk_gnt);
    vl_raddr = '0;
    if (tb_rd) vl_raddr = tb_vl;
    else if (st_rd) vl_raddr = st_rd_vl_i;
    else if (lk_gnt[1]) vl_raddr = lk_vl_i[1];
    else vl_raddr = lk_vl_i[0];
    vl_wen   = init_q || tb_wr;
    vl_waddr = init_q ? init_idx_q : tb_vl;
    vl_wdata = init_q ? '0 : tb_q.wdata;
    for (int b = 0; b < NUM_BANK; b++) begin
      for (int w = 0; w < NUM_WORD; w++) begin
        vl_wsel[b][w] = init_q ||
            (tb_wr && (1'(b) == !host_all_bank_i.active) && (1'(w) == tb_word));
      end
    end
  end

  // Both banks' FLAGS and SIZE in one RAM word, all read at vl_raddr. A write is init (every
  // lane at init_idx_q) or one table-bus word (one lane at tb_vl): one address per cycle.
  logic [NUM_BANK-1:0][NUM_WORD-1:0][31:0] vl_wmask;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      for (int w = 0; w < NUM_WORD; w++) begin
        vl_wmask[b][w] = {32{vl_wsel[b][w]}};
      end
    end
  end

  km_ram_1r1w #(
      .DEPTH(NUM_VL),
      .WIDTH(NUM_BANK * NUM_WORD * 32)
  ) u_vl_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (vl_wen),
      .waddr(vl_waddr),
      .wdata({(NUM_BANK * NUM_WORD) {vl_wdata}}),
      .wmask(vl_wmask),
      .ren  (vl_ren),
      .raddr(vl_raddr),
      .rdata(vl_rdata)
  );

  assign st_rd = st_rd_req_i && !init_q && !tb_rd;
  assign st_rd_gnt_o = st_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lk_rvld_o <= '0;
    else lk_rvld_o <= lk_gnt;
  end
  assign lk_rdata_o = vl_rdata;

  always_comb begin
    buf_host_tbus_o = '0;
    buf_host_tbus_o.ack = tb_ack_q;
    if (tb_rd_q) buf_host_tbus_o.rdata = vl_rdata[tb_bank_q][tb_word_q];
  end

  // ---------------------------------------------------------------- disable flush
  // A channel disable flushes every TT ring of the disabled channels, one VL at a time, after
  // frames admitted before it reached their rings.
  sweep_state_e                    sweep_state_q;
  logic                            sweep_restart_q;
  logic         [SWEEP_HOLD_W-1:0] sweep_hold_q;
  logic         [      NUM_CH-1:0] ch_en_q;
  logic         [      NUM_CH-1:0] flush_pend_q;
  logic                            sweep_trig;
  logic                            sweep_locked;

  assign sweep_trig   = |(ch_en_q & ~host_all_regs_i.ch_en);
  assign sweep_locked = lock_vld_i && (lock_vl_i == sweep_vl_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_state_q <= SW_IDLE;
      sweep_hold_q <= '0;
      sweep_vl_q <= '0;
      sweep_restart_q <= 1'b0;
      ch_en_q <= '0;
      flush_pend_q <= '0;
    end else begin
      ch_en_q <= host_all_regs_i.ch_en;
      if (sweep_trig) sweep_restart_q <= 1'b1;
      unique case (sweep_state_q)
        SW_IDLE: begin
          if (sweep_restart_q) begin
            sweep_restart_q <= sweep_trig;
            sweep_hold_q <= '0;
            sweep_state_q <= SW_HOLD;
          end
        end
        SW_HOLD: begin
          sweep_hold_q <= sweep_hold_q + 1'b1;
          sweep_vl_q   <= '0;
          flush_pend_q <= ~host_all_regs_i.ch_en;
          if (sweep_hold_q == '1) sweep_state_q <= SW_PUSH;
        end
        SW_PUSH: begin
          if (!sweep_locked) flush_pend_q <= flush_pend_q & ~flush_rdy_i;
          if (!sweep_locked && ((flush_pend_q & ~flush_rdy_i) == '0)) begin
            flush_pend_q <= ~host_all_regs_i.ch_en;
            if (sweep_restart_q) begin
              sweep_restart_q <= sweep_trig;
              sweep_vl_q <= '0;
            end else if (sweep_vl_q == km_vl_idx_t'(NUM_VL - 1)) begin
              sweep_state_q <= SW_IDLE;
            end else begin
              sweep_vl_q <= sweep_vl_q + 1'b1;
            end
          end
        end
        default: sweep_state_q <= SW_IDLE;
      endcase
    end
  end
  assign flush_vld_o = ((sweep_state_q == SW_PUSH) && !sweep_locked) ? flush_pend_q : '0;
  assign flush_vl_o  = sweep_vl_q;

  // ---------------------------------------------------------------- sequence numbers
  logic                  sn_busy_q;  // read issued last cycle, write back now
  km_vl_idx_t            sn_vl_q;
  logic       [     1:0] sn_gnt;
  logic       [SN_W-1:0] sn_rdata;
  logic       [SN_W-1:0] sn_next;

  km_buf_rr #(
      .N(2)
  ) u_sn_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (sn_req_i & {2{!init_q && !sn_busy_q}}),
      .adv  (1'b1),
      .gnt  (sn_gnt)
  );
  assign sn_gnt_o = sn_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_busy_q <= 1'b0;
      sn_vl_q   <= '0;
      sn_rvld_o <= '0;
    end else begin
      sn_busy_q <= |sn_gnt;
      sn_rvld_o <= sn_gnt;
      if (|sn_gnt) sn_vl_q <= sn_gnt[1] ? sn_vl_i[1] : sn_vl_i[0];
    end
  end

  // 0 for the first frame after reset, then 1..255 wrapping to 1
  assign sn_next = (sn_rdata == SN_MAX) ? SN_W'(1) : sn_rdata + 1'b1;
  assign sn_o = sn_rdata;

  km_ram_1r1w #(
      .DEPTH(NUM_VL),
      .WIDTH(SN_W)
  ) u_sn_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .wen  (init_q || sn_busy_q),
      .waddr(init_q ? init_idx_q : sn_vl_q),
      .wdata(init_q ? '0 : sn_next),
      .wmask('1),
      .ren  (|sn_gnt),
      .raddr(sn_gnt[1] ? sn_vl_i[1] : sn_vl_i[0]),
      .rdata(sn_rdata)
  );
endmodule
