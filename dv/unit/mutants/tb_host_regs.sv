// km_host_regs against the register map (bench configuration): reset values, write and read
// back of the per-rate arrays, the TIME_LO/TIME_HI latch, the COMMIT_STATUS fields and RO errors.
module tb_host_regs;
  import km_pkg::*;
  import km_host_pkg::*;

  localparam int IRQ_W = $bits(km_irq_src_t);
  localparam int BENCH_CELLS = 256;  // 16 KB buffer of 64-byte cells

  logic                                        clk = 1'b0;
  logic                                        rst_n = 1'b1;
  logic                                        acc_vld;
  logic              [15:0]                    acc_off;
  logic                                        acc_we;
  logic              [31:0]                    acc_wdata;
  logic              [ 3:0]                    acc_sel;
  logic                                        acc_fire;
  logic                                        acc_err;
  logic              [31:0]                    acc_rdata;
  logic                                        active;
  km_commit_status_t                           commit_status;
  km_time_t                                    time_now;
  km_sync_status_t                             sync_status;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        bank_we;
  logic                                        bank_wdata;
  km_regs_t                                    regs;
  km_bank_t                                    bank;
  km_rate_e          [NUM_CH-1:0]              rate;
  km_rate_e          [NUM_CH-1:0]              rate_shadow;
  logic                                        irq_clear_we;
  logic              [IRQ_W-1:0]               irq_clear_mask;
  logic                                        irq_enable_we;
  logic              [IRQ_W-1:0]               irq_enable_out;
  /* verilator lint_on UNUSEDSIGNAL */
  int                                          errors = 0;
  int                                          checks = 0;

  always #1 clk = ~clk;

  km_host_regs u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .acc_vld_i       (acc_vld),
      .acc_off_i       (acc_off),
      .acc_we_i        (acc_we),
      .acc_wdata_i     (acc_wdata),
      .acc_sel_i       (acc_sel),
      .acc_fire_i      (acc_fire),
      .acc_err_o       (acc_err),
      .acc_rdata_o     (acc_rdata),
      .shadow_locked_i (1'b0),
      .active_i        (active),
      .commit_status_i (commit_status),
      .bank_we_o       (bank_we),
      .bank_wdata_o    (bank_wdata),
      .regs_o          (regs),
      .bank_o          (bank),
      .rate_o          (rate),
      .rate_shadow_o   (rate_shadow),
      .time_i          (time_now),
      .sync_status_i   (sync_status),
      .irq_status_i    ('0),
      .irq_enable_i    ('0),
      .irq_clear_we_o  (irq_clear_we),
      .irq_clear_mask_o(irq_clear_mask),
      .irq_enable_we_o (irq_enable_we),
      .irq_enable_o    (irq_enable_out)
  );

  // one access as the request stage presents it: decode cycle, then the cycle that fires
  task automatic access(input logic [15:0] off, input logic we, input logic [31:0] wdata,
                        output logic [31:0] rdata, output logic err);
    acc_vld   <= 1'b1;
    acc_off   <= off;
    acc_we    <= we;
    acc_wdata <= wdata;
    acc_sel   <= 4'hF;
    acc_fire  <= 1'b0;
    @(posedge clk);
    acc_fire <= 1'b1;
    @(negedge clk);
    rdata = acc_rdata;
    err   = acc_err;
    @(posedge clk);
    acc_vld  <= 1'b0;
    acc_fire <= 1'b0;
    @(posedge clk);
  endtask

  task automatic check_read(input string name, input logic [15:0] off, input logic [31:0] expected);
    logic [31:0] rdata;
    logic err;
    access(off, 1'b0, '0, rdata, err);
    checks++;
    if (err || rdata !== expected) begin
      $display("ERROR: %s (0x%03h) read %08h err %0b, expected %08h", name, off, rdata, err,
               expected);
      errors++;
    end
  endtask

  task automatic write_ok(input string name, input logic [15:0] off, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    access(off, 1'b1, wdata, rdata, err);
    checks++;
    if (err) begin
      $display("ERROR: %s (0x%03h) write %08h answered ERR", name, off, wdata);
      errors++;
    end
  endtask

  task automatic write_refused(input string name, input logic [15:0] off);
    logic [31:0] rdata;
    logic err;
    access(off, 1'b1, 32'h1234_5678, rdata, err);
    checks++;
    if (!err) begin
      $display("ERROR: %s (0x%03h) RO write not answered ERR", name, off);
      errors++;
    end
  endtask

  // reset values of the register map
  task automatic check_resets();
    check_read("ID", 16'h000, 32'h4B4D_4143);
    check_read("VERSION", 16'h004, 32'h0001_0000);
    check_read("CTRL", 16'h020, 32'd0);
    check_read("CH_EN", 16'h024, 32'd0);
    check_read("BANK", 16'h028, 32'd0);
    check_read("RATE", 16'h02C, 32'd0);
    check_read("RATE_ACTIVE", 16'h030, 32'd0);
    check_read("CT_MARKER", 16'h034, 32'd0);
    check_read("SYNC_CTRL", 16'h100, 32'd0);
    check_read("IC_DUR", 16'h108, 32'd20000);
    check_read("CC_LOG2", 16'h10C, 32'd0);
    check_read("MAX_TX_DELAY", 16'h110, 32'd5000);
    check_read("PRECISION", 16'h114, 32'd40);
    check_read("EXPECTED_PIT", 16'h11C, 32'd5000);
    check_read("COLDSTART_TIMEOUT", 16'h120, 32'd60000);
    check_read("LISTEN_TIMEOUT", 16'h124, 32'd100000);
    check_read("CS_OFFSET", 16'h128, 32'd5000);
    check_read("CA_OFFSET", 16'h12C, 32'd5000);
    check_read("THRESHOLDS", 16'h130, 32'h0201);
    check_read("PI_SHIFT", 16'h134, 32'h0402);
    check_read("SLEW_MAX", 16'h138, 32'h02_0000);
    check_read("TIME_HI", 16'h1C4, 32'd0);
    check_read("LEAD", 16'h200, 32'd2000);
    check_read("HOL_TIMEOUT", 16'h204, 32'd1000000);
    for (int r = 0; r < NUM_RATE; r++) begin
      check_read($sformatf("LAUNCH_COMP[%0d]", r), 16'h210 + 16'(4 * r), 32'd0);
      check_read($sformatf("PATH_LAT[%0d]", r), 16'h220 + 16'(4 * r), 32'd0);
    end
    for (int i = 0; i < 6; i++) begin
      check_read($sformatf("POOL_LIMIT[%0d]", i), 16'h300 + 16'(4 * i), 32'(BENCH_CELLS / 6));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < 3; k++) begin
        check_read($sformatf("REF_LIMIT[%0d][%0d]", c, k), 16'h320 + 16'(16 * c + 4 * k),
                   32'(BENCH_CELLS));
      end
    end
    check_read("COMMIT", 16'h400, 32'd0);
    check_read("COMMIT_CYCLE", 16'h404, 32'd0);
    check_read("COMMIT_CRC", 16'h408, 32'd0);
    check_read("COMMIT_LEAD", 16'h40C, 32'd200000);
    check_read("TRANSITION", 16'h410, 32'd10000);
    check_read("COMMIT_STATUS", 16'h414, 32'd0);
    check_read("DIAG_CTRL", 16'h600, 32'd0);
    check_read("DIAG_PERIOD", 16'h604, 32'd1000);
  endtask

  // distinct values in every element of the per-rate and per-port arrays, then read back
  task automatic check_arrays();
    for (int r = 0; r < NUM_RATE; r++) begin
      write_ok($sformatf("LAUNCH_COMP[%0d]", r), 16'h210 + 16'(4 * r), 32'(16'h1110 + 16'(r)));
      write_ok($sformatf("PATH_LAT[%0d]", r), 16'h220 + 16'(4 * r), 32'(16'h2220 + 16'(r)));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      write_ok($sformatf("WIRE_DELAY[%0d]", c), 16'h140 + 16'(4 * c), 32'(16'h3330 + 16'(c)));
      for (int r = 0; r < NUM_RATE; r++) begin
        write_ok($sformatf("TX_DELAY[%0d][%0d]", c, r), 16'h150 + 16'(16 * c + 4 * r),
                 32'(16'h4400 + 16'(16 * c + r)));
        write_ok($sformatf("RX_DELAY[%0d][%0d]", c, r), 16'h180 + 16'(16 * c + 4 * r),
                 32'(16'h5500 + 16'(16 * c + r)));
      end
    end
    for (int r = 0; r < NUM_RATE; r++) begin
      check_read($sformatf("LAUNCH_COMP[%0d]", r), 16'h210 + 16'(4 * r), 32'(16'h1110 + 16'(r)));
      check_read($sformatf("PATH_LAT[%0d]", r), 16'h220 + 16'(4 * r), 32'(16'h2220 + 16'(r)));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      check_read($sformatf("WIRE_DELAY[%0d]", c), 16'h140 + 16'(4 * c), 32'(16'h3330 + 16'(c)));
      for (int r = 0; r < NUM_RATE; r++) begin
        check_read($sformatf("TX_DELAY[%0d][%0d]", c, r), 16'h150 + 16'(16 * c + 4 * r),
                   32'(16'h4400 + 16'(16 * c + r)));
        check_read($sformatf("RX_DELAY[%0d][%0d]", c, r), 16'h180 + 16'(16 * c + 4 * r),
                   32'(16'h5500 + 16'(16 * c + r)));
      end
    end
    write_ok("COMMIT_LEAD", 16'h40C, 32'd123456);
    check_read("COMMIT_LEAD", 16'h40C, 32'd123456);
  endtask

  // TIME_HI answers the upper half sampled by the last TIME_LO read, not the running time
  task automatic check_time_latch();
    time_now.ns = 64'h0000_00A5_1234_5678;
    check_read("TIME_LO", 16'h1C0, 32'h1234_5678);
    time_now.ns = 64'h0000_00B6_9ABC_DEF0;
    repeat (3) @(posedge clk);
    check_read("TIME_HI", 16'h1C4, 32'h0000_00A5);
    check_read("TIME_LO", 16'h1C0, 32'h9ABC_DEF0);
    check_read("TIME_HI", 16'h1C4, 32'h0000_00B6);
  endtask

  // each COMMIT_STATUS field alone, at its bits of the register map
  task automatic check_commit_status();
    km_commit_status_t none;
    none = '0;
    commit_status = none;
    commit_status.armed = 1'b1;
    check_read("COMMIT_STATUS.ARMED", 16'h414, 32'h0000_0001);
    commit_status = none;
    commit_status.locked = 1'b1;
    check_read("COMMIT_STATUS.LOCKED", 16'h414, 32'h0000_0002);
    commit_status = none;
    commit_status.in_transition = 1'b1;
    check_read("COMMIT_STATUS.TRANSITION", 16'h414, 32'h0000_0004);
    commit_status = none;
    commit_status.checking = 1'b1;
    check_read("COMMIT_STATUS.CHECKING", 16'h414, 32'h0000_0008);
    commit_status = none;
    commit_status.done = 1'b1;
    check_read("COMMIT_STATUS.DONE", 16'h414, 32'h0000_0010);
    commit_status = none;
    commit_status.failed = 1'b1;
    check_read("COMMIT_STATUS.FAILED", 16'h414, 32'h0000_0020);
    commit_status = none;
    commit_status.frozen = 1'b1;
    check_read("COMMIT_STATUS.FROZEN", 16'h414, 32'h0000_0040);
    commit_status = none;
    active = 1'b1;
    check_read("COMMIT_STATUS.ACTIVE", 16'h414, 32'h0000_0100);
    active = 1'b0;
    commit_status.code = km_commit_code_e'(5'd15);
    check_read("COMMIT_STATUS.CODE", 16'h414, 32'h0000_F000);
    commit_status = none;
    commit_status.err_ch = km_ch_t'(1);
    check_read("COMMIT_STATUS.ERR_CH", 16'h414, 32'h0010_0000);
    commit_status = none;
    commit_status.err_entry = 8'hA5;
    check_read("COMMIT_STATUS.ERR_ENTRY", 16'h414, 32'hA500_0000);
    commit_status = none;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    acc_vld       = 1'b0;
    acc_off       = '0;
    acc_we        = 1'b0;
    acc_wdata     = '0;
    acc_sel       = '0;
    acc_fire      = 1'b0;
    active        = 1'b0;
    commit_status = '0;
    time_now      = '0;
    sync_status   = '0;
    #1 rst_n = 1'b0;  // falls after time 0: the asynchronous resets act from any initial state
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check_resets();
    check_arrays();
    check_time_latch();
    check_commit_status();
    write_refused("ID", 16'h000);
    write_refused("TIME_LO", 16'h1C0);
    write_refused("COMMIT_STATUS", 16'h414);
    $display("tb_host_regs: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
