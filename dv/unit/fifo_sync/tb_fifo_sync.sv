// Unit bench of km_fifo_sync: one instance per shape, the shape picked by +shape=<name>. The
// storage tiling is the RAM mapping's area rule worked out by hand; the macro build checks it.
module tb_fifo_sync;

  // flops on both builds (4 x 42: 105 um2, below rf32)
  tb_fifo_sync_shape #(
      .NAME       ("4x42"),
      .WIDTH      (42),
      .DEPTH      (4),
      .MACRO_TYPE (""),
      .MACRO_COUNT(0)
  ) u_4x42 ();

  // flops: 595 um2 against 3 rf32 at 629
  tb_fifo_sync_shape #(
      .NAME       ("8x119"),
      .WIDTH      (119),
      .DEPTH      (8),
      .MACRO_TYPE (""),
      .MACRO_COUNT(0)
  ) u_8x119 ();

  // 2 rf32 (419 um2 against 1,420 in flops)
  tb_fifo_sync_shape #(
      .NAME       ("32x71"),
      .WIDTH      (71),
      .DEPTH      (32),
      .MACRO_TYPE ("fakeregfile_32x46"),
      .MACRO_COUNT(2)
  ) u_32x71 ();

  initial begin
    #1;
    if (tb_fifo_ref_pkg::shapes_started != 1) begin
      $display("TEST FAILED: +shape names no shape of this bench");
      $finish;
    end
  end

endmodule
