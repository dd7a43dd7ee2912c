// One shape of km_ram_1r1w or km_ram_1p run against the reference memory; the plan, checks and
// cover points are in tb_ram_bench_pkg.
module tb_ram_shape #(
    parameter string NAME = "",
    parameter bit SINGLE_PORT = 1'b0,
    parameter int DEPTH = 16,
    parameter int WIDTH = 8,
    parameter int FOLD = 1,  // words per macro row in the area rule's tiling (1: unfolded, flops)
    parameter string MACRO_TYPE = "",  // the rule's macro for this shape, "" for flops
    parameter int MACRO_COUNT = 0,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) ();

  localparam int RANDOM_CYCLES_DEFAULT = 12000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             wen = 1'b0;
  logic [   AW-1:0] waddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] wmask = '0;
  logic             ren = 1'b0;
  logic [   AW-1:0] raddr = '0;
  logic             en = 1'b0;
  logic             we = 1'b0;
  logic [   AW-1:0] addr = '0;
  logic [WIDTH-1:0] rdata;

  if (SINGLE_PORT) begin : g_1p
    km_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_1r1w
    km_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata),
        .wmask(wmask),
        .ren  (ren),
        .raddr(raddr),
        .rdata(rdata)
    );
  end

  typedef tb_ram_bench_pkg::ram_bench#(SINGLE_PORT, DEPTH, WIDTH, FOLD) bench_t;
  bench_t bench;

  task automatic drive(input bench_t::op_t op);
    if (SINGLE_PORT) begin
      en    = op.wen || op.ren;
      we    = (op.wen || op.ren) ? op.wen : op.wmask[0];  // we is random on idle cycles
      addr  = AW'(op.wen ? op.waddr : op.raddr);
      wdata = op.wdata;
    end else begin
      wen   = op.wen;
      waddr = AW'(op.waddr);
      wdata = op.wdata;
      wmask = op.wmask;
      ren   = op.ren;
      raddr = AW'(op.raddr);
    end
  endtask

  // rdata is checked at each falling edge, then the next op is driven for the rising edge
  task automatic run();
    longint unsigned seed = 1;
    int random_cycles = RANDOM_CYCLES_DEFAULT;
    bench_t::op_t op;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", random_cycles));
    bench = new(NAME, 64'(seed));
    bench.plan(random_cycles);
    $display("%s: %s %0d x %0d, fold %0d, seed %0d, %0d planned cycles", NAME,
             SINGLE_PORT ? "km_ram_1p" : "km_ram_1r1w", DEPTH, WIDTH, FOLD, seed, bench.plan_q.size());
    drive(bench.idle_op());
    fork
      forever #5 clk = ~clk;
    join_none
    repeat (4) @(negedge clk);  // in reset from time 0
    bench.check(rdata);
    rst_n = 1'b1;
    while (bench.plan_q.size() > 0) begin
      op = bench.plan_q.pop_front();
      bench.check(rdata);
      drive(op);
      if (op.reset) begin
        rst_n = 1'b0;
        bench.reset_begin();
        repeat (op.low_cycles) begin
          @(posedge clk);
          bench.reset_cycle();
          @(negedge clk);
          bench.check(rdata);
        end
        rst_n = 1'b1;
        bench.reset_end();
      end else begin
        @(posedge clk);
        bench.clock_edge(op);
        @(negedge clk);
      end
    end
    bench.check(rdata);
`ifdef KM_ASAP7_MACROS
    bench.check_tiling({".u_", NAME, "."}, MACRO_TYPE, MACRO_COUNT);  // the top names it u_<NAME>
`endif
    bench.report();
    $finish;
  endtask

  initial begin
    string shape;
    if ($value$plusargs("shape=%s", shape) && shape == NAME) begin
      tb_ram_ref_pkg::shapes_started++;
      run();
    end
  end

endmodule
