// One pending time-correction term of km_time_base, held as sign and magnitude (2^-24 ns) and
// drained by at most slew_max per cycle while take_i is high.
module km_time_slew #(
    parameter int MAG_W = 48
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             load_i,      // overwrite the pending term
    input  logic             load_neg_i,
    input  logic [MAG_W-1:0] load_mag_i,
    input  logic [     23:0] slew_max_i,
    input  logic             take_i,      // this term drains this cycle
    output logic             busy_o,      // term not yet fully applied
    output logic             neg_o,       // the unapplied rest
    output logic [MAG_W-1:0] mag_o,
    output logic             amt_vld_o,   // amt_o is applied to time this cycle
    output logic             amt_neg_o,
    output logic [     23:0] amt_o        // registered slew amount, 2^-24 ns
);

  localparam int LO_W = 24;
  localparam int HI_W = MAG_W - LO_W;

  logic            neg_q;
  logic [HI_W-1:0] mag_hi_q;
  logic [LO_W-1:0] mag_lo_q;
  logic [  LO_W:0] lo_diff;
  logic            lo_borrow;
  logic            hi_nz;
  logic            full_step;
  logic [HI_W-1:0] mag_hi_dec;
  logic            amt_vld_q;
  logic            amt_neg_q;
  logic [LO_W-1:0] amt_q;

  // The borrow of the low subtract doubles as the compare mag < slew_max; the high part is
  // decremented in parallel and selected by that borrow, so one 24-bit subtract per cycle.
  assign lo_diff    = {1'b0, mag_lo_q} - {1'b0, slew_max_i};
  assign lo_borrow  = lo_diff[LO_W];
  assign hi_nz      = |mag_hi_q;
  assign full_step  = hi_nz || !lo_borrow;
  assign mag_hi_dec = mag_hi_q - HI_W'(1);
  assign busy_o     = hi_nz || (|mag_lo_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neg_q    <= 1'b0;
      mag_hi_q <= '0;
      mag_lo_q <= '0;
    end else if (load_i) begin
      neg_q    <= load_neg_i;
      mag_hi_q <= load_mag_i[MAG_W-1:LO_W];
      mag_lo_q <= load_mag_i[LO_W-1:0];
    end else if (take_i && busy_o) begin
      if (full_step) begin
        mag_lo_q <= lo_diff[LO_W-1:0];
        if (lo_borrow) begin
          mag_hi_q <= mag_hi_dec;
        end
      end else begin
        mag_lo_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amt_vld_q <= 1'b0;
      amt_neg_q <= 1'b0;
      amt_q     <= '0;
    end else begin
      amt_vld_q <= take_i && busy_o && !load_i;
      amt_neg_q <= neg_q;
      amt_q     <= full_step ? slew_max_i : mag_lo_q;
    end
  end

  assign neg_o     = neg_q;
  assign mag_o     = {mag_hi_q, mag_lo_q};
  assign amt_vld_o = amt_vld_q;
  assign amt_neg_o = amt_neg_q;
  assign amt_o     = amt_q;

endmodule
