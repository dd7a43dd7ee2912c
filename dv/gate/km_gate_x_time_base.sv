// Icarus X check of the km_time_base netlist alone: every flop starts X, inputs idle (registers
// zero), reset held then released; every output bit must be 0 or 1 from CHECK_FROM cycles on.
`timescale 1ns / 1ps
module km_gate_x_time_base;
  localparam int REGS_W = 1202;  // packed widths of km_regs_t (bench), km_tctl_t, km_time_t
  localparam int TCTL_W = 165;
  localparam int TIME_W = 277;
  localparam int RESET_CYCLES = 16;  // no synchronizer inside: reset comes synchronized
  localparam int CHECK_FROM = 2;  // cycles after release
  localparam int RUN_CYCLES = 400;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic [REGS_W-1:0] host_all_regs = '0;
  logic [TCTL_W-1:0] sync_time_ctl = '0;
  wire  [TIME_W-1:0] time_all_time;

  km_time_base u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_all_regs_i(host_all_regs),
      .sync_time_ctl_i(sync_time_ctl),
      .time_all_time_o(time_all_time)
  );

  always #1 clk = ~clk;  // 500 MHz core clock

  int cycle = 0;
  int bad_cycles = 0;
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle >= RESET_CYCLES + CHECK_FROM && $isunknown(time_all_time)) begin
      if (bad_cycles < 10)
        $display("X: time_all_time_o = %b at cycle %0d", time_all_time, cycle - RESET_CYCLES);
      bad_cycles <= bad_cycles + 1;
    end
  end

  initial begin
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (RUN_CYCLES) @(negedge clk);
    if (bad_cycles == 0)
      $display(
          "GATE X PASS: km_time_base outputs known from cycle %0d to %0d after reset",
          CHECK_FROM,
          RUN_CYCLES
      );
    else $display("GATE X FAIL: km_time_base outputs unknown in %0d cycles", bad_cycles);
    $finish;
  end
endmodule
