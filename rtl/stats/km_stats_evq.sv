// Event FIFO for one statistics event source (km_fifo_sync); a push into a full FIFO is refused and
// reported (the caller makes it sticky), never dropped silently.
module km_stats_evq #(
    parameter int WIDTH = 16,
    parameter int DEPTH_LOG2 = 3
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             ovf_o,        // one cycle: push refused, FIFO full
    output logic             vld_o,
    input  logic             pop_i,
    output logic [WIDTH-1:0] data_o
);

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int CNT_W = DEPTH_LOG2 + 1;

  logic             full;
  logic             wr_en;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CNT_W-1:0] count;  // not needed: full and vld_o say all
  /* verilator lint_on UNUSEDSIGNAL */

  // the FIFO never sees a push into full: it is refused here and reported
  assign wr_en = push_i && !full;
  assign ovf_o = push_i && full;

  km_fifo_sync #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wr_en),
      .push_data(push_data_i),
      .pop      (pop_i),
      .not_empty(vld_o),
      .full     (full),
      .count    (count),
      .head     (data_o)
  );

endmodule
