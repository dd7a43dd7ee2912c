// Expiry sweep of stored per-VL times: reads one VL per SWEEP_GAP cycles in a cycle the frame
// path leaves the state RAM's read port free, and marks each time 2^38 to 2^39 ns past as
// expired, unless it was written since the read (the 40-bit compares alias from 2^39 on).
module km_vl_expiry
  import km_pkg::*;
#(
    parameter int NUM_T     = 1,  // stored times per VL
    parameter int SWEEP_GAP = 16  // cycles per VL: a pass takes SWEEP_GAP x NUM_VL cycles
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic       [TCMP_W-1:0]             now_i,
    input  logic                                busy_i,      // the frame path reads this cycle
    output logic                                ren_o,       // sweep read of VL idx_o
    output km_vl_idx_t                          idx_o,
    input  logic       [ NUM_T-1:0]             time_vld_i,  // RAM data, the cycle after ren_o
    input  logic       [ NUM_T-1:0][TCMP_W-1:0] time_i,
    input  logic       [ NUM_T-1:0]             wr_i,        // time t of VL wr_vl_i written now
    input  km_vl_idx_t                          wr_vl_i,
    output logic       [ NUM_T-1:0]             mark_o,      // time t of VL mark_vl_o expired
    output km_vl_idx_t                          mark_vl_o
);

  localparam int GAP_W = $clog2(SWEEP_GAP);
  localparam km_vl_idx_t VL_LAST = km_vl_idx_t'(NUM_VL - 1);
  // top two bits of now - t: 2^38 <= age < 2^39 ns (275 to 550 s)
  localparam logic [1:0] AGE_EXPIRED = 2'b01;

  // x1 RAM data, x2 age, x3 mark
  logic       [GAP_W-1:0]             gap_q;
  logic                               due_q;
  km_vl_idx_t                         idx_q;
  logic                               x1_vld_q;
  km_vl_idx_t                         x1_vl_q;
  logic       [NUM_T-1:0]             x1_dirty_q;  // written since the read
  logic                               x2_vld_q;
  km_vl_idx_t                         x2_vl_q;
  logic       [NUM_T-1:0]             x2_dirty_q;
  logic       [NUM_T-1:0]             x2_tvld_q;
  logic       [NUM_T-1:0][TCMP_W-1:0] x2_time_q;
  logic       [NUM_T-1:0][       1:0] x2_age_top;
  logic                               x3_vld_q;
  km_vl_idx_t                         x3_vl_q;
  logic       [NUM_T-1:0]             x3_dirty_q;
  logic       [NUM_T-1:0]             x3_old_q;

  assign ren_o = due_q && !busy_i;
  assign idx_o = idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
      due_q <= 1'b0;
      idx_q <= '0;
    end else begin
      gap_q <= gap_q + 1'b1;
      due_q <= (due_q && !ren_o) || (gap_q == '1);
      if (ren_o) idx_q <= (idx_q == VL_LAST) ? '0 : idx_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (x1_vld_q) begin
      x2_tvld_q <= time_vld_i;
      x2_time_q <= time_i;
    end
  end

  for (genvar t = 0; t < NUM_T; t++) begin : g_age
    assign x2_age_top[t] = 2'((now_i - x2_time_q[t]) >> (TCMP_W - 2));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_vld_q   <= 1'b0;
      x1_vl_q    <= '0;
      x1_dirty_q <= '0;
      x2_vld_q   <= 1'b0;
      x2_vl_q    <= '0;
      x2_dirty_q <= '0;
      x3_vld_q   <= 1'b0;
      x3_vl_q    <= '0;
      x3_dirty_q <= '0;
      x3_old_q   <= '0;
    end else begin
      x1_vld_q <= ren_o;
      x1_vl_q  <= idx_q;
      x2_vld_q <= x1_vld_q;
      x2_vl_q  <= x1_vl_q;
      x3_vld_q <= x2_vld_q;
      x3_vl_q  <= x2_vl_q;
      for (int t = 0; t < NUM_T; t++) begin
        // a write in the read cycle is not in the read data
        x1_dirty_q[t] <= wr_i[t] && (wr_vl_i == idx_q);
        x2_dirty_q[t] <= x1_dirty_q[t] || (wr_i[t] && (wr_vl_i == x1_vl_q));
        x3_dirty_q[t] <= x2_dirty_q[t] || (wr_i[t] && (wr_vl_i == x2_vl_q));
        x3_old_q[t]   <= x2_tvld_q[t] && (x2_age_top[t] == AGE_EXPIRED);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_T; t++) begin
      mark_o[t] = x3_vld_q && x3_old_q[t] && !x3_dirty_q[t] && !(wr_i[t] && (wr_vl_i == x3_vl_q));
    end
  end
  assign mark_vl_o = x3_vl_q;

endmodule
