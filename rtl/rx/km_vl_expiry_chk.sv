// Assertions for km_vl_expiry: sweep index, free read cycles, a mark follows its own read and
// never covers a time written since. Simulation and lint only.
module km_vl_expiry_chk
  import km_pkg::*;
#(
    parameter int NUM_T = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   busy,
    input logic                   ren,
    input km_vl_idx_t             idx,
    input logic       [NUM_T-1:0] wr,
    input km_vl_idx_t             wr_vl,
    input logic       [NUM_T-1:0] mark,
    input km_vl_idx_t             mark_vl
);

  localparam int SWEEP_LAT = 3;  // read to mark

  logic chk_rst;
  assign chk_rst = !rst_n;

  a_idx :
  assert property (@(posedge clk) disable iff (chk_rst) int'(idx) < NUM_VL);
  a_port :
  assert property (@(posedge clk) disable iff (chk_rst) !(ren && busy));

  logic       [SWEEP_LAT-1:0][NUM_T-1:0] wr_hist_q;
  km_vl_idx_t                            wr_vl_hist_q[SWEEP_LAT];
  logic       [SWEEP_LAT-1:0]            ren_hist_q;
  km_vl_idx_t                            idx_hist_q  [SWEEP_LAT];
  logic       [    NUM_T-1:0]            written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_hist_q  <= '0;
      ren_hist_q <= '0;
    end else begin
      wr_hist_q  <= {wr_hist_q[SWEEP_LAT-2:0], wr};
      ren_hist_q <= {ren_hist_q[SWEEP_LAT-2:0], ren};
    end
  end

  always_ff @(posedge clk) begin
    wr_vl_hist_q[0] <= wr_vl;
    idx_hist_q[0]   <= idx;
    for (int i = 1; i < SWEEP_LAT; i++) begin
      wr_vl_hist_q[i] <= wr_vl_hist_q[i-1];
      idx_hist_q[i]   <= idx_hist_q[i-1];
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_T; t++) begin
      written[t] = wr[t] && (wr_vl == mark_vl);
      for (int i = 0; i < SWEEP_LAT; i++) begin
        if (wr_hist_q[i][t] && (wr_vl_hist_q[i] == mark_vl)) written[t] = 1'b1;
      end
    end
  end

  a_mark_write :
  assert property (@(posedge clk) disable iff (chk_rst) (mark & written) == '0);
  a_mark_read :
  assert property (@(posedge clk) disable iff (chk_rst)
      (mark != '0) |-> ren_hist_q[SWEEP_LAT-1] && (idx_hist_q[SWEEP_LAT-1] == mark_vl));

  c_mark :
  cover property (@(posedge clk) mark != '0);

endmodule

bind km_vl_expiry km_vl_expiry_chk #(
    .NUM_T(NUM_T)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .busy   (busy_i),
    .ren    (ren_o),
    .idx    (idx_o),
    .wr     (wr_i),
    .wr_vl  (wr_vl_i),
    .mark   (mark_o),
    .mark_vl(mark_vl_o)
);
