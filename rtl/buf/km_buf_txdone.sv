// Done FIFO of km_buf_txq: transmit dones in order, and per queue whether an aborted RC/BE frame
// of it waits here for its requeue (that queue's head is hidden from the scheduler meanwhile).
module km_buf_txdone
  import km_pkg::*;
  import km_buf_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the start time is for the scheduler and statistics
    input  km_txdone_t                 done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       pop_i,
    output logic                       any_o,
    output logic                       full_o,
    output km_done_ent_t               cur_o,
    output logic         [NUM_TXQ-1:0] hide_o
);
  localparam int AW = $clog2(DEPTH);

  km_done_ent_t [DEPTH-1:0] ent_q;
  logic         [DEPTH-1:0] live_q;
  logic         [   AW-1:0] wr_q;
  logic         [   AW-1:0] rd_q;
  logic         [     AW:0] cnt_q;

  assign any_o  = (cnt_q != '0);
  assign full_o = (cnt_q == (AW + 1)'(DEPTH));
  assign cur_o  = ent_q[rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q   <= '0;
      rd_q   <= '0;
      cnt_q  <= '0;
      live_q <= '0;
    end else begin
      if (push_i) wr_q <= wr_q + 1'b1;
      if (pop_i) rd_q <= rd_q + 1'b1;
      cnt_q <= cnt_q + (AW + 1)'(push_i) - (AW + 1)'(pop_i);
      for (int i = 0; i < DEPTH; i++) begin
        if (push_i && (wr_q == AW'(i))) live_q[i] <= 1'b1;
        else if (pop_i && (rd_q == AW'(i))) live_q[i] <= 1'b0;
      end
    end
  end

  // entries are read only while live
  always_ff @(posedge clk) begin
    if (push_i) begin
      ent_q[wr_q].aborted <= done_i.aborted;
      ent_q[wr_q].src <= done_i.src;
      ent_q[wr_q].head <= done_i.head;
      ent_q[wr_q].len <= done_i.len;
    end
  end

  // from the cycle after an aborted RC/BE done until its requeue or release
  always_comb begin
    hide_o = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (live_q[i] && ent_q[i].aborted && (ent_q[i].src != KM_SRC_TT)) begin
        if (ent_q[i].src == KM_SRC_BE) hide_o[TXQ_BE] = 1'b1;
        else hide_o[ent_q[i].src-KM_SRC_RC0] = 1'b1;
      end
    end
  end
endmodule
