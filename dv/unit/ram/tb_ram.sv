// Unit bench of the RAM wrappers: one instance per shape, the shape picked by +shape=<name>.
// Each shape's tiling is the area rule of the RAM mapping specification worked out by hand
// (macro, count, fold); the bench checks the count on the macro build.
module tb_ram;

  // rf32 1x1
  tb_ram_shape #(
      .NAME       ("1r1w_32x46"),
      .SINGLE_PORT(0),
      .DEPTH      (32),
      .WIDTH      (46),
      .FOLD       (1),
      .MACRO_TYPE ("fakeregfile_32x46"),
      .MACRO_COUNT(1)
  ) u_1r1w_32x46 ();

  // rf64 1x1
  tb_ram_shape #(
      .NAME       ("1r1w_64x64"),
      .SINGLE_PORT(0),
      .DEPTH      (64),
      .WIDTH      (64),
      .FOLD       (1),
      .MACRO_TYPE ("fakeregfile_64x64"),
      .MACRO_COUNT(1)
  ) u_1r1w_64x64 ();

  // rf64 1x2
  tb_ram_shape #(
      .NAME       ("1r1w_64x128"),
      .SINGLE_PORT(0),
      .DEPTH      (64),
      .WIDTH      (128),
      .FOLD       (1),
      .MACRO_TYPE ("fakeregfile_64x64"),
      .MACRO_COUNT(2)
  ) u_1r1w_64x128 ();

  // rf128 1x1
  tb_ram_shape #(
      .NAME       ("1r1w_128x64"),
      .SINGLE_PORT(0),
      .DEPTH      (128),
      .WIDTH      (64),
      .FOLD       (1),
      .MACRO_TYPE ("fakeregfile_128x64"),
      .MACRO_COUNT(1)
  ) u_1r1w_128x64 ();

  // rf64 1x1 fold 4
  tb_ram_shape #(
      .NAME       ("1r1w_256x8"),
      .SINGLE_PORT(0),
      .DEPTH      (256),
      .WIDTH      (8),
      .FOLD       (4),
      .MACRO_TYPE ("fakeregfile_64x64"),
      .MACRO_COUNT(1)
  ) u_1r1w_256x8 ();

  // rf128 1x1 fold 2
  tb_ram_shape #(
      .NAME       ("1r1w_256x17"),
      .SINGLE_PORT(0),
      .DEPTH      (256),
      .WIDTH      (17),
      .FOLD       (2),
      .MACRO_TYPE ("fakeregfile_128x64"),
      .MACRO_COUNT(1)
  ) u_1r1w_256x17 ();

  // rf128 8x1 fold 4
  tb_ram_shape #(
      .NAME       ("1r1w_4096x12"),
      .SINGLE_PORT(0),
      .DEPTH      (4096),
      .WIDTH      (12),
      .FOLD       (4),
      .MACRO_TYPE ("fakeregfile_128x64"),
      .MACRO_COUNT(8)
  ) u_1r1w_4096x12 ();

  // rf128 8x2
  tb_ram_shape #(
      .NAME       ("1r1w_1024x105"),
      .SINGLE_PORT(0),
      .DEPTH      (1024),
      .WIDTH      (105),
      .FOLD       (1),
      .MACRO_TYPE ("fakeregfile_128x64"),
      .MACRO_COUNT(16)
  ) u_1r1w_1024x105 ();

  // rf64 1x1 fold 2, 48 of 64 rows
  tb_ram_shape #(
      .NAME       ("1r1w_96x32"),
      .SINGLE_PORT(0),
      .DEPTH      (96),
      .WIDTH      (32),
      .FOLD       (2),
      .MACRO_TYPE ("fakeregfile_64x64"),
      .MACRO_COUNT(1)
  ) u_1r1w_96x32 ();

  // flops: 163 um2 against rf32 210
  tb_ram_shape #(
      .NAME       ("1r1w_20x13"),
      .SINGLE_PORT(0),
      .DEPTH      (20),
      .WIDTH      (13),
      .FOLD       (1),
      .MACRO_TYPE (""),
      .MACRO_COUNT(0)
  ) u_1r1w_20x13 ();

  // rf128 3x1 fold 2
  tb_ram_shape #(
      .NAME       ("1p_576x32"),
      .SINGLE_PORT(1),
      .DEPTH      (576),
      .WIDTH      (32),
      .FOLD       (2),
      .MACRO_TYPE ("fakeregfile_128x64"),
      .MACRO_COUNT(3)
  ) u_1p_576x32 ();

  // rf128 36x1 fold 2
  tb_ram_shape #(
      .NAME       ("1p_9216x32"),
      .SINGLE_PORT(1),
      .DEPTH      (9216),
      .WIDTH      (32),
      .FOLD       (2),
      .MACRO_TYPE ("fakeregfile_128x64"),
      .MACRO_COUNT(36)
  ) u_1p_9216x32 ();

  // rf32 1x1 fold 4
  tb_ram_shape #(
      .NAME       ("1p_128x8"),
      .SINGLE_PORT(1),
      .DEPTH      (128),
      .WIDTH      (8),
      .FOLD       (4),
      .MACRO_TYPE ("fakeregfile_32x46"),
      .MACRO_COUNT(1)
  ) u_1p_128x8 ();

  // rf128 16x1 fold 2
  tb_ram_shape #(
      .NAME       ("1p_4096x23"),
      .SINGLE_PORT(1),
      .DEPTH      (4096),
      .WIDTH      (23),
      .FOLD       (2),
      .MACRO_TYPE ("fakeregfile_128x64"),
      .MACRO_COUNT(16)
  ) u_1p_4096x23 ();

  // r_256x128 1x1 (rf128 2x2 within 5 %, more macros)
  tb_ram_shape #(
      .NAME       ("1p_256x101"),
      .SINGLE_PORT(1),
      .DEPTH      (256),
      .WIDTH      (101),
      .FOLD       (1),
      .MACRO_TYPE ("fakeram_256x128"),
      .MACRO_COUNT(1)
  ) u_1p_256x101 ();

  // r7_2048x39 2x3
  tb_ram_shape #(
      .NAME       ("1p_4096x105"),
      .SINGLE_PORT(1),
      .DEPTH      (4096),
      .WIDTH      (105),
      .FOLD       (1),
      .MACRO_TYPE ("fakeram7_2048x39"),
      .MACRO_COUNT(6)
  ) u_1p_4096x105 ();

  // r_64x20 1x1
  tb_ram_shape #(
      .NAME       ("1p_48x9"),
      .SINGLE_PORT(1),
      .DEPTH      (48),
      .WIDTH      (9),
      .FOLD       (1),
      .MACRO_TYPE ("fakeram_64x20"),
      .MACRO_COUNT(1)
  ) u_1p_48x9 ();

  // flops: 113 um2 against r_64x20 142
  tb_ram_shape #(
      .NAME       ("1p_20x9"),
      .SINGLE_PORT(1),
      .DEPTH      (20),
      .WIDTH      (9),
      .FOLD       (1),
      .MACRO_TYPE (""),
      .MACRO_COUNT(0)
  ) u_1p_20x9 ();

  initial begin
    #1;
    if (tb_ram_ref_pkg::shapes_started != 1) begin
      $display("TEST FAILED: +shape names no shape of this bench");
      $finish;
    end
  end

endmodule
