// One shape of km_fifo_sync run against the reference queue; the plan, checks and cover points
// are in tb_fifo_bench_pkg.
module tb_fifo_sync_shape #(
    parameter string NAME = "",
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter string MACRO_TYPE = "",  // the area rule's macro for the storage, "" for flops
    parameter int MACRO_COUNT = 0,
    localparam int CNT_W = $clog2(DEPTH + 1)
) ();

  localparam int RANDOM_CYCLES_DEFAULT = 20000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             push = 1'b0;
  logic [WIDTH-1:0] push_data = '0;
  logic             pop = 1'b0;
  logic             not_empty;
  logic             full;
  logic [CNT_W-1:0] count;
  logic [WIDTH-1:0] head;

  km_fifo_sync #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .not_empty(not_empty),
      .full     (full),
      .count    (count),
      .head     (head)
  );

  typedef tb_fifo_bench_pkg::fifo_bench#(WIDTH, DEPTH) bench_t;
  bench_t bench;

  // outputs are checked at each falling edge, then the next cycle's inputs are driven
  task automatic run();
    longint unsigned seed = 1;
    int random_cycles = RANDOM_CYCLES_DEFAULT;
    tb_fifo_bench_pkg::item_t item;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", random_cycles));
    bench = new(NAME, 64'(seed));
    bench.plan(random_cycles);
    $display("%s: km_fifo_sync %0d x %0d, seed %0d", NAME, DEPTH, WIDTH, seed);
    fork
      forever #5 clk = ~clk;
    join_none
    repeat (4) @(negedge clk);  // in reset from time 0
    bench.check(int'(count), full, not_empty, head);
    rst_n = 1'b1;
    while (bench.next(item)) begin
      bench.check(int'(count), full, not_empty, head);
      if (item.kind == tb_fifo_bench_pkg::RESET) begin
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        bench.reset_begin();
        repeat (item.n) begin
          @(posedge clk);
          bench.reset_cycle();
          @(negedge clk);
          bench.check(int'(count), full, not_empty, head);
        end
        rst_n = 1'b1;
        bench.reset_end();
      end else begin
        bench.decide(item.push, item.pop);
        push      = bench.do_push;
        pop       = bench.do_pop;
        push_data = bench.push_data;
        @(posedge clk);
        bench.clock_edge();
        @(negedge clk);
      end
    end
    bench.check(int'(count), full, not_empty, head);
`ifdef KM_ASAP7_MACROS
    bench.check_tiling({".u_", NAME, "."}, MACRO_TYPE, MACRO_COUNT);  // the top names it u_<NAME>
`endif
    bench.report();
    $finish;
  endtask

  initial begin
    string shape;
    if ($value$plusargs("shape=%s", shape) && shape == NAME) begin
      tb_fifo_ref_pkg::shapes_started++;
      run();
    end
  end

endmodule
