// Free-running testbench clock with its own ppm offset and start phase, both from the seed; a
// case may stop a PHY clock for a while (it then holds low), and a PHY clock of a rate the case
// never uses stops low for good once traffic runs (km_tb_clk_idle).
module km_tb_clk #(
    parameter real PERIOD_NS = 2.0,
    parameter int  ID        = 0
) (
    output logic clk
);
  timeunit 1ns; timeprecision 1fs;
  import km_tb_dpi_pkg::*;

  real half_ns;
  real ppm;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ppm = km_tb_clock_ppm(seed, ID);
    if ($value$plusargs($sformatf("ppm%0d=%%f", ID), ppm))  // a test may pin one clock's offset
      $display("tb: clock %0d at %.2f ppm", ID, ppm);
    half_ns = PERIOD_NS * (1.0 + ppm * 1.0e-6) / 2.0;
    clk = 1'b0;
    #(1.0 + km_tb_clock_phase(seed, ID) * PERIOD_NS);  // after the power-on reset edge
    if (km_tb_clk_gated(ID) != 0) begin
      forever begin
        #(half_ns);
        if (clk || km_tb_clk_stopped(ID) == 0) clk = ~clk;
      end
    end else begin
      bit may_park;
      may_park = ID >= CLK_ID_PHY && !$test$plusargs("no_clk_park");  // +no_clk_park: all run
      forever begin
        #(half_ns);
        clk = ~clk;
        if (!clk && may_park && km_tb_clk_idle(ID) != 0) break;
      end
      clk_parked[ID] = 1'b1;
      $display("tb: clock %0d parked at %.0f ns, its adapter unused", ID, $realtime);
    end
  end
endmodule
