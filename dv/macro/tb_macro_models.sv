// Self-test of the macro models: random accesses to fakeram_32x46 and fakeregfile_32x46 against
// plain arrays; stale outputs must not repeat the last read word, masks and same-edge reads hold.
module tb_macro_models;

  localparam int DEPTH = 32;
  localparam int WIDTH = 46;
  localparam int AW = $clog2(DEPTH);
  localparam int OPS = 20000;
  localparam int STALE_MAX_SAME = 50;  // stale cycles allowed to repeat the last word by chance

  logic clk = 1'b0;

  logic ram_ce;
  logic ram_we;
  logic [AW-1:0] ram_addr;
  logic [WIDTH-1:0] ram_wd;
  logic [WIDTH-1:0] ram_rd;

  logic rf_wen;
  logic [AW-1:0] rf_waddr;
  logic [WIDTH-1:0] rf_wdata;
  logic [WIDTH-1:0] rf_wmask;
  logic rf_ren;
  logic [AW-1:0] rf_raddr;
  logic [WIDTH-1:0] rf_rdata;

  logic [WIDTH-1:0] ram_ref[DEPTH];
  logic [WIDTH-1:0] rf_ref[DEPTH];
  bit ram_written[DEPTH];
  bit rf_written[DEPTH];

  int errors = 0;
  int ram_reads = 0;
  int rf_reads = 0;
  int same_edge_reads = 0;
  int stale_checks = 0;
  int stale_same = 0;

  always #1 clk = ~clk;

  fakeram_32x46 u_ram (
      .clk    (clk),
      .ce_in  (ram_ce),
      .we_in  (ram_we),
      .addr_in(ram_addr),
      .wd_in  (ram_wd),
      .rd_out (ram_rd)
  );

  fakeregfile_32x46 u_rf (
      .wclk     (clk),
      .wen_in   (rf_wen),
      .waddr_in (rf_waddr),
      .wdata_in (rf_wdata),
      .wmask_in (rf_wmask),
      .rclk     (clk),
      .ren_in   (rf_ren),
      .raddr_in (rf_raddr),
      .rdata_out(rf_rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  task automatic check(string what, logic [WIDTH-1:0] got, logic [WIDTH-1:0] want);
    if (got !== want) begin
      errors++;
      if (errors <= 10) $display("ERROR %s: got %h, want %h at %0t", what, got, want, $time);
    end
  endtask

  initial begin
    logic ram_read_q = 1'b0;
    logic rf_read_q = 1'b0;
    logic [WIDTH-1:0] ram_want_q;
    logic [WIDTH-1:0] rf_want_q;
    logic [WIDTH-1:0] ram_last_q = '0;
    logic [WIDTH-1:0] rf_last_q = '0;
    if (!$test$plusargs("km_macro_random")) begin
      $display("TEST FAILED: needs +km_macro_random (two-state run)");
      $finish;
    end
    ram_ce = 1'b0;
    rf_wen = 1'b0;
    rf_ren = 1'b0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      // outputs of the previous edge
      if (ram_read_q) begin
        check("fakeram read", ram_rd, ram_want_q);
        ram_last_q = ram_rd;
      end else begin
        stale_checks++;
        if (ram_rd == ram_last_q) stale_same++;
      end
      if (rf_read_q) begin
        check("fakeregfile read", rf_rdata, rf_want_q);
        rf_last_q = rf_rdata;
      end else begin
        stale_checks++;
        if (rf_rdata == rf_last_q) stale_same++;
      end
      // next accesses; reads only of written words, whose value the reference knows
      ram_ce   = ($urandom_range(3) != 0);
      ram_we   = ($urandom_range(1) == 0);
      ram_addr = AW'($urandom());
      ram_wd   = random_word();
      if (ram_ce && !ram_we && !ram_written[ram_addr]) ram_we = 1'b1;
      ram_read_q = ram_ce && !ram_we;
      if (ram_read_q) begin
        ram_want_q = ram_ref[ram_addr];
        ram_reads++;
      end
      if (ram_ce && ram_we) begin
        ram_ref[ram_addr] = ram_wd;
        ram_written[ram_addr] = 1'b1;
      end
      rf_wen   = ($urandom_range(1) == 0);
      rf_waddr = AW'($urandom_range(7));  // few addresses, so same-edge reads happen
      rf_wdata = random_word();
      rf_wmask = rf_written[rf_waddr] ? random_word() : '1;
      rf_ren   = ($urandom_range(2) != 0);
      rf_raddr = AW'($urandom_range(7));
      if (rf_ren && !rf_written[rf_raddr]) rf_ren = 1'b0;
      rf_read_q = rf_ren;
      if (rf_ren) begin
        rf_want_q = rf_ref[rf_raddr];  // the old word on a same-edge write
        rf_reads++;
        if (rf_wen && rf_waddr == rf_raddr) same_edge_reads++;
      end
      if (rf_wen) begin
        rf_ref[rf_waddr] = (rf_ref[rf_waddr] & ~rf_wmask) | (rf_wdata & rf_wmask);
        rf_written[rf_waddr] = 1'b1;
      end
    end
    $display("reads: fakeram %0d, fakeregfile %0d (%0d on the write's edge)", ram_reads, rf_reads,
             same_edge_reads);
    $display("stale cycles %0d, %0d equal to the last read", stale_checks, stale_same);
    if (stale_same > STALE_MAX_SAME) begin
      errors++;
      $display("ERROR stale output repeats the last read word");
    end
    if (ram_reads < OPS / 4 || rf_reads < OPS / 4 || same_edge_reads < OPS / 50) begin
      errors++;
      $display("ERROR too few reads");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
