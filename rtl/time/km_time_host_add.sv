// Host correction write: adds the written signed ns exactly to the unapplied rest of the host
// term (sign and magnitude, 2^-24 ns) in two cycles, holding the term's drain meanwhile.
module km_time_host_add #(
    parameter int MAG_W = 57
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    we_i,        // HOST_CORR written
    input  logic signed [     31:0] value_i,     // ns
    input  logic                    pend_neg_i,  // the term now
    input  logic        [MAG_W-1:0] pend_mag_i,
    output logic                    hold_o,      // no drain while the sum is formed
    output logic                    load_o,
    output logic                    load_neg_o,
    output logic        [MAG_W-1:0] load_mag_o
);

  localparam int LO_W = 24;  // fraction of a ns
  localparam int HI_W = MAG_W - LO_W;  // whole ns of the term
  localparam int VAL_W = 32;

  // ---------------------------------------------------------------- a1: written magnitude
  logic             a1_vld_q;
  logic             a1_neg_q;
  logic [VAL_W-1:0] a1_mag_q;  // exact, 2^31 included

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_vld_q <= 1'b0;
      a1_neg_q <= 1'b0;
      a1_mag_q <= '0;
    end else begin
      a1_vld_q <= we_i;
      if (we_i) begin
        a1_neg_q <= value_i[VAL_W-1];
        a1_mag_q <= value_i[VAL_W-1] ? -value_i : value_i;
      end
    end
  end

  // ---------------------------------------------------------------- a2: sum, loaded at once
  // With pending p = hi + lo/2^24 and written w (whole ns): same sign, |p| + w; opposite signs,
  // w > |p|: sign of w, w - hi - 1 + (2^24 - lo)/2^24 when lo != 0; else sign of p, hi - w, lo.
  logic [HI_W-1:0] pend_hi;
  logic [LO_W-1:0] pend_lo;
  logic            pend_zero;
  logic            lo_nz;
  logic [  HI_W:0] sum;
  logic [  HI_W:0] w_minus_hi;  // w - hi, borrow in the top bit
  logic [  HI_W:0] w_minus_hi_1;  // w - hi - 1, beside it
  logic [  HI_W:0] hi_minus_w;
  logic [  LO_W:0] lo_neg;
  logic            same_sign;
  logic            w_wins;  // w - |p| > 0

  assign pend_hi      = pend_mag_i[MAG_W-1:LO_W];
  assign pend_lo      = pend_mag_i[LO_W-1:0];
  assign pend_zero    = pend_mag_i == '0;
  assign lo_nz        = pend_lo != '0;
  assign sum          = {1'b0, pend_hi} + (HI_W + 1)'(a1_mag_q);
  assign w_minus_hi   = (HI_W + 1)'(a1_mag_q) - {1'b0, pend_hi};
  assign w_minus_hi_1 = (HI_W + 1)'(a1_mag_q) - {1'b0, pend_hi} - (HI_W + 1)'(1);
  assign hi_minus_w   = {1'b0, pend_hi} - (HI_W + 1)'(a1_mag_q);
  assign lo_neg       = (LO_W + 1)'(1) << LO_W;
  assign same_sign    = pend_zero || (pend_neg_i == a1_neg_q);
  // w > hi + lo: w - hi >= 1 with lo = 0, or w - hi >= 1 and lo != 0 leaves (w - hi - 1) + rest
  assign w_wins       = !w_minus_hi[HI_W] && (w_minus_hi[HI_W-1:0] != '0);

  logic [LO_W:0] lo_rest;  // 2^24 - lo, below 2^24 when lo != 0
  assign lo_rest = lo_neg - {1'b0, pend_lo};

  // top bits: the borrow is known from w_minus_hi, the rest's top bit is 0 where it is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_top;
  assign unused_top = ^{w_minus_hi_1[HI_W], hi_minus_w[HI_W], lo_rest[LO_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_o     <= 1'b0;
      load_neg_o <= 1'b0;
      load_mag_o <= '0;
    end else begin
      load_o <= a1_vld_q;
      if (a1_vld_q) begin
        if (same_sign) begin
          load_neg_o <= a1_neg_q;
          load_mag_o <= sum[HI_W] ? '1 : {sum[HI_W-1:0], pend_lo};  // saturates
        end else if (w_wins) begin
          load_neg_o <= a1_neg_q;
          load_mag_o <= lo_nz ? {w_minus_hi_1[HI_W-1:0], lo_rest[LO_W-1:0]} :
              {w_minus_hi[HI_W-1:0], {LO_W{1'b0}}};
        end else begin
          load_neg_o <= pend_neg_i;
          load_mag_o <= {hi_minus_w[HI_W-1:0], pend_lo};
        end
      end
    end
  end

  assign hold_o = a1_vld_q;

endmodule
