// Icarus check of gate_x's macro checks (the icarus_models.py copies): known accesses raise
// nothing, each unknown control raises its one error; gate_x.sh compares both lists.
`timescale 1ns / 1ps
module km_gate_x_models;
  localparam string RF_WRITE = "waddr_in or wmask_in unknown on a write";
  localparam string RF_WEN = "wen_in unknown";
  localparam string RF_READ = "raddr_in unknown on a read";
  localparam string RF_REN = "ren_in unknown";
  localparam string RAM_ACCESS = "we_in or addr_in unknown on an access";
  localparam string RAM_CE = "ce_in unknown";

  logic         clk = 1'b0;
  logic         rf_wen;
  logic [  5:0] rf_waddr;
  logic [ 63:0] rf_wdata;
  logic [ 63:0] rf_wmask;
  logic         rf_ren;
  logic [  5:0] rf_raddr;
  logic [  5:0] ram_addr;
  logic         ram_ce;
  logic         ram_we;
  wire  [ 63:0] rf64_rdata;
  wire  [ 45:0] rf46_rdata;
  wire  [255:0] ram_rdata;

  always #1.0 clk = ~clk;

  // the widest regfile, and the one whose address and mask are 51 bits together
  fakeregfile_64x64 u_rf64 (
      .rdata_out(rf64_rdata),
      .wdata_in (rf_wdata),
      .raddr_in (rf_raddr),
      .waddr_in (rf_waddr),
      .wmask_in (rf_wmask),
      .wen_in   (rf_wen),
      .ren_in   (rf_ren),
      .wclk     (clk),
      .rclk     (clk)
  );

  fakeregfile_32x46 u_rf46 (
      .rdata_out(rf46_rdata),
      .wdata_in (rf_wdata[45:0]),
      .raddr_in (rf_raddr[4:0]),
      .waddr_in (rf_waddr[4:0]),
      .wmask_in (rf_wmask[45:0]),
      .wen_in   (rf_wen),
      .ren_in   (rf_ren),
      .wclk     (clk),
      .rclk     (clk)
  );

  fakeram7_256x256 u_ram (
      .rd_out (ram_rdata),
      .wd_in  ({4{rf_wdata}}),
      .addr_in({2'b00, ram_addr}),
      .we_in  (ram_we),
      .ce_in  (ram_ce),
      .clk    (clk)
  );

  task automatic expect_error(string inst, string msg);
    $display("expect: km_gate_x_models.%s.u_model: %s", inst, msg);
  endtask

  // inputs change on the falling edge; the checks sample on the rising one
  task automatic step();
    @(negedge clk);
  endtask

  initial begin
    rf_wen   = 1'b0;
    rf_waddr = '0;
    rf_wdata = '0;
    rf_wmask = '0;
    rf_ren   = 1'b0;
    rf_raddr = '0;
    ram_ce   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = '0;
    step();
    // known writes and reads, masks of every kind: nothing expected
    for (int i = 0; i < 8; i++) begin
      rf_wen   = 1'b1;
      rf_waddr = 6'(i * 7);
      rf_wdata = {2{32'(i) * 32'h9e37_79b9}};
      rf_wmask = (i % 4 == 0) ? '0 : (i % 4 == 1) ? '1 : {32'hffff_0000, 32'h0000_ffff};
      rf_ren   = 1'b1;
      rf_raddr = 6'(i);
      ram_ce   = 1'b1;
      ram_we   = i[0];
      ram_addr = 6'(i);
      step();
    end
    // unknown controls while idle are not accesses: nothing expected
    rf_wen   = 1'b0;
    rf_ren   = 1'b0;
    ram_ce   = 1'b0;
    rf_waddr = 'x;
    rf_wmask = 'x;
    rf_raddr = 'x;
    ram_addr = 'x;
    ram_we   = 1'bx;
    step();
    // one unknown bit at a time, on an access
    rf_waddr = '0;
    rf_wmask = '1;
    rf_raddr = '0;
    ram_addr = '0;
    ram_we = 1'b0;
    rf_wen = 1'b1;
    rf_waddr[0] = 1'bx;
    expect_error("u_rf64", RF_WRITE);
    expect_error("u_rf46", RF_WRITE);
    step();
    rf_waddr = '0;
    rf_wmask[45] = 1'bx;
    expect_error("u_rf64", RF_WRITE);
    expect_error("u_rf46", RF_WRITE);
    step();
    rf_wmask = '1;
    rf_wmask[63] = 1'bz;
    expect_error("u_rf64", RF_WRITE);
    step();
    rf_wmask = '0;
    rf_wmask[0] = 1'bx;
    expect_error("u_rf64", RF_WRITE);
    expect_error("u_rf46", RF_WRITE);
    step();
    rf_wmask = '1;
    rf_wen   = 1'bx;
    expect_error("u_rf64", RF_WEN);
    expect_error("u_rf46", RF_WEN);
    step();
    rf_wen      = 1'b0;
    rf_ren      = 1'b1;
    rf_raddr[4] = 1'bx;
    expect_error("u_rf64", RF_READ);
    expect_error("u_rf46", RF_READ);
    step();
    rf_raddr = '0;
    rf_ren   = 1'bx;
    expect_error("u_rf64", RF_REN);
    expect_error("u_rf46", RF_REN);
    step();
    rf_ren      = 1'b0;
    ram_ce      = 1'b1;
    ram_addr[5] = 1'bx;
    expect_error("u_ram", RAM_ACCESS);
    step();
    ram_addr = '0;
    ram_we   = 1'bx;
    expect_error("u_ram", RAM_ACCESS);
    step();
    ram_we = 1'b0;
    ram_ce = 1'bx;
    expect_error("u_ram", RAM_CE);
    step();
    ram_ce = 1'b0;
    step();
    $display("gate_x models: done");
    $finish;
  end
endmodule
