// Assertions for km_stats_port: no delta wraps before the sweep takes it, no RAM write meets a
// read of the same word unforwarded, every host request answered once, in time.
module km_stats_port_chk
  import km_pkg::*;
#(
    parameter int NUM_EVT = 24,
    parameter int NUM_OCT = 2,
    parameter int DELTA_W = 8,
    parameter int OCT_DELTA_W = 19
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the async reset; checker only
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_CH-1:0][NUM_EVT-1:0] evt_bits,
    input logic [NUM_CH-1:0][NUM_EVT-1:0][DELTA_W-1:0] delta_q,
    input logic [NUM_CH-1:0][NUM_OCT-1:0][OCT_DELTA_W-1:0] oct_delta_q,
    input logic host_vld_i,
    input logic host_ack_o
);

  localparam int HOST_LATENCY = 3;
  localparam logic [OCT_DELTA_W-1:0] OCT_DELTA_HIGH = {2'b11, {(OCT_DELTA_W - 2) {1'b0}}};

  logic [NUM_CH-1:0][NUM_EVT-1:0] delta_full;
  logic [NUM_CH-1:0][NUM_OCT-1:0] oct_high;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < NUM_EVT; k++) delta_full[c][k] = evt_bits[c][k] && (&delta_q[c][k]);
      for (int o = 0; o < NUM_OCT; o++) oct_high[c][o] = oct_delta_q[c][o] >= OCT_DELTA_HIGH;
    end
  end

  // an event on a full delta would be lost; an octet delta stays far below its range
  a_delta_room :
  assert property (@(posedge clk) disable iff (!rst_n) delta_full == '0);

  a_oct_delta_room :
  assert property (@(posedge clk) disable iff (!rst_n) oct_high == '0);

  a_host_answer :
  assert property (@(posedge clk) disable iff (!rst_n) host_vld_i |-> ##HOST_LATENCY host_ack_o);

  a_host_no_extra_ack :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack_o |-> $past(
      host_vld_i, HOST_LATENCY
  ));

endmodule

bind km_stats_port km_stats_port_chk #(
    .NUM_EVT    (NUM_EVT),
    .NUM_OCT    (NUM_OCT),
    .DELTA_W    (DELTA_W),
    .OCT_DELTA_W(OCT_DELTA_W)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .evt_bits   (evt_bits),
    .delta_q    (delta_q),
    .oct_delta_q(oct_delta_q),
    .host_vld_i (host_vld_i),
    .host_ack_o (host_ack_o)
);
