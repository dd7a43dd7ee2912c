// Replica distributor: admitted TT and BE frames and shaper releases go to the queues of every
// channel in their bound mask; a frame the shaper dropped is freed whole and counted. TT pushes of
// the VL being settled wait.
module km_buf_dist
  import km_pkg::*;
  import km_buf_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      tt_vld_i,
    output logic                      tt_rdy_o,
    input  km_txdesc_t                tt_i,
    input  logic                      be_vld_i,
    output logic                      be_rdy_o,
    input  km_txdesc_t                be_i,
    input  logic                      rel_vld_i,
    output logic                      rel_rdy_o,
    input  km_txdesc_t                rel_i,
    input  logic                      rel_drop_i,
    // channel queues
    output logic         [NUM_CH-1:0] push_vld_o,
    input  logic         [NUM_CH-1:0] push_rdy_i,
    output km_txq_push_t              push_o,
    // settle lock: TT pushes of this VL wait; the TT frame being pushed, for the settle start
    input  logic                      lock_vld_i,
    input  km_vl_idx_t                lock_vl_i,
    output logic                      tt_busy_o,
    output km_vl_idx_t                tt_vl_o,
    // whole-frame free and its count
    output logic                      free_vld_o,
    input  logic                      free_rdy_i,
    output km_rel_req_t               free_o,
    output logic                      vlevt_vld_o,
    input  logic                      vlevt_rdy_i,
    output km_vl_evt_t                vlevt_o
);
  localparam int NUM_SRC = 3;  // TT writer, BE writer, shaper

  logic       [NUM_SRC-1:0] req;
  logic       [NUM_SRC-1:0] gnt;
  logic                     busy_q;
  logic                     drop_q;
  logic                     free_done_q;
  logic                     evt_done_q;
  km_txdesc_t               cur_q;
  km_chmask_t               pend_q;
  km_txdesc_t               sel;
  logic                     take;

  assign take = !busy_q;
  assign req  = {rel_vld_i, be_vld_i, tt_vld_i} & {NUM_SRC{take}};

  km_buf_rr #(
      .N(NUM_SRC)
  ) u_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .adv  (1'b1),
      .gnt  (gnt)
  );

  assign tt_rdy_o  = gnt[0];
  assign be_rdy_o  = gnt[1];
  assign rel_rdy_o = gnt[2];
  always_comb begin
    sel = tt_i;
    if (gnt[1]) sel = be_i;
    if (gnt[2]) sel = rel_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      drop_q <= 1'b0;
      free_done_q <= 1'b0;
      evt_done_q <= 1'b0;
      cur_q <= '0;
      pend_q <= '0;
    end else if (!busy_q) begin
      if (|gnt) begin
        busy_q <= 1'b1;
        cur_q <= sel;
        drop_q <= gnt[2] && rel_drop_i;
        pend_q <= (gnt[2] && rel_drop_i) ? '0 : sel.mask;
        free_done_q <= 1'b0;
        evt_done_q <= 1'b0;
      end
    end else if (drop_q) begin
      if (free_rdy_i) free_done_q <= 1'b1;
      if (vlevt_rdy_i) evt_done_q <= 1'b1;
      if ((free_done_q || free_rdy_i) && (evt_done_q || vlevt_rdy_i)) busy_q <= 1'b0;
    end else begin
      pend_q <= pend_q & ~push_rdy_i;
      if ((pend_q & ~push_rdy_i) == '0) busy_q <= 1'b0;
    end
  end

  logic locked;
  assign locked = lock_vld_i && (cur_q.cls == KM_CLS_TT) && (cur_q.vl == lock_vl_i);
  assign push_vld_o = (busy_q && !drop_q && !locked) ? pend_q : '0;
  assign tt_busy_o = busy_q && !drop_q && (cur_q.cls == KM_CLS_TT);
  assign tt_vl_o = cur_q.vl;
  always_comb begin
    push_o.cls  = cur_q.cls;
    push_o.lvl  = cur_q.prio;
    push_o.vl   = cur_q.vl;
    push_o.mask = cur_q.mask;
    push_o.head = cur_q.head;
    push_o.len  = cur_q.len;
  end

  assign free_vld_o  = busy_q && drop_q && !free_done_q;
  assign free_o.free = 1'b1;
  assign free_o.head = cur_q.head;
  assign vlevt_vld_o = busy_q && drop_q && !evt_done_q;
  assign vlevt_o.vld = vlevt_vld_o;
  assign vlevt_o.ctr = KM_VC_TX_DROP;
  assign vlevt_o.vl  = cur_q.vl;
endmodule
