// Bound checker for km_tx_mac_ahead: the pipelined flag never overstates the room, and the
// framer never frames past a frame's length.
module km_tx_mac_ahead_chk
  import km_pkg::*;
  import km_mac_pkg::*;
(
    input logic                       clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input km_rate_e                   rate_i,
    input logic                       sop_acc_i,
    input logic                       pre_load_i,
    input km_txfr_e                   fr_state_i,
    input km_len_t                    count_i,
    input km_len_t                    len_i,
    input km_rate_e                   frame_rate_i,
    input logic     [   NBYTES_W-1:0] tail2_len_i,
    input logic                       chunk_vld_i,
    input logic     [     LANE_W-1:0] chunk_skip_i,
    input logic     [   NBYTES_W-1:0] chunk_n_i,
    input km_rate_e                   chunk_rate_i,
    input logic     [PACK_FILL_W-1:0] pack_fill_i,
    input km_rate_e                   pack_rate_i,
    input logic                       word_vld_i,
    input km_rate_e                   word_rate_i,
    input logic                       ahead_ok_o,
    input logic     [            2:0] wait_cnt_i
);

  // The same count, this cycle, without the pipeline: what the MAC holds now.
  int   padded;
  int   rest_now;
  int   ahead_now;
  logic other_now;

  always_comb begin
    padded = (int'(len_i) < MIN_PADDED) ? MIN_PADDED : int'(len_i);
    case (fr_state_i)
      FR_DATA, FR_PAD: rest_now = padded - int'(count_i) + FCS_BYTES + IFG_BYTES;
      FR_TAIL1: rest_now = FCS_BYTES + IFG_BYTES;
      FR_TAIL2: rest_now = int'(tail2_len_i);
      default: rest_now = 0;
    endcase
    ahead_now = rest_now + int'(pack_fill_i) + (word_vld_i ? LANES : 0) +
                (chunk_vld_i ? int'(chunk_skip_i) + int'(chunk_n_i) : 0);
    other_now = (word_vld_i && word_rate_i != rate_i) ||
                (pack_fill_i != '0 && pack_rate_i != rate_i) ||
                (chunk_vld_i && chunk_rate_i != rate_i) ||
                (fr_state_i != FR_IDLE && frame_rate_i != rate_i);
  end

  // A frame accepted in the flag's own cycle is not counted: the flag drops in the next one.
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_ok_o |-> ahead_now <= AHEAD_MAX)
  else $error("km_tx_mac: ahead flag set with %0d line bytes in the MAC", ahead_now);

  a_ahead_started :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_ok_o |-> wait_cnt_i == '0)
  else $error("km_tx_mac: ahead flag set with a frame accepted and not yet started");

  a_ahead_closes :
  assert property (@(posedge clk) disable iff (!rst_n) sop_acc_i |=> !ahead_ok_o)
  else $error("km_tx_mac: ahead flag still set the cycle after a frame was accepted");

  // once the port rate has been stable for two cycles (the flag's pipeline), everything the MAC
  // holds is at it, the idle end of the last IFG included
  a_ahead_one_rate :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_ok_o && $stable(
      rate_i
  ) && rate_i == $past(
      rate_i, 2
  ) |-> !other_now)
  else $error("km_tx_mac: ahead flag set with bytes at another rate in the MAC");

  // the rest of a frame comes from its length, so the beats never run past it
  a_len_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
    fr_state_i == FR_DATA || fr_state_i == FR_PAD |-> int'(count_i) < padded)
  else $error("km_tx_mac: %0d bytes framed of a frame of length %0d", count_i, len_i);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_cnt_i <= 3'd3 && !(pre_load_i && wait_cnt_i == '0))
  else $error("km_tx_mac: frames waiting for their PRE out of range");

  c_ahead_closed :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(ahead_ok_o) && !sop_acc_i);

endmodule

bind km_tx_mac_ahead km_tx_mac_ahead_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rate_i      (rate_i),
    .sop_acc_i   (sop_acc_i),
    .pre_load_i  (pre_load_i),
    .fr_state_i  (fr_state_i),
    .count_i     (count_i),
    .len_i       (len_i),
    .frame_rate_i(frame_rate_i),
    .tail2_len_i (tail2_len_i),
    .chunk_vld_i (chunk_vld_i),
    .chunk_skip_i(chunk_skip_i),
    .chunk_n_i   (chunk_n_i),
    .chunk_rate_i(chunk_rate_i),
    .pack_fill_i (pack_fill_i),
    .pack_rate_i (pack_rate_i),
    .word_vld_i  (word_vld_i),
    .word_rate_i (word_rate_i),
    .ahead_ok_o  (ahead_ok_o),
    .wait_cnt_i  (wait_cnt_q)
);
