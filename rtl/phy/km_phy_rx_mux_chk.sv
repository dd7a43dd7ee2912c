// Assertions for km_phy_rx_mux: pairing counts stay small, the open set moves only when an
// adapter is settled, no word comes from a stopped adapter, frames of two adapters never mix.
module km_phy_rx_mux_chk
  import km_pkg::*;
  import km_phy_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic     [NUM_ADAPTER-1:0][2:0] pend_q,
    input logic     [NUM_ADAPTER-1:0]      open_q,
    input logic     [NUM_ADAPTER-1:0]      hold_o,
    input logic     [NUM_ADAPTER-1:0]      vld_i,
    input logic     [NUM_ADAPTER-1:0]      start,
    input logic     [NUM_ADAPTER-1:0]      dead_i,
    input logic                            take_vld,
    input km_rate_e                        take_adp,
    input logic     [            2:0]      debt_q,
    input logic                            vld_o,
    input logic     [            7:0]      word_c,
    input logic     [           63:0]      word_d,
    input km_rate_e                        rate_o
);

  localparam logic signed [2:0] PEND_MAX = 3'sd2;
  localparam int DEBT_MAX = 4;

  // frame open at the output, and the adapter it came from
  logic     out_open_q;
  km_rate_e out_rate_q;
  logic     out_start;
  logic     out_term;

  assign out_start = vld_o && km_phy_has_start(word_c, word_d);
  assign out_term  = vld_o && km_phy_has_term(word_c, word_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q <= 1'b0;
      out_rate_q <= KM_RATE_10G;
    end else if (out_start) begin
      out_open_q <= 1'b1;
      out_rate_q <= rate_o;
    end else if (out_term) begin
      out_open_q <= 1'b0;
    end
  end

  // disable iff samples the reset as a level; it is no synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  for (genvar a = 0; a < NUM_ADAPTER; a++) begin : g_adp
    a_pend_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      $signed(pend_q[a]) <= PEND_MAX && $signed(pend_q[a]) >= -PEND_MAX);

    // pulses and start words keep their pairing across a change of the open set
    a_open_moves_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
      $changed(open_q[a]) |-> pend_q[a] == '0);

    a_hold_only_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      hold_o[a] |-> vld_i[a] && start[a] && open_q[a]);
  end

  a_no_word_from_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_vld |-> !dead_i[take_adp]);

  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
    vld_o && out_open_q |-> rate_o == out_rate_q);

  a_debt_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(debt_q) <= DEBT_MAX);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind km_phy_rx_mux km_phy_rx_mux_chk u_km_phy_rx_mux_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .pend_q  (pend_q),
    .open_q  (open_q),
    .hold_o  (hold_o),
    .vld_i   (vld_i),
    .start   (start),
    .dead_i  (dead_i),
    .take_vld(take_vld),
    .take_adp(take_adp),
    .debt_q  (debt_q),
    .vld_o   (vld_o),
    .word_c  (word_o.c),
    .word_d  (word_o.d),
    .rate_o  (rate_o)
);
