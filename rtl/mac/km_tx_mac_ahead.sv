// Line bytes the transmit MAC still holds or has still to frame, against the scheduler's bound on
// what may sit ahead of a lower-class decision (units/mac.rst, PAUSE and priority reaction).
module km_tx_mac_ahead
  import km_pkg::*;
  import km_mac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input km_rate_e rate_i,  // the port rate a frame decided now goes at
    input logic sop_acc_i,  // a sop accepted into the skid
    input logic pre_load_i,  // a frame's PRE chunk formed
    input km_txfr_e fr_state_i,
    input km_len_t count_i,  // bytes of the current frame framed so far
    input km_len_t len_i,  // its length, destination through payload
    input km_rate_e frame_rate_i,
    input logic [NBYTES_W-1:0] tail2_len_i,  // idles of the IDLE chunk still to come
    input logic chunk_vld_i,
    input logic [LANE_W-1:0] chunk_skip_i,
    input logic [NBYTES_W-1:0] chunk_n_i,
    input km_rate_e chunk_rate_i,
    input logic [PACK_FILL_W-1:0] pack_fill_i,
    input km_rate_e pack_rate_i,  // rate of the lanes in the packer
    input logic word_vld_i,
    input km_rate_e word_rate_i,
    output logic ahead_ok_o  // at most AHEAD_MAX bytes, every frame started
);

  localparam int WAIT_W = 3;  // frames accepted whose PRE is not yet formed: at most 3
  localparam int REST_W = 7;  // rest of the current frame, saturating: only <= AHEAD_MAX matters
  localparam int NEAR_W = 6;  // word 8 + packer 16 + chunk 15
  localparam int TAIL_BYTES = FCS_BYTES + IFG_BYTES;  // FCS chunk and IDLE chunk: 16 lanes
  localparam logic [REST_W-1:0] REST_SAT = '1;

  // ---------------------------------------------------------------- frames not yet started
  logic [WAIT_W-1:0] wait_cnt_q;
  logic              pre_d_q;
  logic              waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cnt_q <= '0;
      pre_d_q    <= 1'b0;
    end else begin
      wait_cnt_q <= wait_cnt_q + WAIT_W'(sop_acc_i) - WAIT_W'(pre_load_i);
      pre_d_q    <= pre_load_i;
    end
  end

  // A frame accepted this cycle clears the flag from the next, the first in which the scheduler's
  // stream can be idle; a PRE formed keeps it clear until that frame's rest is in stage 1.
  assign waiting = (wait_cnt_q != '0) || sop_acc_i || pre_d_q;

  // ---------------------------------------------------------------- stage 1: rest and near terms
  km_len_t              padded_len;
  logic    [   LEN_W:0] data_rest;  // data and pad bytes not yet framed, with a borrow bit
  logic    [   LEN_W:0] rest_full;
  logic    [REST_W-1:0] rest_q;
  logic    [NEAR_W-1:0] near_q;
  logic                 other_rate_q;  // bytes at another rate, which drain at that rate

  assign padded_len = (len_i < LEN_W'(MIN_PADDED)) ? LEN_W'(MIN_PADDED) : len_i;
  assign data_rest  = {1'b0, padded_len} - {1'b0, count_i};

  always_comb begin
    unique case (fr_state_i)
      // a length below what was framed (never, asserted) leaves the FCS and IFG only
      FR_DATA, FR_PAD: rest_full = (data_rest[LEN_W] ? '0 : data_rest) + (LEN_W + 1)'(TAIL_BYTES);
      FR_TAIL1: rest_full = (LEN_W + 1)'(TAIL_BYTES);
      FR_TAIL2: rest_full = (LEN_W + 1)'(tail2_len_i);
      default: rest_full = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rest_q       <= '0;
      near_q       <= '0;
      other_rate_q <= 1'b0;
    end else begin
      rest_q <= (rest_full > (LEN_W + 1)'(REST_SAT)) ? REST_SAT : REST_W'(rest_full);
      near_q <= (word_vld_i ? NEAR_W'(LANES) : '0) + NEAR_W'(pack_fill_i) +
                (chunk_vld_i ? NEAR_W'(chunk_skip_i) + NEAR_W'(chunk_n_i) : '0);
      // after a port-rate change the old rate's words hold up the MAC's one output, the idle
      // end of the last IFG included (the framer sends it at once as a GAP chunk)
      other_rate_q <= (word_vld_i && (word_rate_i != rate_i)) ||
                      ((pack_fill_i != '0) && (pack_rate_i != rate_i)) ||
                      (chunk_vld_i && (chunk_rate_i != rate_i)) ||
                      ((fr_state_i != FR_IDLE) && (frame_rate_i != rate_i));
    end
  end

  // ---------------------------------------------------------------- stage 2: bound
  // Two cycles old by then; without a new frame the count only falls, so the flag errs closed.
  // A port-rate change is two cycles late here, inside the scheduler's settle.
  logic ahead_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_ok_q <= 1'b0;
    end else begin
      ahead_ok_q <= !waiting && !other_rate_q &&
                    ((REST_W + 1)'(rest_q) + (REST_W + 1)'(near_q) <= (REST_W + 1)'(AHEAD_MAX));
    end
  end

  assign ahead_ok_o = ahead_ok_q;

endmodule
